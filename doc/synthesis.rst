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
     - Every unit of ``PNR_UNITS`` and submodule of ``PNR_SUBUNITS``,
       ``PNR_JOBS`` at a time, failing when any of them misses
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

``make synth-layout`` synthesizes the whole block at the layout
configuration, and ``make gate`` and ``make gate-harness`` simulate its
netlist (section 5). The results are given in the following table. The setup
slack after buffering is positive at both corners, and the run passes.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Figure
     - Value
   * - RTL
     - a4ca727, ``NUM_CORES`` 2, on a shared machine
   * - Standard cells
     - 336,910
   * - Area, cells and macros
     - 48,003 um²
   * - Macros
     - 45 ``fakeram_32x46``, 41 ``fakeregfile_32x46``
   * - Setup slack, mapped netlist, WC and BC
     - −7,920.2 ps and −1,430.4 ps
   * - Setup slack after buffering, WC and BC
     - +119.2 ps and +519.0 ps
   * - Reset net setup slack, WC and BC
     - −72,386.6 ps and −29,641.8 ps
   * - Worst WC endpoint after buffering
     - ``apb_rsp_o``, from ``apb_req_i[35]``

The reset net figure is that of the unbuffered synchronized reset, which
the layout flow buffers as a tree. The cells of each unit are not summed for
this netlist.

3.2 Worst path per instance
---------------------------

The worst WC setup path after buffering into each top-level instance, in the
run of section 3.1, is given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - Instance
     - Slack WC (ps)
     - From, to
   * - top level
     - +119.2
     - ``apb_req_i`` to ``apb_rsp_o``
   * - ``u_abt`` thread 0
     - +875.4
     - ``u_req`` store pipe ``abort_pick_q`` to the thread's ``rsp_o``
   * - ``u_abt`` thread 1
     - +887.4
     - ``u_req`` store pipe ``abort_pick_q`` to the thread's ``rsp_o``
   * - ``u_data``
     - +629.2
     - ``u_tag`` tag copy read to a bank tile's write data
   * - ``u_fab``
     - +357.4
     - ``timer_q`` to ``mshr_rdat_valid_o``
   * - ``u_mshr``
     - +707.7
     - ``u_file`` ``state_q`` to ``store_line_o`` of the install's wake logic
   * - ``u_ras``
     - +156.1
     - ``apb_req_i`` to ``log_overflow_q``
   * - ``u_req`` load pipe 0
     - +856.1
     - ``u_tag`` tag copy read to the pipe's ``update_valid_o``
   * - ``u_req`` load pipe 1
     - +878.0
     - ``ld_req_i`` to the pipe's ``s1_q``
   * - ``u_req`` miss table
     - +1,105.6
     - load pipe 0 ``fix_line_o`` to ``query_hit_o``
   * - ``u_req`` store data buffer
     - +743.4
     - ``u_mshr`` ``state_q`` to ``check_q``
   * - ``u_req`` store pipe
     - +1,064.0
     - ``u_mshr`` ``state_q`` to a store queue entry
   * - ``u_sig``
     - +593.2
     - ``st_req_i`` to ``test_hit_q``
   * - ``u_snp``
     - +933.2
     - ``u_tag`` snoop copy read to ``abort_addr_q``
   * - ``u_tag``
     - +614.2
     - ``u_mshr`` ``state_q`` to ``victim_pick_q``
   * - ``u_txs``
     - +384.6
     - ``u_mshr`` ``state_q`` to the registered lookup words ``state_o``
   * - ``u_wb``
     - +1,027.9
     - ``u_mshr`` ``state_q`` to ``spec_writer_q``

4 Unit layout
=============

The layout configuration is laid out one unit at a time, because the whole
block is above 40,000 cells. Each unit is synthesized as its own top level
with ``Cfg`` set to ``StvLayoutCfg``, and the same configuration and
constraints as the whole block, so its ports carry the block's input and
output delays. ``u_data``, ``u_req``, ``u_mshr`` and ``u_sig`` are each
above 40,000 cells in the netlist of 20c0780, the last whose cells were
summed per unit. The first three are laid out by submodule (section 4.2).

4.1 Layout table
----------------

