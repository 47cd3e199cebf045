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
   * - ``make pnr-table``
     - Layout table of every unit laid out so far
     - ``build/syn/pnr``
   * - ``make gate``
     - Netlist of ``make synth-layout`` in Icarus
     - ``build/gate``
   * - ``make gate-rtl``
     - The same testbench on the RTL in Verilator
     - ``build/gate/rtl``
   * - ``make gate-harness``
     - Harness tests on the netlist of ``make synth-layout`` in Verilator
     - ``build/gate/harness``
   * - ``make gate-harness-rtl``
     - The same tests on the RTL of the layout configuration
     - ``build/gate/harness-rtl``

Synthesis timing is reported by ``syn/synth_timing.tcl`` before placement,
with ideal clocks, first on the mapped netlist and then after
``repair_design``. The synchronized reset net is reported on its own line and
left out of the data-path slack, because placement buffers it. Layout timing
is reported by ``syn/pnr_timing.tcl`` on the routed design, with propagated
clocks and the parasitics extracted by the flow, and it also counts the
routed signal nets and those left without wires.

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
and without the tiling. The wrapper flops that steer an access (the read flag
and the per-tile write enables and addresses) take the asynchronous reset, so
that no row is written at a clock edge in reset. The held read word has no
reset.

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
output delays.

4.1 Layout table
----------------

``make pnr-table`` prints the layout table as a ``list-table`` with one row
for every unit folder under ``build/syn/pnr``. It reads the metrics that the
flow writes into its ``logs`` folder, the ``pnr_timing.rpt`` of
``syn/pnr_timing.tcl`` and the ``wall_seconds`` file of ``make pnr-NAME``.
A unit whose metric, slack line or wall time is not found is named on the
error output and the command fails, so a missing figure never appears as a
blank or a zero. ``make pnr-NAME`` removes ``wall_seconds`` before it starts,
so a run that fails leaves its unit without a row.

The columns and their sources are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Column
     - Source
   * - Cells
     - ``finish__design__instance__count__stdcell``, standard cells of the
       finished layout, with tap and tie cells and without fill cells
   * - Routed nets
     - Signal nets with two or more pins and a wire, counted by
       ``pnr_timing.tcl``
   * - Unrouted nets
     - Signal nets with two or more pins and no wire
   * - DRC
     - ``detailedroute__route__drc_errors``, the violations left by the last
       iteration of detailed routing
   * - Antenna
     - ``detailedroute__antenna__violating__nets``, from ``check_antennas``
       after detailed routing
   * - Setup and hold, WC and BC
     - Worst slack of each corner in ``pnr_timing.rpt``, in ps, with
       propagated clocks and the parasitics extracted by the flow
   * - Wall time
     - From the start of synthesis to the end of the timing report, in
       minutes
   * - Result
     - Pass when DRC, antenna and unrouted nets are 0 and every slack is at
       least 0

The units and submodules of the following table were laid out to the end.
The rows of ``stv_abt``, ``stv_ras``, ``stv_snp`` and ``data_line_wr`` come
from earlier runs, and those of ``stv_tag``, ``stv_txs``, ``data_scrub`` and
``req_sdb`` from this round. The rows of
``data_bank``, ``data_fix``, ``data_line_rd``, ``data_sched``, ``stv_fab``,
``req_miss_table``, ``mshr_file``, ``req_load_pipe0`` and ``req_store_pipe``
come from the previous round. Those runs were made at ``NUM_CORES`` 2 on a
machine shared with up to three other layouts, a CI run and simulation
builds, which accounts for their wall times. The table is printed by
``make pnr-table``.

The final RTL (commit ceab94f) adds a dirty field to the line-state update,
so every port that carries line-state updates is one bit wider per update
port. ``stv_snp`` drives the field as a constant 0 and ``stv_data_scrub``
through a zeroed struct. ``stv_snp`` passed on the RTL before the field and
was not laid out again, and ``data_scrub``, which passed before the field at
+96.9 ps setup WC, passes on the final RTL. ``stv_tag`` and ``stv_txs`` were
laid out on the final RTL. ``mshr_file``,
``req_load_pipe0`` and ``req_store_pipe`` send or read line-state updates
and were also laid out before the field was added. The RTL of the other
finished rows is the final RTL, except that ``stv_ras`` has changed since
in its assertions. ``req_sdb`` was laid out at commit 4912aeb. Its
``stv_req_sdb`` is the same as in the final RTL and has no line-state update
port, and the dirty field is the only change to the package it imports.

