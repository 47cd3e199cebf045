..
   ============================================================================
   synthesis.rst : synthesis runs on ASAP7 and their results
   ============================================================================

##############################################
Silverton-HTM L1 Data Cache Synthesis Results
##############################################

1 Flow
======

The cache is synthesized with the OpenROAD flow for ASAP7 at 425 MHz
(2,353 ps) from ``syn/config.mk``, with the yosys-slang front end and the
constraints of ``syn/constraint.sdc``. The flow keeps every unit above 1,000
NAND2 equivalents as its own module (``SYNTH_HIERARCHICAL``) and maps each
module with the ABC area script (``ABC_AREA``). Setup slack is reported by
``syn/synth_timing.tcl`` at the WC and BC corners, before placement, with
ideal clocks.

The synchronized reset leaves ``u_rst_sync`` on one unbuffered net. Its
paths are reported on a line of their own and are excluded from the data-path
slack, because placement buffers the net.

The make targets are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Target
     - Build
     - Work folder
   * - ``make synth``
     - Default configuration (128 sets, 8 ways)
     - ``build/syn/full``
   * - ``make synth-layout``
     - ``-DSTV_LAYOUT`` (16 sets, 4 ways)
     - ``build/syn/layout``
   * - ``make pnr``
     - ``-DSTV_LAYOUT`` through ``finish``
     - ``build/syn/layout``

2 Layout configuration
======================

2.1 Totals
----------

The results of ``make synth-layout`` are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Standard cells
     - 598,500
   * - Cell area
     - 78,810 um²
   * - Flops without reset (RAM models)
     - 69,398
   * - Flops with asynchronous reset
     - 7,814
   * - Macros
     - none
   * - Worst data-path setup slack, WC
     - −1,574.8 ps
   * - Worst data-path setup slack, BC
     - +209.5 ps
   * - Reset net setup slack, WC and BC
     - −43,324.1 ps and −17,423.7 ps
   * - Run time of the synthesis step
     - 10 min 56 s, 1.2 GB peak

2.2 Cells per unit
------------------

Cells per unit are summed over the kept modules of ``synth_stat.txt`` and
are given in the following table. The last column counts the cells inside
``stv_ram_1rw`` and ``stv_ram_1r1w``, which build every array of this
configuration from flops, because none reaches 4,096 bits.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Unit
     - Cells
     - Cells in RAM wrappers
   * - ``u_data``
     - 259,545
     - 190,921
   * - ``u_tag``
     - 83,972
     - 69,481
   * - ``u_mshr``
     - 49,798
     - 25,176
   * - ``u_sig``
     - 42,243
     - 14,342
   * - ``u_req``
     - 40,450
     - 0
   * - ``u_wb``
     - 38,378
     - 19,563
   * - ``u_txs``
     - 36,870
     - 0
   * - ``u_fab``
     - 19,756
     - 0
   * - ``u_ras``
     - 13,779
     - 0
   * - ``u_snp``
     - 8,349
     - 0
   * - ``u_abt``
     - 5,238
     - 0

The arrays built from flops are the sixteen 32x72 data banks, the four 16x144
tag copies, the 6x512 fill buffer, the 4x576 writeback buffer and the 4x576
victim buffer.

2.3 Critical path
-----------------

The worst WC data path starts at the bypass register of a tag copy
(``u_tag/gen_copy[0].u_copy.bypass_ways_q``), runs through the tag compare,
the store data buffer forwarding match and the load pipe update request, and
ends in the parity plane of ``u_txs`` (``parity_q``) after 3,838 ps. Of this,
about 2,100 ps are spent in the port-by-port update chain and parity of
``u_txs``.

3 Default configuration
=======================

``make synth`` does not finish for the default configuration. The two runs
are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Settings
     - Outcome
   * - Flat netlist, ABC speed script
     - Yosys reached the ABC step after 11 minutes. ABC then ran for 24
       minutes on the whole design as one module, and the run was stopped at
       35 minutes.
   * - ``SYNTH_HIERARCHICAL``, ABC area script
     - Yosys reached the ABC step after 14 minutes and mapped 92 kept modules
       in 5 minutes. ABC on ``u_txs`` then ran for 26 minutes, and the run was
       stopped at 44 minutes with ``u_txs_capacity``, ``u_wb`` and the top
       module still to map.

No cell count or slack exists for this configuration.
``u_txs`` holds nine state bits of each of the 1,024 lines in flops, with six
write ports and nine read ports decoded over all lines, and it is the module
that ABC cannot map in the time.

Every array above 4,096 bits of this configuration is mapped to a macro. The
macros are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Array
     - Macro
     - Count
   * - Data banks, 16 of 512x72
     - ``fakeram_256x64``, ``fakeram_512x8``
     - 32, 16
   * - Tag copies, 4 of 128x264
     - ``fakeregfile_128x64``
     - 20
   * - Victim buffer data, 32x576
     - ``fakeram_32x46``
     - 13
   * - Writeback buffer data, 16x576
     - ``fakeregfile_32x46``
     - 13
   * - Fill buffer, 18x512
     - ``fakeregfile_32x46``
     - 12

4 Not run
=========

The following were not run, so no figure is given for them:

* ``make pnr``. The layout configuration synthesizes to 598,500 cells, and
  about 30,000 cells route in an hour on this flow, so placement was not
  started. Routed DRC and setup and hold slack at WC and BC are not known.
* Timing of the default configuration, because its synthesis did not finish.
* Hold analysis, which needs a clock tree.
