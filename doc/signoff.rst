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
the 220 tests of the test list, in one run of ``.ci/run`` on a clean clone of
main before the last three RTL fixes of the latest round (the copy engine's
victim check, the store queue's park time-out and the stimulus of three
state-word tests). Eight runs printed FAIL and contributed their data:
``perf_miss_bandwidth``, ``copy_marked_line``,
``fabric_beyond_bound_resent_next`` (listed known failures),
``inject_flash_parity``, ``copy_marked_after_clean``, ``random_crowd``,
``store_wake_lineless`` and ``stress_held_sets``, which those fixes make
pass. The target counts a run as clean when it ends on its own and leaves
its data file, and the tests' own verdicts are counted by ``make test``.

========  ================  =======  ================  =======
Unit      Lines             %        Branches          %
========  ================  =======  ================  =======
abt       123 / 131         93.9     93 / 100          93.0
common    25 / 25           100.0    18 / 18           100.0
data      333 / 333         100.0    177 / 186         95.2
fab       110 / 113         97.3     127 / 128         99.2
mshr      717 / 738         97.2     408 / 432         94.4
ras       107 / 107         100.0    49 / 52           94.2
req       526 / 532         98.9     253 / 258         98.1
sig       202 / 202         100.0    107 / 112         95.5
snp       107 / 115         93.0     113 / 122         92.6
tag       204 / 205         99.5     106 / 108         98.1
top       3 / 3             100.0    0 / 0             n/a
txs       214 / 216         99.1     84 / 86           97.7
wb        105 / 108         97.2     81 / 88           92.0
total     2776 / 2828       98.2     1616 / 1690       95.6
========  ================  =======  ================  =======

Line and branch coverage both meet the target, and all 13 cover properties of
the test plan in the testbench top were hit. The 220 runs took 322 s with
four jobs, on a machine shared with other work.

2 Mutants
=========

2.1 Table
---------

The mutants are deliberate test bugs. Each is a one-line fault that is
applied to a copy of the tree and never to ``rtl/``. The 30 rows of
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
MUTANT_BUILD=2`` in the CI run on a clean clone, with all eleven units in
``MUTANT_UNITS``. The lines are those at which the runner found each row's
old text in that run.

Rows 10, 11, 20 and 26 left the table because their lines were rewritten
(the line-state array was rebuilt, the install sequence was split and the
snoop action was pipelined). Rows 31 to 34 replaced them, each drawn with
``scripts/mutants.py draw --replace UNIT:KIND`` from the unit and kind of the
row it replaced.

==  ====  =======  ===========================  ===============  ================================================  ==========
ID  Unit  Kind     Line                         Operator         Tests                                             Result
==  ====  =======  ===========================  ===============  ================================================  ==========
1   req   control  stv_req_sdb.sv:381           true-to-false    ecc_partial_store_uncorrectable                   killed
2   req   control  stv_req_sdb.sv:125           and-to-or        unit-core hit_store hit_sizes                     killed
3   req   data     stv_req_store_pipe.sv:293    drop-not         unit-core                                         killed
4   req   data     stv_req_miss_table.sv:47     eq-to-ne         unit-core hit_both_ports_same_cycle miss_fill     killed
5   data  control  stv_data_sched.sv:131        zeros-to-ones    unit-core hit_store bank_conflict                 killed
6   data  control  stv_data_line_rd.sv:246      bitor-to-bitand  ecc_line_read_single_bit                          killed
7   data  data     stv_data.sv:522              zeros-to-ones    unit-core hit_load_port0 inject_single_bit        killed
8   tag   control  stv_tag.sv:254               and-to-or        unit-txs-abt                                      killed
9   tag   data     stv_tag.sv:268               zeros-to-ones    unit-txs-abt                                      killed
12  abt   control  stv_abt_thread.sv:152        true-to-false    unit-txs-abt                                      killed
13  abt   data     stv_abt_thread.sv:164        zeros-to-ones    unit-txs-abt                                      equivalent
14  sig   control  stv_sig.sv:189               true-to-false    unit-snp                                          killed
15  sig   data     stv_sig_victim.sv:255        zeros-to-ones    unit-snp vb_two_entries_readback                  killed
16  sig   data     stv_sig_victim.sv:330        eq-to-ne         unit-snp                                          killed
17  mshr  control  stv_mshr_file.sv:781         eq-to-ne         unit-mshr                                         killed
18  mshr  control  stv_mshr_file.sv:663         true-to-false    unit-mshr                                         killed
19  mshr  data     stv_mshr_install.sv:604      false-to-true    unit-mshr                                         killed
21  wb    control  stv_wb.sv:244                false-to-true    unit-mshr                                         killed
22  wb    data     stv_wb.sv:149                drop-not         unit-mshr                                         killed
23  fab   control  stv_fab.sv:301               and-to-or        unit-mshr                                         killed
24  fab   control  stv_fab_track.sv:430         eq-to-ne         unit-mshr                                         killed
25  fab   data     stv_fab_track.sv:390         zeros-to-ones    unit-mshr                                         killed
27  snp   data     stv_snp.sv:737               zeros-to-ones    unit-snp                                          equivalent
28  snp   data     stv_snp.sv:713               true-to-false    unit-snp                                          killed
29  ras   control  stv_ras.sv:129               true-to-false    unit-snp                                          killed
30  ras   data     stv_ras.sv:192               ne-to-eq         unit-snp                                          killed
31  txs   control  stv_txs.sv:316               bitand-to-bitor  unit-txs-abt                                      killed
32  txs   data     stv_txs_capacity.sv:74       minus-to-plus    unit-txs-abt                                      killed
33  snp   control  stv_snp.sv:580               eq-to-ne         unit-snp                                          killed
34  mshr  data     stv_mshr_file.sv:305         plus-to-minus    unit-mshr                                         killed
==  ====  =======  ===========================  ===============  ================================================  ==========

The run ended with 30 passed and 0 failed in 1,581 s. Rows 13 and 27 were
proved equivalent by eqy and the other 28 rows were killed. The rows whose
text had moved since they were drawn were pointed at the new line of the same
text before the run. None of the rows is waived.

3 Run times
===========

One run of ``.ci/run`` on a clean clone of main before the last three RTL
fixes of the latest round took 72 minutes on an 8-core machine shared
with a full-size synthesis, unit timing
runs and simulation builds. It ran lint and elab, ``make test`` (220 tests
and 7 unit runs), ``make coverage`` with four jobs (220 runs in 322 s after
its build), ``make formal``, and ``make mutants`` with four rows at a time
(2,185 s for 30 rows, baselines included, 28 killed and 2 proved
equivalent). It ended 255 passed, 3 failed. The three failures were
``random_crowd``, ``store_wake_lineless`` and ``copy_marked_after_clean``,
which the last fixes make pass, as ``make test`` on the final RTL showed
(224 passed, 0 failed, 3 listed known failures).