.. list-table::
   :header-rows: 1
   :widths: 10 9 9 9 6 8 8 8 8 8 9 8

   * - Target
     - Cells
     - Routed nets
     - Unrouted nets
     - DRC
     - Antenna
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Wall time
     - Result
   * - ``pnr-abt``
     - 6,242
     - 6,351
     - 0
     - 0
     - 0
     - +70.9
     - +51.8
     - +131.2
     - +24.9
     - 125 min
     - pass
   * - ``pnr-ras``
     - 16,474
     - 16,122
     - 0
     - 0
     - 0
     - +16.9
     - +44.8
     - +443.3
     - +31.4
     - 139 min
     - pass
   * - ``pnr-snp``
     - 14,584
     - 15,461
     - 0
     - 0
     - 0
     - +129.6
     - +33.6
     - +400.6
     - +25.1
     - 81 min
     - pass
   * - ``pnr-tag``
     - 22,685
     - 22,639
     - 0
     - 0
     - 0
     - −293.5
     - +19.2
     - +124.0
     - +28.6
     - 144 min
     - fail
   * - ``pnr-txs``
     - 32,078
     - 31,224
     - 0
     - 0
     - 0
     - −236.5
     - +55.6
     - −38.3
     - +29.2
     - 141 min
     - fail
   * - ``pnr-data_line_wr``
     - 5,766
     - 5,904
     - 0
     - 0
     - 0
     - +194.0
     - +50.0
     - +376.7
     - +38.1
     - 20 min
     - pass
   * - ``pnr-data_bank``
     - 650
     - 625
     - 0
     - 0
     - 0
     - +64.4
     - +69.3
     - +232.9
     - +40.9
     - 3 min
     - pass
   * - ``pnr-data_fix``
     - 6,780
     - 7,690
     - 0
     - 0
     - 0
     - +154.4
     - +56.5
     - +367.3
     - +35.4
     - 11 min
     - pass
   * - ``pnr-data_line_rd``
     - 12,487
     - 13,127
     - 0
     - 0
     - 0
     - +199.2
     - +76.0
     - +372.8
     - +31.5
     - 20 min
     - pass
   * - ``pnr-data_sched``
     - 17,630
     - 18,042
     - 0
     - 0
     - 0
     - −0.6
     - +46.9
     - +321.5
     - +34.6
     - 72 min
     - fail
   * - ``pnr-data_scrub``
     - 7,615
     - 8,847
     - 0
     - 0
     - 0
     - +126.6
     - +75.6
     - +346.2
     - +27.6
     - 24 min
     - pass
   * - ``pnr-fab``
     - 32,629
     - 32,027
     - 0
     - 0
     - 0
     - +126.3
     - +55.0
     - +422.8
     - +23.5
     - 69 min
     - pass
   * - ``pnr-req_miss_table``
     - 7,483
     - 7,134
     - 0
     - 0
     - 0
     - −496.2
     - +58.9
     - −262.2
     - +33.9
     - 20 min
     - fail
   * - ``pnr-mshr_file``
     - 22,098
     - 21,894
     - 0
     - 0
     - 0
     - −668.2
     - +35.9
     - −334.8
     - +19.7
     - 62 min
     - fail
   * - ``pnr-req_load_pipe0``
     - 13,969
     - 14,941
     - 0
     - 0
     - 0
     - −506.4
     - +76.1
     - −351.8
     - +34.2
     - 23 min
     - fail
   * - ``pnr-req_sdb``
     - 9,648
     - 9,328
     - 0
     - 0
     - 0
     - +31.1
     - +58.5
     - +342.0
     - +31.6
     - 72 min
     - pass
   * - ``pnr-req_store_pipe``
     - 23,419
     - 23,434
     - 0
     - 0
     - 0
     - −602.9
     - +43.5
     - −314.7
     - +27.5
     - 55 min
     - fail

Every run of the table routes every net with no DRC or antenna violation
and meets hold at both corners. The worst setup path at WC of each failing
run is given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - Worst setup path at WC
   * - ``pnr-tag``
     - The tag copy read through the parity of the tag entries to
       ``lookup_rsp_o``, under the 60/40 split of the lookup answer, with a
       clock insertion delay of about 245 ps at the launching flop. The
       victim answer is not among the failing paths. The same path reached
       −336.4 ps after global routing in this run, and −293.9 ps and
       −305.2 ps after global routing on two earlier RTL versions, whose
       runs were stopped there.
   * - ``pnr-txs``
     - The flop of ``sig_insert_o`` to its port, at WC and BC. The 90/10
       split of the signature insert leaves the sender 235 ps, less than the
       clock insertion delay of about 220 ps plus the flop and the output
       buffer. On earlier RTL the same path reached −211.9 ps after global
       routing, where the run was killed for lack of memory.
   * - ``pnr-data_sched``
     - The flop of ``ld_steal_o`` to its port, 0.6 ps short of the 30% left
       by the output delay once the clock insertion delay is paid.
   * - ``pnr-req_miss_table``
     - ``query_line_i`` to ``query_hit_o``, the combinational query of a
       pending load by the store pipe's S2 line. Both ends keep the default
       budget, so the path has no time between the port delays. It was the
       same path on earlier RTL.
   * - ``pnr-mshr_file``
     - ``update_all_i`` to ``move_o``, combinational from the line-state
       updates to the MSHR moves. Both ends keep the default budget.
   * - ``pnr-req_load_pipe0``
     - ``thread_state_i`` to ``ld_rsp_o``, the liveness check of a tracked
       load's transaction on its way to the response port, at 30% in and
       30% out. At BC ``lookup_rsp_i`` to ``probe_t1_o`` fails. The
       utilization is 30% (``PNR_UTILIZATION_req_load_pipe0``), because the
       2,690 pins do not fit the die edge at the default.
   * - ``pnr-req_store_pipe``
     - ``mshr_lock_i`` to ``miss_valid_o``, the S2 outcome from same-cycle
       locks of known issue 2 of the README. At BC ``mshr_lock_i`` to
       ``sdb_push_valid_o`` fails.

The worst setup path at WC of ``stv_abt`` runs from ``txop_i`` to
``txop_ready_o`` within one cycle, under the split that section 6.1 of the
microarchitecture document names, that of ``stv_ras`` from ``apb_req_i``
to ``apb_rsp_o``, within one cycle, and that of ``stv_snp`` from the clock
through the flop of ``lookup_req_o`` to ``wb_lookup_addr_o``.