``make pnr-table`` prints the layout table as a ``list-table`` with one row
for every unit folder under ``build/syn/pnr``. It reads the metrics that the
flow writes into its ``logs`` folder, the ``pnr_timing.rpt`` of
``syn/pnr_timing.tcl`` and the ``wall_seconds`` file of ``make pnr-NAME``.
A unit whose metric, slack line or wall time is not found is named on the
error output and the command fails, so a missing figure never appears as a
blank or a zero. ``make pnr-NAME`` removes ``wall_seconds`` before it starts,
so a run that fails leaves its unit without a row. ``make pnr`` ends with the
same table for every unit of ``PNR_UNITS`` and ``PNR_SUBUNITS`` and fails
when one of them has no row or misses a requirement.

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
   * - RTL
     - Commit of the RTL that was laid out, added by hand

The units and submodules laid out to the end are given in the following
table, with the commit of the RTL each run was made on. A unit whose sources
are the same at that commit as in the current RTL, apart from package fields
that do not reach its ports, is not laid out again, and the flow gives the
same figures on the same sources (``pnr-data_bank`` and ``pnr-data_fix``
were run again and matched their earlier rows to the tenth of a ps). The
sources of ``stv_ras`` at f63aed5 differ from the current RTL only in
assertions. The runs were made at ``NUM_CORES`` 2 on a machine shared with up
to four other layouts and simulation builds, which accounts for their wall
times.

.. list-table::
   :header-rows: 1
   :widths: 10 8 8 8 5 7 8 7 8 7 8 7 9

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
     - RTL
   * - ``pnr-abt``
     - 6,631
     - 6,727
     - 0
     - 0
     - 0
     - +71.9
     - +56.9
     - +131.5
     - +22.8
     - 25 min
     - pass
     - beb904e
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
     - f63aed5
   * - ``pnr-snp``
     - 14,727
     - 15,605
     - 0
     - 0
     - 0
     - +79.7
     - +33.4
     - +382.3
     - +26.3
     - 93 min
     - pass
     - 92749a8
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
     - ceab94f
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
     - 9 min
     - pass
     - 92749a8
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
     - ceab94f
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
     - ceab94f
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
     - ceab94f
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
     - ceab94f
   * - ``pnr-req_load_pipe0``
     - 14,729
     - 15,700
     - 0
     - 0
     - 0
     - +4.6
     - +31.3
     - +38.2
     - +32.8
     - 22 min
     - pass
     - a4ca727
   * - ``pnr-req_load_pipe1``
     - 15,241
     - 16,288
     - 0
     - 0
     - 0
     - +4.3
     - +45.8
     - +36.9
     - +35.5
     - 22 min
     - pass
     - a4ca727
   * - ``pnr-req_miss_table``
     - 7,427
     - 7,149
     - 0
     - 0
     - 0
     - +396.0
     - +68.4
     - +525.9
     - +40.1
     - 105 min
     - pass
     - efad12e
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
     - ceab94f
   * - ``pnr-req_store_pipe``
     - 20,267
     - 20,211
     - 0
     - 0
     - 0
     - −508.0
     - +41.9
     - −271.3
     - +17.0
     - 42 min
     - fail
     - a4ca727
   * - ``pnr-txs``
     - 27,955
     - 27,222
     - 0
     - 0
     - 0
     - −158.5
     - +46.2
     - +5.0
     - +28.3
     - 46 min
     - fail
     - a4ca727
   * - ``pnr-mshr_copy``
     - 3,792
     - 4,082
     - 0
     - 0
     - 0
     - +212.0
     - +72.9
     - +450.8
     - +27.1
     - 19 min
     - pass
     - d7367f7
   * - ``pnr-mshr_fill``
     - 5,210
     - 6,129
     - 0
     - 0
     - 0
     - +48.6
     - +30.8
     - +269.1
     - −0.9
     - 40 min
     - fail
     - beb904e
   * - ``pnr-tag``
     - 24,231
     - 24,044
     - 0
     - 0
     - 0
     - −55.2
     - +42.8
     - +121.6
     - +29.0
     - 48 min
     - fail
     - 66062ed
   * - ``pnr-wb``
     - 26,968
     - 27,746
     - 0
     - 0
     - 0
     - −97.1
     - +60.3
     - +71.3
     - +27.5
     - 48 min
     - fail
     - 66062ed

