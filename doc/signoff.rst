..
   ============================================================================
   signoff.rst : coverage and mutant results
   ============================================================================

############################################
Silverton-HTM L1 Data Cache Sign-off Results
############################################

1 Coverage
==========

1.1 Measurement
---------------

``make coverage`` builds the top-level harness from the sources and flags of
the ``test`` target, adds ``--coverage-line`` and ``--coverage-user``, runs
every test of the test list once at ``SEED=11`` and merges the data files
with ``verilator_coverage``. The harness does not write coverage data, so the
coverage build wraps the destructor of its Dut object at link time and writes
the data file there. The unit testbenches are not part of the figure.

Verilator instruments procedural code only, so a continuous ``assign`` has no
line point. A line counts as covered when a block that spans it was hit in
any instance. A branch is one arm of an ``if``, a ``case`` item or one side
of a ``?:``, counted once per source position over all instances. The target
is 90% of lines and 90% of branches over all of ``rtl/``, and every test run
must end without a crash or a time-out and leave its data file. A failing
test still contributes its data. The uncovered lines and arms are written to
``build/signoff/coverage/uncovered.txt``.

Code is left out of the figures only through ``dv/coverage/exclusions.txt``,
where each entry carries its reason. The file has no entries.

1.2 Results
-----------

The figures below were measured by ``make coverage SEED=11 COV_JOBS=4`` on
the 365 tests of the test list, in one run of ``.ci/run`` on a clean clone of
main at a4ca727. Four runs printed FAIL and contributed their data, the
listed known failures ``perf_miss_bandwidth``,
``fabric_beyond_bound_resent_next``, ``vb_swap_back_drain_tracked`` and
``review_order_sdb_full``. The
target counts a run as clean when it ends on its own and leaves its data
file, and the tests' own verdicts are counted by ``make test``.

========  ================  =======  ================  =======
Unit      Lines             %        Branches          %
========  ================  =======  ================  =======
abt       123 / 131         93.9     96 / 100          96.0
common    25 / 25           100.0    18 / 18           100.0
data      328 / 328         100.0    192 / 200         96.0
fab       167 / 170         98.2     151 / 152         99.3
mshr      794 / 816         97.3     462 / 484         95.5
ras       107 / 107         100.0    49 / 52           94.2
req       590 / 593         99.5     303 / 306         99.0
sig       225 / 225         100.0    127 / 130         97.7
snp       174 / 175         99.4     134 / 138         97.1
tag       250 / 251         99.6     157 / 158         99.4
top       8 / 8             100.0    0 / 0             n/a
txs       190 / 192         99.0     80 / 82           97.6
wb        123 / 126         97.6     92 / 98           93.9
total     3104 / 3147       98.6     1861 / 1918       97.0
========  ================  =======  ================  =======

Line and branch coverage both meet the target, and all 13 cover properties of
the test plan in the testbench top were hit. The 365 runs took 276 s with
four jobs.

2 Mutants
=========

2.1 Table
---------

The mutants are deliberate test bugs. Each is a one-line fault that is
applied to a copy of the tree and never to ``rtl/``. The 30 drawn rows of
``dv/mutants/mutants.tsv`` were drawn once by ``scripts/mutants.py draw`` with
seed 2026 and saved before any run. A later draw only adds rows, and a row
leaves the table only if it does not build or its line is gone. A row whose
line moves is found again by its old text in the same file.

Candidate lines are the lines of the eleven units that carry an operator of
the list below, outside packages, declarations, reset branches, assertion
sections and simulation-only blocks. Each unit gets two rows and the other
eight are shared by candidate count. Within a unit, half of the rows are
drawn from control lines (conditions, case items, handshakes and state) and
half from datapath lines, 15 of each overall. Each draw is one call of
``shuf`` with a seeded random source.

The operators are tried in the order below, starting at the row number, and
the first one that applies to the line is used.

=================  ==========  ===========
Operator           From        To
=================  ==========  ===========
eq-to-ne           ``==``      ``!=``
ne-to-eq           ``!=``      ``==``
and-to-or          ``&&``      ``||``
or-to-and          ``||``      ``&&``
true-to-false      ``1'b1``    ``1'b0``
false-to-true      ``1'b0``    ``1'b1``
drop-not           ``!x``      ``x``
drop-invert        ``~x``      ``x``
bitand-to-bitor    ``&``       ``|``
bitor-to-bitand    ``|``       ``&``
xor-to-or          ``^``       ``|``
plus-to-minus      ``+``       ``-``
minus-to-plus      ``-``       ``+``
lt-to-le           ``<``       ``<=``
ge-to-gt           ``>=``      ``>``
gt-to-ge           ``>``       ``>=``
zeros-to-ones      ``'0``      ``'1``
=================  ==========  ===========

Each row names its tests, which were chosen after the draw and before any
run. A unit with its own testbench uses it
(``unit-txs-abt`` for tag, txs and abt, ``unit-mshr`` for mshr, wb and fab,
``unit-snp`` for sig, snp and ras, ``unit-core`` for req and data). The req
and data rows also name the narrowest top-level tests, run as
``./vstv --test NAME --seed 11``. Every test is first run on an unchanged
copy and must pass there. A mutant is killed when one of its tests fails,
including a cycle watchdog or an assertion. A build error or a wall-clock
time-out is not a kill.

A row whose status reads ``equivalent`` followed by a module and net names is
proved by eqy instead (sat strategy, depth 10), with the named nets left
unmatched. Those nets differ between the two modules only in cycles where
their readers ignore them, and matching them would cut the proof at a
difference that no port or register can see.