The layouts that did not reach the timing report are given in the following
table, with the stage each reached and its worst WC setup slack there, with
propagated clocks. Both rows are of RTL from before the previous round.
``stv_sig`` has not changed since, and ``stv_wb`` only in the width of its
line-state update ports.

.. list-table::
   :header-rows: 1
   :widths: 12 22 12 54

   * - Target
     - Stage
     - Setup WC
     - Worst path, and note
   * - ``pnr-sig``
     - after global routing, stopped, unchanged RTL
     - −447.9
     - ``vb_search_addr_i`` to ``vb_search_hit_o``, the combinational
       committed-line search of a miss.
   * - ``pnr-wb``
     - after global routing, stopped, earlier RTL
     - −462.1
     - ``search_addr_i`` to ``search_hit_o``, the same search in the
       writeback buffer.

``mshr_install`` holds the install sequences, the victim handling and the
clean-copy engine's requests. Its 4,393 pins need a utilization of 15%
(``PNR_UTILIZATION_mshr_install``). Its run was made on the RTL before the
dirty field and stopped in detailed routing, so it has no figure.

Every flop-to-output path of a unit laid out alone loses the insertion
delay of its clock tree, about 250 ps, against the ideal clock of
``make synth-unit-NAME``, because the port delays are referenced to the
clock source. An output must therefore leave its flop with more than about
300 ps of slack in synthesis to pass layout.

The units of the following table were laid out on the RTL of earlier
rounds. Every one of them has changed since, except possibly ``data_bank``
and ``data_line_wr``, so the table is not a figure of the final RTL.

.. list-table::
   :header-rows: 1
   :widths: 10 9 9 9 6 8 8 8 8 8 9 8

   * - Target
     - Cells
     - Routed nets
     - Unrouted nets
     - DRC
     - Antenna
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Wall time
     - Result

   * - ``pnr-data_bank``
     - 645
     - 619
     - 0
     - 0
     - 0
     - +946.9
     - +60.3
     - +1,290.3
     - +40.7
     - 9 min
     - pass
   * - ``pnr-data_fix``
     - 6,811
     - 7,729
     - 0
     - 0
     - 0
     - +235.7
     - +52.6
     - +584.9
     - +37.5
     - 38 min
     - pass
   * - ``pnr-data_line_wr``
     - 5,427
     - 5,566
     - 0
     - 0
     - 0
     - +613.4
     - +60.6
     - +764.7
     - +32.2
     - 25 min
     - pass
   * - ``pnr-req_miss_table``
     - 6,001
     - 5,686
     - 0
     - 0
     - 0
     - +91.4
     - +60.2
     - +531.8
     - +35.2
     - 53 min
     - pass
   * - ``pnr-snp``
     - 12,170
     - 13,343
     - 0
     - 0
     - 0
     - +49.2
     - +48.9
     - +666.2
     - +30.3
     - 174 min
     - pass
   * - ``pnr-tag``
     - 20,830
     - 20,657
     - 0
     - 0
     - 0
     - +14.9
     - +50.4
     - +485.7
     - +28.3
     - 131 min
     - pass
   * - ``pnr-txs``
     - 22,157
     - 21,510
     - 0
     - 0
     - 0
     - +157.6
     - +35.3
     - +518.8
     - +33.5
     - 160 min
     - pass

The worst setup paths at WC of those runs are listed in the following
table.


.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Unit
     - From
     - To
   * - ``stv_snp``
     - ``head_q[0]``
     - ``wb_lookup_valid_o``
   * - ``stv_tag``
     - read flop of a tag copy RAM wrapper
     - ``inject_done_o``
   * - ``stv_txs``
     - ``scrub_set_i``
     - ``scrub_state_o``, within one cycle
   * - ``data_bank``
     - read flop of the RAM wrapper
     - ``rdata_o``
   * - ``data_fix``
     - ``bank_rdata_i``
     - ``syndrome_nz_o``, within one cycle
   * - ``data_line_wr``
     - ``grant_i``
     - ``done_o``, within one cycle
   * - ``req_miss_table``
     - ``line_i``
     - ``released_o``, within one cycle

``stv_mshr`` is laid out by submodule (``mshr_file``, ``mshr_install``).
``stv_sig``, ``stv_wb`` and ``req_load_pipe1`` were not laid out on the
final RTL.

4.2 Earlier runs
----------------

The runs of this section were made on the RTL of the units before the snoop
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
from ``sdb_slot_i[37]``). On that RTL the path was combinational through
the unit. The set of each store data buffer slot was compared with the
victim set to block the slot's way, ``u_victim`` made its pseudo-LRU choice
among the other ways, and the chosen way left on ``victim_rsp_o`` in the
same cycle. With 705.9 ps of port delay at each end and 50 ps of
uncertainty, 891.2 ps remain for the unit. The victim answer has since been
registered (section 5.1).

``stv_ras`` misses setup after global routing by 18.8 ps at WC, from
``err_i[58]`` to ``u_counters/count_q[345]``. The error events that arrive on
``err_i`` are sorted into counter steps in the cycle they arrive, and the
32-bit saturating add of ``stv_ras_counters`` follows in the same cycle.
Registering the counter steps before the add removes the path.

4.3 Layout by submodule
-----------------------

``stv_data`` and ``stv_req`` are above 40,000 cells each at the layout
configuration, so they are laid out by submodule. Each submodule is laid out
as its own top level by ``make pnr-NAME``, with the same configuration and
constraints as the units. The list ``PNR_SUBUNITS`` of ``syn/syn.mk`` names
them, and ``make pnr-subunits`` runs them one after another. ``Cfg`` is
``StvLayoutCfg`` in every run. A submodule with other parameters has its
full parameter list in ``PNR_PARAMS_NAME``, each value written as the
expression of the parent instance with ``StvLayoutCfg`` in place of ``Cfg``.
``PNR_DESIGN_NAME`` gives the module where the target name differs from it.

