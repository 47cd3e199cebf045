..
   ============================================================================
   synthesis.rst : synthesis, layout and gate-level results on ASAP7
   ============================================================================

##############################################
Silverton-HTM L1 Data Cache Synthesis Results
##############################################

1 Flow
======

The cache is synthesized and laid out with the OpenROAD flow for ASAP7 at
425 MHz (2,353 ps) from one configuration, ``syn/config.mk``, and one set of
constraints, ``syn/constraint.sdc``. Synthesis uses the yosys-slang front end,
keeps every unit above 1,000 NAND2 equivalents as its own module
(``SYNTH_HIERARCHICAL``) and maps each module with the ABC area script
(``ABC_AREA``). Timing is checked at the WC (slow) and BC (fast) corners.

Every data port has a maximum input and output delay of 30% of the period
(705.9 ps), a minimum input delay of 200 ps (one flop clock-to-output and the
clock insertion delay) and a minimum output delay of 0 ps. The setup and hold
uncertainties are 50 ps and 10 ps. At the top level, ``rst_ni`` only reaches
the reset synchronizer and its paths are false. A unit laid out on its own
receives the synchronized reset on ``rst_ni``, so there the port is timed like
the other inputs, with recovery and removal checks. No other timing exception
is used.

The make targets are listed in the following table. None of them is part of
CI.

.. list-table::
   :header-rows: 1
   :widths: 22 44 34

   * - Target
     - Run
     - Work folder
   * - ``make synth``
     - Default configuration (128 sets, 8 ways), synthesis and timing
     - ``build/syn/full``
   * - ``make synth-layout``
     - ``-DSTV_LAYOUT`` (16 sets, 4 ways), synthesis and timing
     - ``build/syn/layout``
   * - ``make pnr-NAME``
     - Unit ``stv_NAME`` at the layout configuration, through ``finish``
     - ``build/syn/pnr/NAME``
   * - ``make pnr``
     - Every unit of ``PNR_UNITS``, one after another
     - ``build/syn/pnr``
   * - ``make gate``
     - Netlist of ``make synth-layout`` in Icarus
     - ``build/gate``
   * - ``make gate-rtl``
     - The same testbench on the RTL in Verilator
     - ``build/gate/rtl``

Synthesis timing is reported by ``syn/synth_timing.tcl`` before placement,
with ideal clocks, first on the mapped netlist and then after
``repair_design``. The synchronized reset net is reported on its own line and
left out of the data-path slack, because placement buffers it. Layout timing
is reported by ``syn/pnr_timing.tcl`` on the routed design, with propagated
clocks and the parasitics extracted by the flow, and it also counts signal
nets left without wires.

2 RAM macros
============

2.1 Platform macros
-------------------

The asap7 platform of the flow provides the macros in the following table.
Each ``fakeram`` has one port with a chip enable and a write enable. Each
``fakeregfile`` has one read port and one write port with a bit mask. Every
macro has a clock-to-output delay of 218 ps and 50 ps setup and hold on its
inputs.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 20 22

   * - Macro
     - Depth
     - Width
     - Ports
     - Size (um)
   * - ``fakeram_32x46``
     - 32
     - 46
     - 1RW
     - 6.08 x 11.2
   * - ``fakeram_64x20``
     - 64
     - 20
     - 1RW
     - 5.32 x 11.2
   * - ``fakeram_64x22``
     - 64
     - 22
     - 1RW
     - 5.89 x 11.2
   * - ``fakeram_256x64``
     - 256
     - 64
     - 1RW
     - 16.72 x 42.0
   * - ``fakeram_256x128``
     - 256
     - 128
     - 1RW
     - 16.72 x 84.0
   * - ``fakeram_512x8``
     - 512
     - 8
     - 1RW
     - 4.18 x 42.0
   * - ``fakeram7_64x21``
     - 64
     - 21
     - 1RW
     - 5.51 x 11.2
   * - ``fakeram7_64x25``
     - 64
     - 25
     - 1RW
     - 13.11 x 6.0
   * - ``fakeram7_64x28``
     - 64
     - 28
     - 1RW
     - 14.63 x 6.0
   * - ``fakeram7_64x256``
     - 64
     - 256
     - 1RW
     - 33.25 x 46.8
   * - ``fakeram7_128x64``
     - 128
     - 64
     - 1RW
     - 16.72 x 21.6
   * - ``fakeram7_256x32``
     - 256
     - 32
     - 1RW
     - 8.36 x 42.0
   * - ``fakeram7_256x34``
     - 256
     - 34
     - 1RW
     - 8.93 x 42.0
   * - ``fakeram7_256x256``
     - 256
     - 256
     - 1RW
     - 33.25 x 84.0
   * - ``fakeram7_2048x39``
     - 2048
     - 39
     - 1RW
     - 20.33 x 166.6
   * - ``fakeregfile_32x46``
     - 32
     - 46
     - 1R1W, bit mask
     - 6.08 x 16.8
   * - ``fakeregfile_64x64``
     - 64
     - 64
     - 1R1W, bit mask
     - 8.36 x 28.0
   * - ``fakeregfile_128x64``
     - 128
     - 64
     - 1R1W, bit mask
     - 8.36 x 33.6