Every finished run of the table routes every net with no DRC or antenna
violation, and every one but ``pnr-mshr_fill`` meets hold at both corners.
The worst path of each failing run is given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - Worst path
   * - ``pnr-mshr_fill``
     - Setup passes at both corners. Hold misses by 0.9 ps at BC, from the
       write-enable flop of a fill buffer tile to the ``wen_in`` pin of its
       ``fakeregfile_32x46`` macro, whose hold time is 50 ps.
   * - ``pnr-tag``
     - The tag copy's registered read to ``lookup_rsp_o`` under the 60/40
       split of the lookup answer, which pays the clock tree's insertion delay
       in a layout of the unit alone.
   * - ``pnr-wb``
     - The buffer read to ``snp_read_rsp_o`` under its 45/55 split, with the
       same insertion delay.
   * - ``pnr-req_store_pipe``
     - ``mshr_lock_i`` to ``sdb_push_valid_o``, and at BC ``ld_update_i`` to
       the same output, the S2 outcome of a store from inputs of its own
       cycle (locks, rollback and liveness, the load probes and invalidates,
       ``sdb_ready_i``), which has no time between the default port delays
       (section 7).
   * - ``pnr-txs``
     - The flop of ``sig_insert_o`` to its port under the 90/10 split, which
       the clock tree's insertion delay exceeds in a layout of the unit
       alone. BC setup passes.

The layouts that did not reach the timing report on the current RTL are
given in the following table, with the stage each reached and its worst WC
setup slack there, with propagated clocks, where the run printed one.

.. list-table::
   :header-rows: 1
   :widths: 16 16 10 10 48

   * - Target
     - Stage
     - Setup WC
     - RTL
     - Note
   * - ``pnr-mshr_install``
     - global routing
     - −614.6
     - d7367f7
     - Stopped with routing congestion after the timing repair (GRT-0116) at
       a utilization of 20%. The figure is that after clock tree synthesis, at
       the give-back port ``back_valid_o``, which runs combinationally from the
       joins, the victim answer, the copy locks and ``flash_i`` to the MSHR file.
   * - ``pnr-mshr_file``
     - not started
     - –
     - 5e0e8dd
     - Not started, for lack of memory beside the full-size synthesis. The
       last finished layout, on 4912aeb, missed by 668.2 ps at WC.
       ``make synth-unit-mshr_file`` misses by 472.3 ps at the hand-over of
       a line in the cycle of its last data beat.
   * - ``pnr-sig``
     - detailed routing
     - –
     - 539b1eb
     - At the default utilization of 40% clock tree synthesis found no legal
       site for a hold buffer (DPL-0036), so ``stv_sig`` is laid out at 30%.
       That run was killed by the kernel for memory in detailed routing at
       15.9 GB, beside the full-size synthesis. ``make synth-unit-sig`` misses
       by 33.3 ps at WC (``txs_insert_i`` to ``sig_st_hit_o``).
   * - ``pnr-data_sched``
     - detailed routing
     - –
     - 66062ed
     - Stopped in detailed routing to free memory for three other layouts.
       ``make synth-unit-data_sched`` gives +137.7 ps, with ``ld_steal_o``
       driven by its own flop (+550.9). The last finished layout, on
       ceab94f, missed by 0.6 ps at that output.

Every flop-to-output path of a unit laid out alone pays the insertion delay
of its clock tree, 110 to 140 ps at WC in the small units and about 250 ps
in ``stv_tag`` and ``stv_txs``, against the ideal clock of
``make synth-unit-NAME``, because the port delays are referenced to the clock
source. An output that leaves its flop through a 10% budget (the 90/10 splits
of ``sig_insert_o``, ``sig_insert_valid_o`` and ``parity_error_o`` of
``stv_txs``) cannot meet it in a layout of the sender alone, because the
insertion delay exceeds the 185.3 ps that the budget leaves after the
uncertainty.

4.2 Layout by submodule
-----------------------

``stv_data``, ``stv_req`` and ``stv_mshr`` are laid out by submodule. Each
submodule is laid out as its own top level by ``make pnr-NAME``, with the
same configuration and constraints as the units. The list ``PNR_SUBUNITS``
of ``syn/syn.mk`` names them, and ``make pnr-subunits`` runs them one after
another. ``Cfg`` is ``StvLayoutCfg`` in every run. A submodule with other
parameters has its full parameter list in ``PNR_PARAMS_NAME``, each value
written as the expression of the parent instance with ``StvLayoutCfg`` in
place of ``Cfg``. ``PNR_DESIGN_NAME`` gives the module where the target name
differs from it. The submodules of ``stv_data`` and ``stv_req`` are given in
the following table.