The submodules are given in the following table. The cells alone and the
setup slack come from ``make synth-unit-NAME``, which runs the synthesis and
timing steps of ``make pnr-NAME`` with the same settings in
``build/syn/unit/NAME``. The slack is that of ``syn/synth_timing.tcl`` after
buffering, in ps. The cells in the block are those of one instance in an
earlier ``make synth-layout`` run, including its SECDED codecs. Section 4.1
gives the submodules laid out so far.

.. list-table::
   :header-rows: 1
   :widths: 18 20 18 8 9 9 9 9

   * - Target
     - Module
     - Parameters
     - Instances
     - Cells alone
     - Cells in block
     - Setup WC
     - Setup BC
   * - ``pnr-data_bank``
     - ``stv_ram_1rw``
     - ``Depth`` 32, ``Width`` 72
     - 16
     - 310
     - 310
     - +1,317.7
     - +1,348.9
   * - ``pnr-data_fix``
     - ``stv_data_fix``
     - ``Cfg``
     - 2
     - 5,161
     - 5,352
     - +331.2
     - +629.0
   * - ``pnr-data_line_rd``
     - ``stv_data_line_rd``
     - ``Cfg``
     - 2
     - 12,216
     - 13,551
     - +739.8
     - +878.8
   * - ``pnr-data_line_wr``
     - ``stv_data_line_wr``
     - ``Cfg``
     - 1
     - 3,949
     - 4,264
     - +686.8
     - +794.5
   * - ``pnr-data_sched``
     - ``stv_data_sched``
     - ``Cfg``, ``FixSlots`` 5
     - 1
     - 15,463 (earlier RTL)
     - 16,113 (earlier RTL)
     - +106.3
     - +516.1
   * - ``pnr-data_scrub``
     - ``stv_data_scrub``
     - ``Cfg``
     - 1
     - 4,546
     - 4,546
     - +381.7
     - +682.6
   * - ``pnr-req_load_pipe0``
     - ``stv_req_load_pipe``
     - ``Cfg``, ``Port`` 0
     - 1
     - 7,835
     - 7,988
     - +377.4
     - +648.9
   * - ``pnr-req_load_pipe1``
     - ``stv_req_load_pipe``
     - ``Cfg``, ``Port`` 1
     - 1
     - 7,945
     - 8,072
     - +378.8
     - +642.6
   * - ``pnr-req_miss_table``
     - ``stv_req_miss_table``
     - ``Entries`` 8
     - 1
     - 5,632
     - 5,481
     - +325.6
     - +620.8
   * - ``pnr-req_sdb``
     - ``stv_req_sdb``
     - ``Cfg``
     - 1
     - 9,533
     - 7,467 (earlier RTL)
     - +48.3
     - +485.7
   * - ``pnr-req_store_pipe``
     - ``stv_req_store_pipe``
     - ``Cfg``
     - 1
     - 13,851
     - 14,415
     - +189.2
     - +552.2
   * - ``pnr-req_store_queue``
     - ``stv_req_store_queue``
     - ``Depth`` 4
     - 2
     - 4,677
     - in the store pipe
     - +1,058.2
     - +1,335.9

The table above was measured on the RTL of earlier rounds and under the
inter-unit budget on every submodule port. The submodules of ``stv_data``
were changed in the last round so that each meets the splits between
submodules that ``syn/budgets.tcl`` now gives (section 6.1 of the
microarchitecture document), with every flop-to-output path at least
+347.6 ps at WC, to leave room for the clock insertion delay of a layout.
The buffered setup slack of ``make synth-unit-NAME`` before and after that
change is given in the following table, in ps. Every one of them has been
laid out since (section 4.1).

.. list-table::
   :header-rows: 1
   :widths: 22 19 19 40

   * - Target
     - Before, WC and BC
     - After, WC and BC
     - Worst path after
   * - ``synth-unit-data_sched``
     - −740.1 and −382.4
     - +145.5 and +346.9
     - ``ld_valid_i`` to ``line_wr_grant_o``
   * - ``synth-unit-data_line_rd``
     - −151.7 and +273.7
     - +254.0 and +402.5
     - ``bank_row_i`` to ``cancel_q``
   * - ``synth-unit-data_fix``
     - −608.0 and −316.1
     - +196.0 and +374.7
     - ``bank_row_i`` to a slot flop
   * - ``synth-unit-data_scrub``
     - −177.4 and −112.2
     - +169.6 and +365.6
     - ``bank_row_i`` to the plan flops
   * - ``synth-unit-data_line_wr``
     - +270.4 and +468.1
     - +314.1 and +433.7
     - ``grant_i`` to ``done_q``
   * - ``synth-unit-data_bank``
     - +380.7 and +409.3
     - +263.1 and +291.6
     - macro read to ``rdata_o``

Each data bank holds two ``fakeram_32x46`` macros and the flops that keep the
last word read, and one layout stands for all 16 banks. The two load pipes
differ in ``Port``, because port 1 also checks the bank claimed by port 0,
so both are laid out. ``stv_req_store_pipe`` holds one
``stv_req_store_queue`` per thread and is laid out with them. The queue is
therefore left out of ``PNR_SUBUNITS``, and ``pnr-req_store_queue`` serves
only to check it alone.

