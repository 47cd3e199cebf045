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
     - da3ee41, ``NUM_CORES`` 2, on a shared machine
   * - Standard cells
     - 334,850
   * - Area, cells and macros
     - 47,568 um²
   * - Macros
     - 45 ``fakeram_32x46``, 41 ``fakeregfile_32x46``
   * - Setup slack, mapped netlist, WC and BC
     - −7,920.2 ps and −1,430.4 ps
   * - Setup slack after buffering, WC and BC
     - +111.5 ps and +523.6 ps
   * - Reset net setup slack, WC and BC
     - −71,761.4 ps and −29,460.2 ps
   * - Worst WC endpoint after buffering
     - ``u_ras/log_overflow_q``, from ``apb_req_i[35]``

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
     - +128.0
     - ``apb_req_i`` to ``apb_rsp_o``
   * - ``u_abt`` thread 0
     - +859.4
     - ``u_sig`` ``pending_q`` to the thread's ``rsp_o``
   * - ``u_abt`` thread 1
     - +901.7
     - ``u_sig`` ``pending_q`` to the thread's ``rsp_o``
   * - ``u_data``
     - +273.7
     - ``u_tag`` tag copy read to a bank macro's write data
   * - ``u_fab``
     - +362.8
     - ``timer_q`` to ``mshr_rdat_valid_o``
   * - ``u_mshr``
     - +369.9
     - ``u_install`` ``inst_addr_o`` to ``store_line_o`` of its wake logic
   * - ``u_ras``
     - +111.5
     - ``apb_req_i`` to ``log_overflow_q``
   * - ``u_req`` load pipe 0
     - +588.8
     - ``u_tag`` tag copy read to the pipe's ``update_o``
   * - ``u_req`` load pipe 1
     - +612.8
     - ``u_tag`` tag copy read to the pipe's ``update_valid_o``
   * - ``u_req`` miss table
     - +1,127.6
     - load pipe 0 ``miss_line_o`` to ``count_q``
   * - ``u_req`` store data buffer
     - +484.5
     - ``u_mshr`` ``state_q`` to ``check_q``
   * - ``u_req`` store pipe
     - +1,116.4
     - ``st_req_i`` to a store queue entry
   * - ``u_sig``
     - +569.0
     - ``u_req`` store pipe ``inflight_s2_o`` to ``test_hit_q``
   * - ``u_snp``
     - +807.8
     - ``u_tag`` snoop copy read to ``abort_addr_q``
   * - ``u_tag``
     - +305.0
     - ``u_mshr`` ``inst_addr_o`` to ``victim_pick_q``
   * - ``u_txs``
     - +254.2
     - ``u_mshr`` ``inst_addr_o`` to ``parity_next_q``
   * - ``u_wb``
     - +796.8
     - ``u_mshr`` ``inst_addr_o`` to ``superseded_q``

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
   * - RTL
     - Commit of the RTL that was laid out, added by hand

The units and submodules laid out to the end are given in the following
table. A run made before ceab94f on sources of the unit that ceab94f leaves
unchanged, apart from package fields that do not reach its ports, is given
as ceab94f. The sources of ``stv_ras`` at f63aed5 differ from ceab94f only
in assertions. The rows of 1344366 and 4912aeb predate the dirty field of
the line-state update, so each of their update ports is one bit narrower.
The runs were made at ``NUM_CORES`` 2 on a machine shared with up to three
other layouts, a CI run and simulation builds, which accounts for their wall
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
     - ceab94f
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
     - 1344366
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
     - ceab94f
   * - ``pnr-txs``
     - 32,329
     - 31,459
     - 0
     - 0
     - 0
     - −186.2
     - +53.5
     - −13.2
     - +28.2
     - 55 min
     - fail
     - da3ee41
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
     - ceab94f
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
     - ceab94f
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
     - 4912aeb
   * - ``pnr-req_load_pipe0``
     - 14,280
     - 15,291
     - 0
     - 0
     - 0
     - −472.7
     - +54.1
     - −368.4
     - +31.1
     - 37 min
     - fail
     - da3ee41
   * - ``pnr-req_load_pipe1``
     - 14,461
     - 15,552
     - 0
     - 0
     - 0
     - −475.0
     - +47.2
     - −364.9
     - +32.1
     - 37 min
     - fail
     - da3ee41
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
     - 23,064
     - 22,995
     - 0
     - 0
     - 0
     - −608.6
     - +36.4
     - −313.2
     - +31.7
     - 61 min
     - fail
     - da3ee41