.. list-table::
   :header-rows: 1
   :widths: 26 28 34 12

   * - Target
     - Module
     - Parameters
     - Instances
   * - ``pnr-data_bank``
     - ``stv_ram_1rw``
     - ``Depth`` 32, ``Width`` 72
     - 16
   * - ``pnr-data_fix``
     - ``stv_data_fix``
     - ``Cfg``
     - 2
   * - ``pnr-data_line_rd``
     - ``stv_data_line_rd``
     - ``Cfg``
     - 2
   * - ``pnr-data_line_wr``
     - ``stv_data_line_wr``
     - ``Cfg``
     - 1
   * - ``pnr-data_sched``
     - ``stv_data_sched``
     - ``Cfg``, ``FixSlots`` 5
     - 1
   * - ``pnr-data_scrub``
     - ``stv_data_scrub``
     - ``Cfg``
     - 1
   * - ``pnr-req_load_pipe0``
     - ``stv_req_load_pipe``
     - ``Cfg``, ``Port`` 0
     - 1
   * - ``pnr-req_load_pipe1``
     - ``stv_req_load_pipe``
     - ``Cfg``, ``Port`` 1
     - 1
   * - ``pnr-req_miss_table``
     - ``stv_req_miss_table``
     - ``Entries`` 8
     - 1
   * - ``pnr-req_sdb``
     - ``stv_req_sdb``
     - ``Cfg``
     - 1
   * - ``pnr-req_store_pipe``
     - ``stv_req_store_pipe``
     - ``Cfg``
     - 1
   * - ``pnr-req_store_queue``
     - ``stv_req_store_queue``
     - ``Depth`` 4
     - 2

``make synth-unit-NAME`` runs the synthesis and timing steps of
``make pnr-NAME`` with the same settings in ``build/syn/unit/NAME``. Its
results are given in the following table, with the setup slack of
``syn/synth_timing.tcl`` after buffering in ps and the commit of the RTL.
A dash marks a figure that the run did not record. The submodules of
``stv_data`` are timed under the splits between submodules that
``syn/budgets.tcl`` gives (section 6.1 of the microarchitecture document),
and the others under the inter-unit budget on every port.

.. list-table::
   :header-rows: 1
   :widths: 22 11 11 10 46

   * - Target
     - Setup WC
     - Setup BC
     - RTL
     - Worst path
   * - ``synth-unit-data_bank``
     - +263.1
     - +291.6
     - ceab94f
     - macro read to ``rdata_o``
   * - ``synth-unit-data_fix``
     - +196.0
     - +374.7
     - 72c7d2f
     - ``bank_row_i`` to a slot flop
   * - ``synth-unit-data_line_rd``
     - +254.0
     - +402.5
     - ceab94f
     - ``bank_row_i`` to ``cancel_q``
   * - ``synth-unit-data_line_wr``
     - +314.1
     - +433.7
     - ceab94f
     - ``grant_i`` to ``done_q``
   * - ``synth-unit-data_sched``
     - +137.7
     - +358.2
     - 07e65f9
     - ``ld_valid_i`` to ``line_wr_grant_o``; ``ld_steal_o`` +550.9
   * - ``synth-unit-data_scrub``
     - +169.6
     - +365.6
     - 72c7d2f
     - ``bank_row_i`` to the plan flops
   * - ``synth-unit-req_load_pipe0``
     - +39.8
     - +55.0
     - bdfe5eb
     - tag way to ``sdb_early_query_o`` under its 5% window
   * - ``synth-unit-req_load_pipe1``
     - +39.8
     - +55.0
     - bdfe5eb
     - as port 0
   * - ``synth-unit-req_miss_table``
     - +550.9
     - +609.6
     - efad12e
     - –
   * - ``synth-unit-req_sdb``
     - +48.3
     - +485.7
     - 62e494b
     - –
   * - ``synth-unit-req_store_pipe``
     - −643.1
     - −334.8
     - 0af48ca
     - the S2 outcome from inputs of the same cycle
   * - ``synth-unit-mshr_file``
     - −472.3
     - −252.8
     - 5e0e8dd
     - ``fab_rdat_i`` to ``move_o``, the hand-over of a line in the cycle of
       its last data beat
   * - ``synth-unit-mshr_install``
     - −619.7
     - −326.9
     - d7367f7
     - the give-back port ``back_*``, combinational from the joins, the victim
       answer, the copy locks and ``flash_i``
   * - ``synth-unit-mshr_copy``
     - +395.3
     - +531.2
     - d7367f7
     - –
   * - ``synth-unit-mshr_fill``
     - +366.1
     - +409.3
     - d7367f7
     - –
   * - ``synth-unit-tag``
     - +79.7
     - +136.0
     - 07e65f9
     - ``victim_i`` to ``victim_set_o``; the lookup answer +253.8
   * - ``synth-unit-txs``
     - +80.3
     - +139.0
     - 8e8ba87
     - ``parity_error_o`` and ``sig_insert_o`` under their 90/10 splits
   * - ``synth-unit-wb``
     - +76.2
     - +134.2
     - 5e0e8dd
     - ``snp_read_rsp_o`` (+166) and ``fab_wdat_o`` (+250), from flops
   * - ``synth-unit-sig``
     - −33.3
     - +209.1
     - 5e0e8dd
     - ``txs_insert_i`` to ``sig_st_hit_o`` under the 90/10 split of the insert