The submodule layouts do not cover the logic of the two unit tops. In
``stv_data`` this is the read return of the store data buffer with its merge
decoder, the write-back slots of the line reads and the scrubber, the error
event holding and selection, error injection and the bank request wiring,
10,172 cells in the block (9,429 in ``stv_data`` and 743 in its merge
decoder). The logic of ``stv_req`` is below the threshold for a kept module,
so yosys merges it into ``stv_top``, whose own logic is 304 cells in total.
A path from one submodule into another is timed in each layout against the
block's port delays (705.9 ps at each end) and never as a whole.

``stv_data_sched`` and ``stv_req_sdb`` failed setup at WC before placement,
on paths that passed through the module without a register, with 891.2 ps
left for each between the port delays. In ``stv_data_sched`` the load bank
request ``ld_valid_i[1]`` reached the bank row and write data through a
serial priority chain (−309.6 ps, and −676.1 ps once waiting installs,
corrected-word write-backs and scrub reads could take banks from the loads).
The other requesters are now granted side by side from a precedence built
from the wait counters, as if the loads were absent, and the banks the loads
hold are removed afterwards. In ``stv_req_sdb`` the drained line on
``line_drain_i[4]`` reached ``wr_code_o[70]`` through the SECDED encoder
(−703.3 ps). Each entry now keeps its own check bits, computed when a word
enters it, so the write port only selects stored bits. Its layout passes at
both corners (section 4.1). The slack columns of both rows give
``make synth-unit-data_sched`` and ``make synth-unit-req_sdb`` on the
changed RTL, and their cell columns the earlier runs where so marked.
In the block, ``bank_row_o`` drives the address of the bank macro directly,
so the layout of ``stv_data_sched`` alone charges that path a larger output
delay than the block does.

5 Gate-level check
==================

5.1 Netlist
-----------

The netlist of this section was written by one run of ``make synth-layout``
at ``NUM_CORES`` 2 on the final RTL (commit ceab94f), on a shared machine.
The runs of sections 5.2 and 5.3 use the same netlist. Its figures are given
in the following table. The setup slack after buffering is positive at both
corners, and the run passes.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Figure
     - Value
   * - Standard cells
     - 335,364
   * - Area, cells and macros
     - 47,574 um²
   * - Macros
     - 45 ``fakeram_32x46``, 41 ``fakeregfile_32x46``
   * - Setup slack, mapped netlist, WC and BC
     - −7,920.2 ps and −1,430.4 ps
   * - Setup slack after buffering, WC and BC
     - +111.5 ps and +523.6 ps
   * - Reset net setup slack, WC and BC
     - −70,754.4 ps and −29,034.1 ps

The reset net figure is that of the unbuffered synchronized reset, which
the layout flow buffers as a tree. The worst WC endpoint after buffering is
``u_ras/log_overflow_q``, reached from ``apb_req_i[35]``.

On commit bf1d0da the same run ended at −14.7 ps at WC, on a path from
``u_mshr/u_file/state_q`` through the store pipe's line-state update and
the victim choice of ``stv_tag`` to ``victim_rsp_o``, where the select of
the chosen way's answer took about 377 ps after the choice. Since commit
ceab94f the state and tag of each way are registered with the choice and
the answer is selected behind the flops, so the choice ends at the way
flops and the answer valid.

The worst WC setup path after buffering into each top-level instance is
given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - Instance
     - Slack WC (ps)
     - From, to
   * - top level
     - +128.0
     - ``apb_req_i`` to ``apb_rsp_o``
   * - ``u_abt`` thread 0
     - +859.4
     - ``u_sig`` ``pending_q`` to the thread's ``rsp_o``
   * - ``u_abt`` thread 1
     - +901.7
     - ``u_sig`` ``pending_q`` to the thread's ``rsp_o``
   * - ``u_data``
     - +330.1
     - ``u_tag`` tag copy read to a bank macro's write data
   * - ``u_fab``
     - +362.8
     - ``timer_q`` to ``mshr_rdat_valid_o``
   * - ``u_mshr``
     - +370.1
     - ``u_install`` ``inst_addr_o`` to ``store_line_o`` of its wake logic
   * - ``u_ras``
     - +111.5
     - ``apb_req_i`` to ``log_overflow_q``
   * - ``u_req`` load pipe 0
     - +597.4
     - ``u_tag`` tag copy read to the pipe's ``update_o``
   * - ``u_req`` load pipe 1
     - +685.4
     - ``u_tag`` tag copy read to the pipe's ``update_valid_o``
   * - ``u_req`` miss table
     - +1,126.2
     - load pipe 0 ``miss_line_o`` to ``count_q``
   * - ``u_req`` store data buffer
     - +549.0
     - ``u_mshr`` ``state_q`` to ``check_q``
   * - ``u_req`` store pipe
     - +1,127.7
     - ``st_req_i`` to a store queue entry
   * - ``u_sig``
     - +595.7
     - ``st_req_i`` to ``test_hit_q``
   * - ``u_snp``
     - +807.8
     - ``u_tag`` snoop copy read to ``abort_addr_q``
   * - ``u_tag``
     - +318.8
     - ``u_mshr`` ``inst_addr_o`` to ``victim_pick_q``
   * - ``u_txs``
     - +258.2
     - ``u_mshr`` ``inst_addr_o`` to ``parity_next_q``
   * - ``u_wb``
     - +830.9
     - ``u_mshr`` ``inst_addr_o`` to ``superseded_q``