2.2 Tiling
----------

With ``STV_ASAP7`` defined, which the flow does, every array is built from
macros and none from flops. An array of at most 32 entries is tiled from
32-deep macros placed side by side (``fakeram_32x46`` behind ``stv_ram_1rw``,
``fakeregfile_32x46`` behind ``stv_ram_1r1w``), with the rows above its depth
unused and the last tile padded. The 512x72 data bank and the 128x264 tag copy
keep their own tilings. Any other shape stops elaboration with an error, in
simulation as well. Without the define, the wrappers hold a behavioural model.

The macros drive undefined data on the cycle after a write or an idle read, so
both wrappers hold the last word read in flops of their own. The simulation
models of the macros in ``dv/unit/ram/macros`` drive random data in those
cycles, and ``make unit-ram`` checks every shape below against the model with
and without the tiling.

The tiling of each array is given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 22 30 18

   * - Array
     - Shape
     - Macros per array
     - Arrays
   * - Data bank, layout
     - 32x72, 1RW
     - 2 ``fakeram_32x46``
     - 16
   * - Tag copy, layout
     - 16x144, 1R1W
     - 4 ``fakeregfile_32x46``
     - 4
   * - Fill buffer, layout
     - 6x512, 1R1W
     - 12 ``fakeregfile_32x46``
     - 1
   * - Writeback buffer, layout
     - 4x576, 1R1W
     - 13 ``fakeregfile_32x46``
     - 1
   * - Victim buffer, layout
     - 4x576, 1RW
     - 13 ``fakeram_32x46``
     - 1
   * - Data bank, default
     - 512x72, 1RW
     - 2 ``fakeram_256x64``, 1 ``fakeram_512x8``
     - 16
   * - Tag copy, default
     - 128x264, 1R1W
     - 5 ``fakeregfile_128x64``
     - 4
   * - Fill buffer, default
     - 18x512, 1R1W
     - 12 ``fakeregfile_32x46``
     - 1
   * - Writeback buffer, default
     - 16x576, 1R1W
     - 13 ``fakeregfile_32x46``
     - 1
   * - Victim buffer, default
     - 32x576, 1RW
     - 13 ``fakeram_32x46``
     - 1

The layout configuration holds 86 macros (45 ``fakeram_32x46`` and 41
``fakeregfile_32x46``).

3 Layout configuration
======================

3.1 Totals
----------

The results of ``make synth-layout`` are given in the following table. This
run used the ``stv_txs`` from before its rewrite.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Figure
     - Value
   * - Standard cells
     - 294,219
   * - Area, cells and macros
     - 41,614 um²
   * - Flops without reset
     - 15,663
   * - Flops with asynchronous reset
     - 7,830
   * - Macros
     - 45 ``fakeram_32x46``, 41 ``fakeregfile_32x46``
   * - Setup slack, mapped netlist, WC and BC
     - −9,520.0 ps and −2,604.1 ps
   * - Setup slack after ``repair_design``, WC and BC
     - −1,970.8 ps and +28.3 ps
   * - Reset net setup slack, WC and BC
     - −43,420.8 ps and −17,464.8 ps
   * - Run time of the synthesis step
     - 30 min, on a shared machine

Before the arrays were mapped to macros, the same configuration synthesized to
598,500 cells and 78,810 um², of which 319,483 cells were arrays in flops.

3.2 Cells per unit
------------------

Cells per unit are summed over the kept modules of ``synth_stat.txt`` and
given in the following table. The area includes the macros of the unit.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Unit
     - Cells
     - Area (um²)
   * - ``u_data``
     - 73,719
     - 11,084
   * - ``u_req``
     - 40,423
     - 4,847
   * - ``u_txs``
     - 37,156
     - 3,751
   * - ``u_sig``
     - 30,164
     - 4,708
   * - ``u_mshr``
     - 27,598
     - 4,404
   * - ``u_wb``
     - 21,317
     - 3,675
   * - ``u_fab``
     - 19,691
     - 2,465
   * - ``u_tag``
     - 16,867
     - 3,314
   * - ``u_ras``
     - 13,740
     - 1,723
   * - ``u_snp``
     - 8,338
     - 1,040
   * - ``u_abt``
     - 5,068
     - 593