In the runs of the ``stv_data`` submodules of ceab94f every flop-to-output
path has at least +347.6 ps at WC, to leave room for the clock insertion
delay of a layout.

Each data bank holds two ``fakeram_32x46`` macros and the flops that keep the
last word read, and one layout stands for all 16 banks. The two load pipes
differ in ``Port``, because port 1 also checks the bank claimed by port 0,
so both are laid out. ``stv_req_store_pipe`` holds one
``stv_req_store_queue`` per thread and is laid out with them. The queue is
therefore left out of ``PNR_SUBUNITS``, and ``pnr-req_store_queue`` serves
only to check it alone.

``stv_mshr`` is laid out as ``mshr_file``, ``mshr_install``,
``mshr_copy`` (the clean-copy engine ``stv_mshr_copy``) and ``mshr_fill``
(the fill buffer, ``stv_ram_1r1w`` with the parameters of ``u_fill``).

The submodule layouts do not cover the logic of the unit tops. In
``stv_data`` this is the read return of the store data buffer with its merge
decoder, the write-back slots of the line reads and the scrubber, the error
event holding and selection, error injection and the bank request wiring
(10,625 cells at the default configuration in the run of section 6). In
``stv_mshr`` it is the fill buffer write staging, the arbitration of the line
read, writeback and line-state update ports between the install and the copy
engine, the error and abort registers, and the line drops and rollbacks that
are applied to the record handed from the MSHR file to the install
(8,542 cells). The logic of ``stv_req`` is below the threshold for a kept
module, so yosys merges it into ``stv_top``. This logic is timed only by
``make synth``, ``make synth-layout`` and ``make synth-budget-NAME`` of its
unit. A path from one submodule into another is timed in each layout against
the block's port delays (705.9 ps at each end) and never as a whole. In the
block, ``bank_row_o`` of ``stv_data_sched`` drives the address of the bank
macro directly, so its layout alone charges that path a larger output delay
than the block does.

5 Gate-level check
==================

5.1 Reset and first miss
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

The results are given in the following table. ``make gate`` runs on the
netlist of section 3.1.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - Run
     - RTL
     - Result
   * - ``make gate``
     - a4ca727
     - Pass. No control output unknown from reset onwards. The load miss was
       answered 21 cycles after acceptance and the hit 3 cycles after.
   * - ``make gate-rtl``
     - da3ee41
     - Pass. Not run on the current RTL.

5.2 Harness tests on the netlist
--------------------------------

``make gate-harness`` runs tests of the top-level suite on the netlist of
``make synth-layout`` with the C++ harness, in Verilator. The harness top
``dv/tb/stv_tb.sv`` is used as it is, except that ``stv_top`` is instantiated
without its ``Cfg`` parameter, because the netlist has none. The netlist keeps
the port names and widths of ``stv_top``, so the packed structs of the top
connect to its ports directly.