The cells of each unit were not summed for this netlist, and section 3.2
gives them for an earlier one. On the netlist of the second round of timing
work ``u_data``, ``u_req``, ``u_mshr`` and ``u_sig`` were above 40,000 cells
each.

5.2 Reset and first miss
------------------------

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

The results on the netlist of section 5.1 are given in the following table.
On the netlist of an earlier round the load miss was answered after 18
cycles.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Result
   * - ``make gate``
     - Pass. No control output unknown from reset onwards. The load miss was
       answered 21 cycles after acceptance and the hit 3 cycles after.
   * - ``make gate-rtl``
     - Pass on the final RTL.

5.3 Harness tests on the netlist
--------------------------------

``make gate-harness`` runs tests of the top-level suite on the netlist of
``make synth-layout`` with the C++ harness, in Verilator. The harness top
``dv/tb/stv_tb.sv`` is used as it is, except that ``stv_top`` is instantiated
without its ``Cfg`` parameter, because the netlist has none. The netlist keeps
the port names and widths of ``stv_top``, so the packed structs of the top
connect to its ports directly.

Verilator 5.052 could not build the hierarchical netlist with the ASAP7
Verilog cell models. It reached 2.9 GB of memory and then stayed in one loop
for more than 30 minutes, and the build was stopped. The netlist is therefore
flattened in yosys first, with every cell replaced by its function and flop
from the TT Liberty files of the platform. The macros remain instances and are simulated with the
models of ``dv/unit/ram/macros``, as in ``make gate``. The model is compiled
with ``-O1``, without tracing, and every flop and macro word starts random
(``--x-initial unique``). Verilator has two-state values, so this run does not
check for unknown outputs. That check stays with ``make gate``, which also
covers the Verilog cell models.

``make gate-harness-rtl`` builds the same top on the RTL with ``STV_LAYOUT``
and ``STV_ASAP7``, so it runs the source of the netlist. It shows whether a
test holds at the layout configuration, because the harness keeps the sizes
of the default configuration. The tests are chosen so that they touch at most
two lines of one set and never rely on the number of sets, ways or MSHRs.

The tests run by default (``GATE_TESTS``) are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Operations
   * - ``commit_basic``
     - Load miss, then a transaction with a load hit, a store miss and a
       load of the stored word, committed. The sibling thread then loads
       the committed word.
   * - ``abort_restores_image``
     - Six store misses, then a transaction that writes the six lines and
       is aborted by TXABORT. The lines are read back, and three of them
       are snooped out to check the data on the fabric.
   * - ``requirement_example``
     - A transaction with a load miss and a store miss, aborted by a snoop
       to its read set. TXSTAT gives the cause, the conflict address and
       the retry hint, and TXEND returns aborted.

The results on the netlist of section 5.1 are given in the following
table. The first build on this netlist was killed by the kernel for lack of
memory at 9.6 GB in the Verilator pass, on a machine shared with two
layouts. On the netlist of the previous round all three tests
passed, each in at most 1 s, after a C++ compile of 203 s with 1.2 GB peak
memory.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Result
   * - ``make gate-harness``, flattening
     - 362 s, in the first run, whose flat netlist the second run reused.
   * - ``make gate-harness``, build
     - 1,180 s with 9.2 GB peak memory, Verilator pass and C++ compile, with
       one layout running beside it.
   * - ``make gate-harness``, tests
     - Pass for all three tests, each in at most 1 s.
   * - ``make gate-harness-rtl``
     - Not repeated on the final RTL. On the RTL of an earlier round it
       passed for all three tests, build and tests in 4 minutes with 1.6 GB
       peak memory.

On the netlist of an earlier round the flat netlist had 59 flops with
asynchronous reset fewer than the netlist, because flops whose outputs drive
nothing are removed when it is flattened. This was not counted again.

On the RTL of an earlier revision, other tests were run by hand on both
models, outside the make target, and were not repeated since.
``hit_load_port0``, ``hit_load_port1``, ``hit_sizes``, ``miss_fill``,
``abort_explicit``, ``suspend_resume``, ``txstat_fields``,
``regs_commit_counters``, ``doomed_access``, ``nest_depth_15``,
``eviction_writeback`` and ``random_alone`` passed on both
(``random_alone`` took 61 s on the netlist). ``regs_reset_values`` failed
on both, as expected, because CONFIG reads 0x0404_0424 for the layout
configuration and the harness expects the default one.

6 Default configuration
=======================

6.1 Latest run
--------------

``make synth`` was not run in this round. Its latest run was made at
``NUM_CORES`` 1 on the RTL of the second round of timing work, before the
output flops of ``stv_snp`` and ``stv_fab`` and the changes of the data
submodules for layout, which are not on the paths below. The machine was shared with four unit layouts and simulation builds.
The timing step buffers the mapped netlist with the pre-placement gain
buffering of ``repair_design`` at a fanout limit of 16, because without a
placement ``repair_design`` only resizes. The summary ends with
``FAIL synth``, because the WC setup slack after buffering is negative. The
results are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Figure
     - Value
   * - Standard cells
     - 811,455
   * - Area, cells and macros
     - 128,732 um²
   * - Macros
     - 32 ``fakeram_256x64``, 16 ``fakeram_512x8``, 13 ``fakeram_32x46``,
       20 ``fakeregfile_128x64``, 25 ``fakeregfile_32x46``
   * - Setup slack, mapped netlist, WC and BC
     - −6,005.2 ps and −1,139.5 ps
   * - Setup slack after buffering, WC and BC
     - −428.8 ps and +476.8 ps
   * - Reset net setup slack, WC and BC
     - −156,009.2 ps and −65,113.6 ps
   * - Run time, synthesis and timing
     - 153 min, of which 133 min in yosys with 2.1 GB peak memory