Every finished run of the table routes every net with no DRC or antenna
violation and meets hold at both corners. The worst setup path at WC of each
failing run is given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - Worst setup path at WC
   * - ``pnr-tag``
     - The tag copy read through the parity of the tag entries to
       ``lookup_rsp_o``, under the 60/40 split of the lookup answer, with a
       clock insertion delay of about 245 ps at the launching flop. The
       victim answer is not among the failing paths.
   * - ``pnr-txs``
     - The registered flash of ``u_lookup`` through the replay to
       ``state_o``, under the 80/20 split of the state words, which leaves
       420 ps after a clock insertion delay of about 203 ps at the flop. At
       BC the flop of ``sig_insert_o`` to its port fails, whose 90/10 split
       leaves the sender 235 ps.
   * - ``pnr-data_sched``
     - The flop of ``ld_steal_o`` to its port, 0.6 ps short of the 30% left
       by the output delay once the clock insertion delay is paid.
   * - ``pnr-req_miss_table``
     - ``query_line_i`` to ``query_hit_o``, the combinational query of a
       pending load by the store pipe's S2 line. Both ends keep the default
       budget, so the path has no time between the port delays.
   * - ``pnr-mshr_file``
     - ``update_all_i`` to ``move_o``, combinational from the line-state
       updates to the MSHR moves. Both ends keep the default budget.
   * - ``pnr-req_load_pipe0``, ``pnr-req_load_pipe1``
     - ``thread_state_i`` to ``ld_rsp_o``, the liveness check of a tracked
       load's transaction on its way to the response port, at 30% in and
       30% out. At BC ``lookup_rsp_i`` to ``probe_t1_o`` fails. Both pipes
       are laid out at a utilization of 30%
       (``PNR_UTILIZATION_req_load_pipe0`` and
       ``PNR_UTILIZATION_req_load_pipe1``), because the 2,690 pins do not
       fit the die edge at the default.
   * - ``pnr-req_store_pipe``
     - ``mshr_lock_i`` to ``miss_valid_o``, the S2 outcome from same-cycle
       locks (section 7). At BC ``mshr_lock_i`` to ``sdb_push_valid_o``
       fails.

The worst setup path at WC of ``stv_abt`` runs from ``txop_i`` to
``txop_ready_o`` within one cycle, under the split that section 6.1 of the
microarchitecture document names, that of ``stv_ras`` from ``apb_req_i``
to ``apb_rsp_o``, within one cycle, and that of ``stv_snp`` from the clock
through the flop of ``lookup_req_o`` to ``wb_lookup_addr_o``. ``stv_snp``
carries whole lines on its ports, so its pins fit the die edge only at a
utilization of 20% (``PNR_UTILIZATION_snp``).

The layouts that were stopped before the timing report are given in the
following table, with the stage each reached and its worst WC setup slack
there, with propagated clocks. The runs of ``stv_sig`` and ``stv_wb`` were
stopped to free memory for other runs. The reason for stopping the run of
``mshr_install`` was not recorded.

.. list-table::
   :header-rows: 1
   :widths: 13 20 11 10 46

   * - Target
     - Stage
     - Setup WC
     - RTL
     - Worst path, and note
   * - ``pnr-sig``
     - after global routing
     - −447.9
     - ceab94f
     - ``vb_search_addr_i`` to ``vb_search_hit_o``, the combinational
       committed-line search of a miss.
   * - ``pnr-wb``
     - after global routing
     - −462.1
     - 1cc25bb
     - ``search_addr_i`` to ``search_hit_o``, the same search in the
       writeback buffer.
   * - ``pnr-mshr_install``
     - in detailed routing
     - –
     - f275ddb
     - The install sequences, the victim handling and the clean-copy
       engine's requests. Its 4,393 pins need a utilization of 15%
       (``PNR_UTILIZATION_mshr_install``).

Every flop-to-output path of a unit laid out alone loses the insertion
delay of its clock tree, about 250 ps, against the ideal clock of
``make synth-unit-NAME``, because the port delays are referenced to the
clock source. An output must therefore leave its flop with more than about
300 ps of slack in synthesis to pass layout.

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
``syn/synth_timing.tcl`` after buffering in ps. A dash marks a figure that
the run did not record. The submodules of ``stv_data`` are timed under the
splits between submodules that ``syn/budgets.tcl`` gives (section 6.1 of the
microarchitecture document), and the others under the inter-unit budget on
every port.