Verilator 5.052 does not finish building the hierarchical netlist with the
ASAP7 Verilog cell models, and stays in one loop at 2.9 GB for more than
30 minutes. The netlist is therefore flattened in yosys first, with every
cell replaced by its function and flop from the TT Liberty files of the
platform. The macros remain instances and are simulated with the models of
``dv/unit/ram/macros``, as in ``make gate``. The model is compiled with
``-O1``, without tracing, and every flop and macro word starts random
(``--x-initial unique``). Verilator has two-state values, so this run does
not check for unknown outputs. That check stays with ``make gate``, which
also covers the Verilog cell models. Flops whose outputs drive nothing are
removed by the flattening.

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

The results are given in the following table. ``make gate-harness`` runs on
the netlist of section 3.1.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Run
     - RTL
     - Result
   * - ``make gate-harness``, flattening
     - a4ca727
     - 133 s.
   * - ``make gate-harness``, build
     - a4ca727
     - 606 s with 9.3 GB peak memory, Verilator pass and C++ compile, with
       two unit layouts beside it.
   * - ``make gate-harness``, tests
     - a4ca727
     - Pass for all three tests, each in at most 1 s.
   * - ``make gate-harness-rtl``
     - da3ee41
     - Pass for all three tests. Not run on the current RTL.

6 Default configuration
=======================

``make synth`` synthesizes the whole block at the default configuration. The
timing step buffers the mapped netlist with the pre-placement gain buffering
of ``repair_design`` at a fanout limit of 16, because without a placement
``repair_design`` only resizes. The run passes when the setup slack after
buffering is not negative at WC and BC. The results of the run on the
current RTL are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Figure
     - Value
   * - RTL
     - a4ca727, ``NUM_CORES`` 2, on a machine shared with simulation and
       unit synthesis runs
   * - Standard cells
     - 821,277
   * - Area, cells and macros
     - 129,864 um²
   * - Macros
     - 32 ``fakeram_256x64``, 16 ``fakeram_512x8``, 13 ``fakeram_32x46``,
       20 ``fakeregfile_128x64``, 25 ``fakeregfile_32x46``
   * - Setup slack, mapped netlist, WC and BC
     - −6,005.2 ps and −1,139.5 ps
   * - Setup slack after buffering, WC and BC
     - −0.8 ps and +513.0 ps
   * - Reset net setup slack, WC and BC
     - −160,162.8 ps and −66,015.1 ps
   * - Worst WC endpoint after buffering
     - ``u_txs/u_lookup/gen_read[0].error_q``, from
       ``u_mshr/u_file/app_swap_q[0]``
   * - Run time, synthesis and timing
     - about 45 min

The run misses by 0.8 ps at WC. Its worst endpoints are the registered
lookup words of ``stv_txs`` and their error flags, reached from the
registered swap-back placement of the MSHR file through the MSHR line lock
and the store pipe's S2 SET_WRITE update into the next-state planes that the
lookup reads. The store pipe's part is its budget miss of section 7. Every
other instance has positive slack at WC, ``u_ras`` +94.9 ps, ``u_tag``
+139.3 ps and ``u_mshr`` +195.2 ps the smallest, and every instance has
positive slack at BC. The error flush search of ``stv_txs``, which ended the
worst paths before, now reads the state flops and no input of its cycle.
Closing the rest needs the MSHR line lock to leave a flop or the store
pipe's S2 outcome to be taken apart as section 7 describes.

7 Units timed alone
===================

Each unit is synthesized and timed alone at the default configuration by
``make synth-budget-NAME``, with the port budgets of section 6.1 of the
microarchitecture document. An output to another unit is timed with a 70%
output delay and an input with a 30% input delay, ports that ``stv_top``
connects to its own ports keep 30% in and out, and the signals of
``syn/budgets.tcl`` have their own split. An input-to-output path is
therefore only met where a split names it. A unit passes when its setup
slack after the pre-placement buffering is not negative at WC and BC.

The handshakes between units are registered. The events, the state-word
reads and most unit outputs leave flops. The miss searches of the writeback
and victim buffers are answered from flops in the cycle after their address,
which the pipes' miss flops give in the miss cycle. The install's line-state
update, eviction and inserts, the clean-copy engine's ready and CLEAN, the
load responses and the T+1 liveness of the load pipes and the miss table's
answer to the store pipe leave flops.