The previous run, on the RTL before the second round, ended at 693,012
cells and −1,606.3 ps at WC and +388.2 ps at BC after buffering. The ten
worst endpoints at WC, from −428.8 to −413.9 ps, all run from ``commit_q``
of the first thread in ``stv_abt`` to the registered victim answer
``victim_rsp_o`` of ``stv_tag``. The worst path after buffering into each
top-level instance at WC, and the cells of each unit summed over its kept
modules, are given in the following table. The top level's own logic is
279 cells.

.. list-table::
   :header-rows: 1
   :widths: 20 10 12 58

   * - Instance
     - Cells
     - Slack (ps)
     - From, to
   * - ``u_tag``
     - 47,474
     - −428.8
     - ``commit_q`` of ``stv_abt`` to ``victim_rsp_o``
   * - ``u_txs``
     - 343,606
     - −247.7
     - ``commit_q`` of ``stv_abt`` to ``capacity_q``
   * - ``u_mshr``
     - 81,281
     - +21.2
     - ``commit_q`` of ``stv_abt`` to ``u_install/u_wake/store_entry_q``
   * - top
     - 279
     - +33.5
     - ``apb_req_i`` to ``apb_rsp_o``
   * - ``u_ras``
     - 13,944
     - +186.9
     - ``apb_req_i`` to ``log_overflow_q``
   * - ``u_sig``
     - 100,964
     - +259.6
     - ``commit_q`` of ``stv_abt`` to ``u_victim/read_index_q``
   * - ``u_data``
     - 76,441
     - +344.2
     - tag copy macro read to the write data of a bank macro
   * - ``u_req.u_sdb``
     - in ``u_req``
     - +400.4
     - ``u_mshr/u_file/state_q`` to ``check_q``
   * - ``u_fab``
     - 26,262
     - +452.6
     - ``u_track/resend_pend_q`` to ``u_track/timer_q``
   * - ``u_wb``
     - 35,405
     - +467.0
     - ``u_mshr/u_file/state_q`` to ``spec_writer_q``
   * - ``u_req`` load pipes
     - in ``u_req``
     - +530.2
     - tag copy macro read to ``update_valid_o``
   * - ``u_abt``
     - 5,291
     - +838.1
     - ``u_sig/last_sent_q`` to ``conflict_addr_q``
   * - ``u_req.u_store``
     - in ``u_req``
     - +956.7
     - ``u_mshr/u_file/state_q`` to ``copy_q``
   * - ``u_snp``
     - 10,142
     - +962.6
     - tag copy macro read to ``pending_q``
   * - ``u_req.u_miss_table``
     - in ``u_req``
     - +987.7
     - ``rsp_ctx_q`` of a load pipe to ``count_q``

``u_req`` is 70,366 cells in all. At BC every instance has positive slack.
The two failing paths start at the commit flop of a thread, whose flash
fans out across the block, and end in the victim answer of ``stv_tag`` and
the write-set count of ``stv_txs``. The victim answer has since been
selected behind the flops of ``stv_tag`` (section 5.1), which this run does
not include. The unit budget runs of section 7 pass for ``stv_abt``,
``stv_tag`` and ``stv_txs``, but a unit timed alone drives one fixed load on
each output, so they do not see the buffering of that fanout.

6.2 Earlier run
---------------

``make synth`` finished for the default configuration in an earlier round. It was run with the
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

7 Units timed alone
===================

Each unit is synthesized and timed alone at the default configuration by
``make synth-budget-NAME``, with the port budgets of section 6.1 of the
microarchitecture document. An output to another unit is timed with a 70%
output delay and an input with a 30% input delay, ports that ``stv_top``
connects to its own ports keep 30% in and out, and the signals of
``syn/budgets.tcl`` have their own split. An input-to-output path is
therefore only met where a split names it. A unit passes when its setup
slack after the pre-placement buffering is not negative at WC and BC. The
report ``synth_timing.rpt`` gives the worst path from the inputs and to the
outputs besides the figures of section 6.

Two rounds of timing work were made with this method. The first registered
the events, the state-word reads and most unit outputs. The second replaced
the same-cycle handshakes between units by registered ones: misses are
placed one cycle after the pipe presents them, the REQ readies of
``stv_fab``, the allocation readies of ``stv_wb`` and the victim-buffer
readies of ``stv_sig`` leave flops, the snoop lookups and set locks leave
flops and ``stv_mshr`` registers them, the store data buffer requests its
banks one cycle ahead, the load pipes send the R update and the sibling
abort from flops, and the tag array takes the state words under named
splits.

The results are given in the following table, in ps after buffering. The
first column is of the block after the first round, with the splits of that
round. The second is of the block after the merge of the second round, on a
copy of main before its last fixes (the install's victim request, the
dropped bank read, the held copy REQ), run with ``SYN_CORES=1`` on a machine
shared with layouts and simulation builds, except where the note names
another RTL.