2.2 Results
-----------

The results below were measured by ``make mutants MUTANT_JOBS=4
MUTANT_BUILD=2`` in the run of ``.ci/run`` on a clean clone of main at
a4ca727, with all eleven units in ``MUTANT_UNITS``, and their
lines are those at which the runner found each row's old text in that run.
The run ended with 32 passed and 0 failed, row 13 proved equivalent by eqy
and the other 31 killed.

Rows 8, 9, 21, 27, 32 and 33 left the table when the timing work rewrote
their lines. Rows 35 to 40 replaced them, each drawn with
``scripts/mutants.py draw --replace UNIT:KIND`` from the unit and kind of the
row it replaced. Rows 41 and 42 were written by hand, not drawn, to check
the tests of a load held in T+1 by a correction hold. Row 41 drops the term
that keeps a store of the late cycle out of that load's conflict check, and
row 42 replaces the condition that selects the buffer answer of the late
cycle by ``1'b0``, so neither operator is in the list above. Row 34 is killed by the case ``wb_poll_rotate`` of the MSHR
bench, which holds two of three waited-on writebacks open and checks that
the third miss is sent within the bound of section 3.4 of the
microarchitecture document. Row 37 names ``inject_state_parity`` beside the
unit bench, because the bench does not check which marked line the
first-line search of a state plane names.

==  ====  =======  ===========================  ===============  ================================================  ==========
ID  Unit  Kind     Line                         Operator         Tests                                             Result
==  ====  =======  ===========================  ===============  ================================================  ==========
1   req   control  stv_req_sdb.sv:406           true-to-false    ecc_partial_store_uncorrectable                   killed
2   req   control  stv_req_sdb.sv:150           and-to-or        unit-core hit_store hit_sizes                     killed
3   req   data     stv_req_store_pipe.sv:340    drop-not         unit-core                                         killed
4   req   data     stv_req_miss_table.sv:60     eq-to-ne         unit-core hit_both_ports_same_cycle miss_fill     killed
5   data  control  stv_data_sched.sv:120        zeros-to-ones    unit-core hit_store bank_conflict                 killed
6   data  control  stv_data_line_rd.sv:317      bitor-to-bitand  ecc_line_read_single_bit                          killed
7   data  data     stv_data.sv:527              zeros-to-ones    unit-core hit_load_port0 inject_single_bit        killed
12  abt   control  stv_abt_thread.sv:154        true-to-false    unit-txs-abt                                      killed
13  abt   data     stv_abt_thread.sv:166        zeros-to-ones    unit-txs-abt                                      equivalent
14  sig   control  stv_sig.sv:194               true-to-false    unit-snp                                          killed
15  sig   data     stv_sig_victim.sv:193        zeros-to-ones    unit-snp vb_two_entries_readback                  killed
16  sig   data     stv_sig_victim.sv:428        eq-to-ne         unit-snp                                          killed
17  mshr  control  stv_mshr_file.sv:1163        eq-to-ne         unit-mshr                                         killed
18  mshr  control  stv_mshr_file.sv:1045        true-to-false    unit-mshr                                         killed
19  mshr  data     stv_mshr_install.sv:628      false-to-true    unit-mshr                                         killed
22  wb    data     stv_wb.sv:202                drop-not         unit-mshr                                         killed
23  fab   control  stv_fab.sv:363               and-to-or        unit-mshr                                         killed
24  fab   control  stv_fab_track.sv:557         eq-to-ne         unit-mshr                                         killed
25  fab   data     stv_fab_track.sv:421         zeros-to-ones    unit-mshr                                         killed
28  snp   data     stv_snp.sv:990               true-to-false    unit-snp                                          killed
29  ras   control  stv_ras.sv:129               true-to-false    unit-snp                                          killed
30  ras   data     stv_ras.sv:192               ne-to-eq         unit-snp                                          killed
31  txs   control  stv_txs.sv:349               bitand-to-bitor  unit-txs-abt                                      killed
34  mshr  data     stv_mshr_file.sv:576         plus-to-minus    unit-mshr                                         killed
35  wb    control  stv_wb.sv:599                and-to-or        unit-mshr                                         killed
36  snp   data     stv_snp.sv:1031              and-to-or        unit-snp                                          killed
37  txs   data     stv_txs_first.sv:45          zeros-to-ones    unit-txs-abt inject_state_parity                  killed
38  snp   control  stv_snp.sv:725               eq-to-ne         unit-snp                                          killed
39  tag   control  stv_tag.sv:802               zeros-to-ones    unit-txs-abt                                      killed
40  tag   data     stv_tag_victim.sv:34         false-to-true    unit-txs-abt                                      killed
41  req   control  stv_req_load_pipe.sv:498     drop-term        hold_late_sibling_tx                              killed
42  req   control  stv_req_load_pipe.sv:814     cond-to-false    hold_late_t2_own                                  killed
==  ====  =======  ===========================  ===============  ================================================  ==========

None of the rows is waived.

3 Run times
===========

The run of ``.ci/run`` on a clean clone of main at a4ca727 was made on an
8-core machine shared with the full-size synthesis and unit synthesis runs.
Lint and elab passed, ``make test`` ended 370 passed and 0 failed with the
four listed known failures, ``make coverage`` with four jobs took 276 s for
365 runs after its build, ``make formal`` passed, and ``make mutants`` took
1,019 s for its 32 rows with four jobs. The run ended with ``408 passed,
0 failed`` about 31 minutes after its start.