3.3 Critical path
-----------------

The worst WC path of the mapped netlist runs from ``fab_rdat_valid_i``
through the fill tracking of ``u_fab/u_track`` into ``u_mshr`` and ends at
``u_mshr/slot_poison_q[12]``. An inverter in ``u_mshr`` drives the write
enables and masks of the twelve fill-buffer macros and the poison flops of
every slot, and it contributes 8,202 ps as mapped and 2,083 ps after
``repair_design``, which sizes the gate but inserts no buffer without
placement. The figures of this section are therefore bounded by one
unbuffered net, and the slack of the units after placement is given in
section 4.

4 Unit layout
=============

The layout configuration is laid out one unit at a time, because the whole
block is above 40,000 cells. Each unit is synthesized as its own top level
with ``Cfg`` set to ``StvLayoutCfg``, and the same configuration and
constraints as the whole block, so its ports carry the block's input and
output delays. The runs were made on the RTL of the units before the snoop
plan stage, the overlapped installs and the scrubber lock were added, and
have not been repeated since. The results are given in the following table.
Slack is in ps,
and the wall time covers synthesis to the timing report, with up to three
runs sharing the machine with other work.

.. list-table::
   :header-rows: 1
   :widths: 11 9 9 9 9 9 9 7 8 10 10

   * - Target
     - Cells
     - Area (um²)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Routed
     - Wall time
     - Result
   * - ``pnr-abt``
     - 6,464
     - 681
     - +306.3
     - +54.2
     - +837.3
     - +26.4
     - 0
     - all nets
     - 59 min
     - pass
   * - ``pnr-tag``
     - 19,329
     - 3,805
     - −1.5
     - +47.5
     - +472.9
     - +24.4
     - 0
     - all nets
     - 135 min
     - fail
   * - ``pnr-snp``
     - 10,773
     - 1,197
     - +397.8
     - +52.1
     - +689.5
     - +26.6
     - 0
     - all nets
     - 59 min
     - pass

The ``stv_tag`` layout includes its 16 ``fakeregfile_32x46`` macros.

The run in the following table had not finished detailed routing when it
was stopped, so it has no routed DRC count or final slack. The slack
given is the flow's report after global routing, worst over both corners, and
the violations are those of the last detailed routing iteration completed.

.. list-table::
   :header-rows: 1
   :widths: 12 10 10 10 10 26 22

   * - Target
     - Cells
     - Area (um²)
     - Setup
     - Hold
     - Detailed routing
     - Stopped after
   * - ``pnr-ras``
     - 17,120
     - 1,957
     - −18.8
     - +29.4
     - 2,593 violations
     - first iteration

``stv_snp`` carries whole lines on its ports and needs 2,891 pins, which the
die edge at 40% utilization cannot hold (2,208 positions), so it is laid out
at 20% (``PNR_UTILIZATION_snp``). Its first run stopped at pin placement for
this reason, and the wall time given is that of the second run.

``stv_tag`` misses setup by 1.5 ps at WC after routing, from
``sdb_slot_i[15]`` to ``victim_rsp_o[18]`` (33.3 ps after global routing,
from ``sdb_slot_i[37]``). The path is combinational through
the unit. The set of each store data buffer slot is compared with the victim
set to block the slot's way, ``u_victim`` makes its pseudo-LRU choice among
the other ways, and the chosen way leaves on ``victim_rsp_o`` in the same
cycle. With 705.9 ps of port delay at each end
and 50 ps of uncertainty, 891.2 ps remain for the unit.
Registering the blocked ways one cycle earlier, or the victim response,
removes the path from the unit.

``stv_ras`` misses setup after global routing by 18.8 ps at WC, from
``err_i[58]`` to ``u_counters/count_q[345]``. The error events that arrive on
``err_i`` are sorted into counter steps in the cycle they arrive, and the
32-bit saturating add of ``stv_ras_counters`` follows in the same cycle.
Registering the counter steps before the add removes the path.

5 Gate-level check
==================

``make gate`` simulates the netlist of ``make synth-layout`` in Icarus with
the ASAP7 cell models of the flow and the macro models of
``dv/unit/ram/macros``. The macro models of the platform are not used,
because they write by OR-ing the new word into the old one. Every flop and
macro starts unknown, and ``rst_ni`` is asserted for four cycles.

The testbench ``dv/gate/tb_gate.sv`` drives the ports as flat vectors with the
field positions of the interface document. It checks the outputs during reset
against the reset table of the interface document, and in every cycle after
that it checks that every valid, ready and credit output, PREADY, PSLVERR and
``irq_o`` is known. After reset it checks the following:

* ``ld_req_ready_o``, ``st_req_ready_o`` and PREADY are high in the first
  cycle after reset, and ``fab_snp_credit_o`` pulses four times.
* ID, CONFIG, CTRL, SCRUB_INTERVAL and FAB_TIMEOUT read their reset values
  over APB (CONFIG is 0x0404_0424 for the layout configuration).
* A load miss of 8 bytes sends RD_SHARED for its line. After two RDAT beats,
  beat 1 first, the load returns the bytes of the fill, and COMP_ACK follows
  with the id of the request.
* A 4-byte load of the installed line returns three cycles after acceptance.

The results are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Result
   * - ``make gate``
     - Pass. No control output unknown from reset onwards. The load miss
       was answered 15 cycles after acceptance and the hit 3 cycles after.
   * - ``make gate-rtl``
     - Pass, on the RTL of the layout configuration.

6 Default configuration
=======================

``make synth`` finishes for the default configuration. It was run with the
rewritten ``stv_txs`` together with the ``stv_top`` and ``stv_sig`` changes
that the rewrite needs, and with the other units as they were before the
snoop plan stage, the overlapped installs, the scrubber lock and the
victim-buffer search were added. It has not been repeated since. The results are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Figure
     - Value
   * - Standard cells
     - 656,285
   * - Area, cells and macros
     - 110,330 um²
   * - Flops without reset
     - 18,722
   * - Flops with asynchronous reset
     - 22,426
   * - Macros
     - 32 ``fakeram_256x64``, 16 ``fakeram_512x8``, 13 ``fakeram_32x46``,
       20 ``fakeregfile_128x64``, 25 ``fakeregfile_32x46``
   * - Setup slack, mapped netlist, WC and BC
     - −9,968.4 ps and −2,732.9 ps
   * - Setup slack after ``repair_design``, WC and BC
     - −2,065.3 ps and −168.1 ps
   * - Reset net setup slack, WC and BC
     - −126,891.9 ps and −52,791.4 ps
   * - Run time of the yosys step
     - 39 min, on a shared machine

Cells per unit are given in the following table. ``u_txs`` holds the state of
all 1,024 lines in flops and is 35% of the cells.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Unit
     - Cells
     - Area (um²)
   * - ``u_txs``
     - 230,807
     - 26,141
   * - ``u_sig``
     - 105,275
     - 13,078
   * - ``u_data``
     - 76,406
     - 34,242
   * - ``u_mshr``
     - 59,887
     - 8,243
   * - ``u_req``
     - 55,609
     - 6,643
   * - ``u_tag``
     - 44,702
     - 10,702
   * - ``u_wb``
     - 36,576
     - 5,456
   * - ``u_fab``
     - 19,660
     - 2,454
   * - ``u_ras``
     - 13,721
     - 1,719
   * - ``u_snp``
     - 8,300
     - 1,030
   * - ``u_abt``
     - 5,204
     - 611

The worst paths after ``repair_design`` are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 24 24 12 40

   * - Start
     - End
     - Slack WC
     - Cause
   * - ``fab_rdat_i[265]``
     - ``u_mshr/slot_poison_q[48]``
     - −2,065.3 ps
     - One gate in ``u_mshr`` drives the write enables and masks of the
       fill-buffer macros and the poison flops of every slot. It is sized
       but not buffered before placement and takes 2,100 ps.
   * - ``u_tag/state_set_o[0]``
     - ``fab_req_o[19]``
     - −2,058.3 ps
     - The line state read from ``u_txs`` (about 900 ps through its
       1,024-line read mux) feeds, in the same cycle, the tag lookup, the
       load and store pipes of ``u_req``, MSHR allocation in ``u_mshr``, the
       address match in ``u_wb`` and the request select of ``u_fab``, which
       drives ``fab_req_o`` without a register.

At the BC corner the worst path after ``repair_design`` is the second one,
ending at ``fab_req_o[12]`` with −168.1 ps.

7 Not run
=========

The following were not run, so no figure is given for them:

* Layout of ``stv_wb``, ``stv_fab``, ``stv_mshr``, ``stv_sig`` and
  ``stv_txs`` (``make pnr-NAME``), for lack of time.
* Layout of ``stv_data`` (73,719 cells) and ``stv_req`` (40,423 cells), which
  are above 40,000 cells at the layout configuration and need their
  submodules laid out one by one.
* ``make synth-layout`` with the rewritten ``stv_txs``. The figures of section
  3 and the netlist of section 5 come from the earlier ``stv_txs``.
* A harness test on the netlist. The gate-level test of section 5 is the only
  test run on it.