.. list-table::
   :header-rows: 1
   :widths: 15 17 17 51

   * - Unit
     - First round, WC and BC
     - Second round, WC and BC
     - Worst path after the second round, and note
   * - ``stv_abt``
     - +116.6, +151.0 (pass)
     - unchanged RTL (pass)
     - ``txop_i`` to ``txop_ready_o`` under its named split.
   * - ``stv_ras``
     - +88.7, +507.1 (pass)
     - +88.7, +507.1 (pass)
     - Unchanged RTL, run again on the branch of ``stv_fab``.
   * - ``stv_tag``
     - −729.1, −619.4
     - +24.3, +135.4 (pass)
     - ``state_i[95]`` to ``lookup_rsp_o[27]`` under the 80/20 split of the
       state words. Run again on the final RTL. The second round gave +16.4
       and +135.2 on the same path.
   * - ``stv_data``
     - −283.7, −48.5
     - +76.2, +304.5 (pass)
     - Read flop of a bank to ``sdb_rd_code_o``. Run after the changes of
       the data submodules for layout (section 4.3), which moved the BC
       figure from +299.2.
   * - ``stv_req_sdb``
     - −1,193.8, −599.7
     - +14.7, +359.2 (pass)
     - The forwarding answer under its named splits.
   * - ``stv_fab``
     - −747.7, −392.5
     - +185.9, +589.2 (pass)
     - ``mshr_req_i`` to ``u_track/addr_q``. Run after every output to
       another unit was given a flop of its own, for layout. Before that
       change the figure was +114.7 and +404.9, from
       ``u_track/resend_pend_q`` to ``wb_comp_valid_o``.
   * - ``stv_snp``
     - −402.9, −220.2
     - +443.7, +558.5 (pass)
     - ``lookup_req_o`` flop to ``wb_lookup_addr_o``. Run after the answer
       and abort outputs were given flops of their own, for layout. Before
       that change the figure was +109.5 and +391.6, from ``head_q`` to
       ``update_valid_o``.
   * - ``stv_txs``
     - −171.9, +20.8
     - +55.5, +139.0 (pass)
     - ``u_lookup/read_flash_q`` to ``state_o`` under the 80/20 split of the
       state words, on the RTL of the second round. The run on the final
       RTL was stopped in ABC after 55 minutes to free memory for layouts
       and gave no figure. A run takes about 100 minutes on a shared
       machine.
   * - ``stv_wb``
     - −1,204.1, −613.1
     - −477.8, −250.8
     - ``search_addr_i`` to ``search_hit_o``, the committed-line search of
       ``stv_mshr``, which is combinational from input to output. Every
       other endpoint passes.
   * - ``stv_sig``
     - −883.3, −448.5
     - −592.3, −307.0
     - ``vb_insert_i`` to ``vb_search_hit_o``, the same search among the
       committed victim-buffer entries, then ``txs_insert_i`` to
       ``sig_st_hit_o`` (−45.3 at WC) under the 90/10 split of the insert.
   * - ``stv_req``
     - −1,482.2, −863.1
     - −639.7, −334.5
     - ``thread_state_i`` to ``update_valid_o`` of the store pipe (the SET_WRITE
       decided from the thread state, the locks and the flash in S2), then
       ``miss_valid_o`` of the store pipe (−545.5) and ``snp_lock_i`` to
       ``copy_valid_o`` (−379.6).
   * - ``stv_req_store_pipe``
     - −717.7, −372.7
     - −698.4, −364.2
     - ``snp_lock_i`` to ``ecc_abort_taken_o``, ``miss_valid_o`` and
       ``update_valid_o``, the S2 outcome from the same-cycle locks. Inside
       ``stv_req`` the same outputs are the paths above. Run again on the
       RTL of the previous round, before the dirty field of the line-state
       update, after ``lookup_rsp_i`` and ``txop_ready_i`` were given the
       40% input delay of the load pipe in ``syn/budgets.tcl``, with the same
       figures and the same ten worst endpoints.
   * - ``stv_mshr``
     - −1,598.0, −790.3
     - −877.5, −446.0
     - ``flash_i`` to ``update_o``, the install's line-state update
       combinational from the flash, then ``thread_state_i`` and the
       install's victim flop to ``update_o`` (about −380) and ``copy_i`` to
       ``copy_ready_o`` (−331). Run on main with the fix of the install's
       victim request.

Seven units and the store data buffer now pass. The remaining failures are
the committed-line search of a miss (``stv_mshr`` asks ``stv_wb`` and
``stv_sig`` and uses the answer in the same cycle), the store pipe's S2
outcome from same-cycle locks and thread state, and the install's line-state
update from the flash. Each needs one more registered stage between two
units: a search answered in the next cycle, a store update sent from a flop
with its readers checking the register, and an install update registered
with ``stv_txs`` checking it. They were not built, because the second round
was the last of the two attempts, and they are listed as a known issue in
the README.

8 Not run
=========

The following were not run on the final RTL, so no figure of it is given:

* Layout of ``stv_sig``, ``stv_wb``, ``mshr_install`` and
  ``req_load_pipe1``. The run of ``mshr_install`` on earlier RTL was stopped
  in detailed routing (section 4.1).
* Layout of ``stv_snp``, ``mshr_file``, ``req_load_pipe0`` and
  ``req_store_pipe`` with the wider line-state update ports. Section 4.1
  gives their runs on the RTL before the dirty field.
* ``make synth-budget-NAME`` for every unit but ``stv_tag``. The run of
  ``stv_txs`` was stopped in ABC. Section 7 names the RTL of each figure.
* ``make synth`` at full size, so section 6 is of the RTL of the second
  round of timing work.
* The figures of section 3 and the cells per unit of section 5.1.
* ``make gate-harness-rtl``.
* Harness tests on the netlist with the ASAP7 Verilog cell models, which
  Verilator could not build. ``make gate`` is the only run that uses them.