The results are given in the following table, in ps after buffering, with
the commit of the RTL of each run. The sources of ``stv_ras`` at d4f9074
differ from the current RTL only in assertions.

.. list-table::
   :header-rows: 1
   :widths: 17 19 10 54

   * - Unit
     - WC and BC
     - RTL
     - Worst path, and note
   * - ``stv_abt``
     - +116.5, +150.9 (pass)
     - beb904e
     - ``txop_i`` to ``txop_ready_o`` under its named split.
   * - ``stv_ras``
     - +88.7, +507.1 (pass)
     - d4f9074
     - –
   * - ``stv_tag``
     - +23.4, +135.4 (pass)
     - 07e65f9
     - –
   * - ``stv_data``
     - +76.2, +304.4 (pass)
     - 07e65f9
     - Read flop of a bank to ``sdb_rd_code_o``.
   * - ``stv_req_sdb``
     - +14.7, +359.2 (pass)
     - ceab94f
     - The forwarding answer under its named splits.
   * - ``stv_fab``
     - +185.9, +589.2 (pass)
     - 074e46c
     - ``mshr_req_i`` to ``u_track/addr_q``.
   * - ``stv_snp``
     - +443.7, +558.5 (pass)
     - 19f16c8
     - ``lookup_req_o`` flop to ``wb_lookup_addr_o``.
   * - ``stv_txs``
     - +80.3, +139.0 (pass)
     - a4ca727
     - ``parity_error_o`` and ``sig_insert_o`` under their 90/10 splits.
   * - ``stv_wb``
     - +47.4, +118.6 (pass)
     - 5e0e8dd
     - ``flash_i`` to ``fab_req_valid_o`` under its 60/40 split.
   * - ``stv_mshr``
     - +28.8, +256.6 (pass)
     - beb904e
     - The install's flop of ``u_seq`` to ``victim_o``.
   * - ``stv_sig``
     - −1.2, +218.6
     - beb904e
     - ``txs_insert_i`` to ``sig_st_hit_o``, the compare of an insert that
       arrives 10% into the cycle with the registered test address. Every other
       endpoint passes.
   * - ``stv_req``
     - −463.0, −250.2
     - a4ca727
     - ``snp_lock_i`` to the store pipe's ``update_valid_o``, then its
       ``miss_valid_o`` (−443.3) and ``copy_valid_o`` (−425.6). Every other
       endpoint passes.
   * - ``stv_req_store_pipe``
     - −465.0, −250.8
     - a4ca727
     - ``snp_lock_i`` to ``miss_valid_o``, ``store_probe_o`` and
       ``update_valid_o`` (−461.1), ``sdb_push_valid_o`` (−417.2) and
       ``copy_valid_o`` (−399.6), and ``load_t2_i`` to ``ecc_abort_taken_o``
       (−371.0). The core-port paths to ``lookup_valid_o`` and
       ``lookup_req_o`` fail only alone, where they get the inter-unit budget.

The remaining failures are the store pipe's S2 outcome and clean-copy
valid, and the compare in ``stv_sig`` of a signature insert that leaves
``stv_txs`` under the 90/10 split. The S2 outcome is written as flat terms,
in which the locks, the load probes, the thread state and the store buffer
ready of its own cycle meet candidates taken from flops at the last gates.
Each of its failing paths is therefore the compare of a line address that
arrives at 30% of the period with the line of S2, followed by a few gates.
The clean-copy valid compares the snoop locks with the oldest request's
line in the same way. Closing the first needs the lock sources to raise
their locks one cycle ahead, or a registered S3 update that every reader
checks. Closing the second needs ``stv_sig`` to take the insert one cycle
later and to check the registered insert, which also removes the 90/10
split that the layout of ``stv_txs`` cannot meet (section 4.1).

8 Not run
=========

A figure whose RTL is given as a commit other than the current RTL was not
run again on the current RTL. The current RTL is a4ca727. The layouts of
section 4.1 that did not finish on it are listed there. ``make gate-rtl`` and
``make gate-harness-rtl`` were last run on da3ee41 (section 5).
``make synth-unit-req_store_queue`` was not run after the store queue was
changed to keep its oldest store in entry 0. The harness tests were never run
on the netlist with the ASAP7 Verilog cell models, which Verilator could not
build, so ``make gate`` is the only run that uses them.