.. list-table::
   :header-rows: 1
   :widths: 22 10 11 11 10 36

   * - Target
     - Cells
     - Setup WC
     - Setup BC
     - RTL
     - Worst path
   * - ``synth-unit-data_bank``
     - –
     - +263.1
     - +291.6
     - ceab94f
     - macro read to ``rdata_o``
   * - ``synth-unit-data_fix``
     - –
     - +196.0
     - +374.7
     - 72c7d2f
     - ``bank_row_i`` to a slot flop
   * - ``synth-unit-data_line_rd``
     - –
     - +254.0
     - +402.5
     - ceab94f
     - ``bank_row_i`` to ``cancel_q``
   * - ``synth-unit-data_line_wr``
     - –
     - +314.1
     - +433.7
     - ceab94f
     - ``grant_i`` to ``done_q``
   * - ``synth-unit-data_sched``
     - –
     - +145.5
     - +346.9
     - ceab94f
     - ``ld_valid_i`` to ``line_wr_grant_o``
   * - ``synth-unit-data_scrub``
     - –
     - +169.6
     - +365.6
     - 72c7d2f
     - ``bank_row_i`` to the plan flops
   * - ``synth-unit-req_load_pipe0``
     - 7,835
     - +377.4
     - +648.9
     - 9ba3d10
     - –
   * - ``synth-unit-req_load_pipe1``
     - 7,945
     - +378.8
     - +642.6
     - 9ba3d10
     - –
   * - ``synth-unit-req_miss_table``
     - 5,632
     - +325.6
     - +620.8
     - 9ba3d10
     - –
   * - ``synth-unit-req_sdb``
     - 9,533
     - +48.3
     - +485.7
     - 62e494b
     - –
   * - ``synth-unit-req_store_pipe``
     - 13,851
     - +189.2
     - +552.2
     - 9ba3d10
     - –
   * - ``synth-unit-req_store_queue``
     - 4,677
     - +1,058.2
     - +1,335.9
     - 9ba3d10
     - –

In the runs of the ``stv_data`` submodules every flop-to-output path has at
least +347.6 ps at WC, to leave room for the clock insertion delay of a
layout.

Each data bank holds two ``fakeram_32x46`` macros and the flops that keep the
last word read, and one layout stands for all 16 banks. The two load pipes
differ in ``Port``, because port 1 also checks the bank claimed by port 0,
so both are laid out. ``stv_req_store_pipe`` holds one
``stv_req_store_queue`` per thread and is laid out with them. The queue is
therefore left out of ``PNR_SUBUNITS``, and ``pnr-req_store_queue`` serves
only to check it alone.

The submodule layouts do not cover the logic of the unit tops. In
``stv_data`` this is the read return of the store data buffer with its merge
decoder, the write-back slots of the line reads and the scrubber, the error
event holding and selection, error injection and the bank request wiring.
The logic of ``stv_req`` is below the threshold for a kept module, so yosys
merges it into ``stv_top``. ``stv_mshr`` is laid out as ``mshr_file`` and
``mshr_install``, without its fill buffer and clean-copy engine. A path from
one submodule into another is timed in each layout against the block's port
delays (705.9 ps at each end) and never as a whole. In the block,
``bank_row_o`` of ``stv_data_sched`` drives the address of the bank macro
directly, so its layout alone charges that path a larger output delay than
the block does.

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
     - da3ee41
     - Pass. No control output unknown from reset onwards. The load miss was
       answered 21 cycles after acceptance and the hit 3 cycles after.
   * - ``make gate-rtl``
     - da3ee41
     - Pass.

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
     - da3ee41
     - 141 s.
   * - ``make gate-harness``, build
     - da3ee41
     - 636 s with 9.2 GB peak memory, Verilator pass and C++ compile, with
       two unit budget runs beside it.
   * - ``make gate-harness``, tests
     - da3ee41
     - Pass for all three tests, each in at most 1 s.
   * - ``make gate-harness-rtl``
     - da3ee41
     - Pass for all three tests. Its build time and memory were not
       recorded in this run.

6 Default configuration
=======================

``make synth`` synthesizes the whole block at the default configuration. The
timing step buffers the mapped netlist with the pre-placement gain buffering
of ``repair_design`` at a fanout limit of 16, because without a placement
``repair_design`` only resizes. The summary ends with ``FAIL synth``,
because the WC setup slack after buffering is negative. The results are
given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Figure
     - Value
   * - RTL
     - 20c0780, ``NUM_CORES`` 1, on a machine shared with four unit
       layouts and simulation builds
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

The ten worst endpoints at WC, from −428.8 to −413.9 ps, all run from
``commit_q`` of the first thread in ``stv_abt`` to the registered victim
answer ``victim_rsp_o`` of ``stv_tag``. The worst path after buffering into
each top-level instance at WC, and the cells of each unit summed over its
kept modules, are given in the following table. The top level's own logic is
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
the write-set count of ``stv_txs``. From ceab94f on, the victim answer is
selected behind the way flops of ``stv_tag``, which this run does not
include. The unit budget runs of section 7 pass for ``stv_abt``,
``stv_tag`` and ``stv_txs``, but a unit timed alone drives one fixed load on
each output, so they do not see the buffering of that fanout.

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

The handshakes between units are registered. The events, the state-word
reads and most unit outputs leave flops. Misses are placed one cycle after
the pipe presents them, the REQ readies of ``stv_fab``, the allocation
readies of ``stv_wb`` and the victim-buffer readies of ``stv_sig`` leave
flops, the snoop lookups and set locks leave flops and ``stv_mshr``
registers them, the store data buffer requests its banks one cycle ahead,
the load pipes send the R update and the sibling abort from flops, and the
tag array takes the state words under named splits.

The results are given in the following table, in ps after buffering. A run
made before ceab94f on sources of the unit that ceab94f leaves unchanged,
apart from package fields that do not reach its ports, is given as ceab94f.
The sources of ``stv_ras`` at d4f9074 differ from ceab94f only in
assertions.

.. list-table::
   :header-rows: 1
   :widths: 17 19 10 54

   * - Unit
     - WC and BC
     - RTL
     - Worst path, and note
   * - ``stv_abt``
     - +116.6, +151.0 (pass)
     - ceab94f
     - ``txop_i`` to ``txop_ready_o`` under its named split.
   * - ``stv_ras``
     - +88.7, +507.1 (pass)
     - d4f9074
     - –
   * - ``stv_tag``
     - +24.3, +135.4 (pass)
     - ceab94f
     - ``state_i[95]`` to ``lookup_rsp_o[27]`` under the 80/20 split of the
       state words.
   * - ``stv_data``
     - +76.2, +304.5 (pass)
     - 19f16c8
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
     - +48.0, +139.0 (pass)
     - da3ee41
     - A registered update edit of ``u_lookup`` to ``state_o`` under the
       80/20 split of the state words. The injected flip is registered per
       way, and the rollback wipe selects between the replay of a kept and a
       wiped line.
   * - ``stv_wb``
     - −477.8, −250.8
     - d4f9074
     - ``search_addr_i`` to ``search_hit_o``, the committed-line search of
       ``stv_mshr``, which is combinational from input to output. Every
       other endpoint passes.
   * - ``stv_sig``
     - −592.3, −307.0
     - ceab94f
     - ``vb_insert_i`` to ``vb_search_hit_o``, the same search among the
       committed victim-buffer entries, then ``txs_insert_i`` to
       ``sig_st_hit_o`` (−45.3 at WC) under the 90/10 split of the insert.
   * - ``stv_req``
     - −707.7, −369.6
     - da3ee41
     - ``thread_state_i`` to ``update_valid_o`` of the store pipe (the
       SET_WRITE decided from the thread state, the locks and the flash in
       S2), then ``miss_valid_o`` of the store pipe (−584.4), ``snp_lock_i``
       to ``copy_valid_o`` (−393.4), ``lookup_rsp_i`` to port 1's
       ``ld_bank_valid_o`` (−39.2) and ``st_req_i`` to the store pipe's
       ``lookup_valid_o`` (−10.2).
   * - ``stv_req_store_pipe``
     - −633.5, −333.4
     - da3ee41
     - ``load_t2_i`` to ``store_probe_o`` and ``update_valid_o``, then
       ``ecc_abort_taken_o`` and ``sdb_push_valid_o``, the S2 outcome from
       the loads and locks of the same cycle. Inside ``stv_req`` the same
       outputs are the paths above.
   * - ``stv_mshr``
     - −877.5, −446.0
     - 60b8041
     - ``flash_i`` to ``update_o``, the install's line-state update
       combinational from the flash, then ``thread_state_i`` and the
       install's victim flop to ``update_o`` (about −380) and ``copy_i`` to
       ``copy_ready_o`` (−331).

The failures are the committed-line search of a miss (``stv_mshr`` asks
``stv_wb`` and ``stv_sig`` and uses the answer in the same cycle), the store
pipe's S2 outcome from same-cycle locks and thread state, and the install's
line-state update from the flash. Each needs one more registered stage
between two units: a search answered in the next cycle, a store update sent
from a flop with its readers checking the register, and an install update
registered with ``stv_txs`` checking it. They were not built, because the
plan allowed two rounds of timing work, and they are listed as a known issue
in the README.

8 Not run
=========

A figure whose RTL is given as a commit other than the current RTL was not
run again on the current RTL. The current RTL is da3ee41, which differs
from ceab94f only in ``stv_txs_lookup``, ``stv_req``, ``stv_req_load_pipe``
and ``stv_req_store_pipe``. The harness tests were
never run on the netlist with the ASAP7 Verilog cell models, which Verilator
could not build, so ``make gate`` is the only run that uses them.
