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
the 114 tests of the test list, in the CI run on a clean clone. Two runs
(``perf_hit_throughput`` and ``perf_miss_bandwidth``, both listed known
failures) printed FAIL and contributed their data. The target counts a run as
clean when it ends on its own and leaves its data file, and the tests' own
verdicts are counted by ``make test``.

========  ================  =======  ================  =======
Unit      Lines             %        Branches          %
========  ================  =======  ================  =======
abt       122 / 130         93.8     86 / 88           97.7
common    24 / 24           100.0    16 / 16           100.0
data      252 / 252         100.0    149 / 160         93.1
fab       97 / 100          97.0     81 / 86           94.2
mshr      628 / 655         95.9     356 / 378         94.2
ras       97 / 98           99.0     49 / 52           94.2
req       407 / 419         97.1     201 / 210         95.7
sig       164 / 164         100.0    95 / 98           96.9
snp       106 / 114         93.0     111 / 120         92.5
tag       173 / 174         99.4     77 / 80           96.2
top       3 / 3             100.0    0 / 0             n/a
txs       160 / 160         100.0    32 / 32           100.0
wb        88 / 91           96.7     62 / 68           91.2
total     2321 / 2384       97.4     1315 / 1388       94.7
========  ================  =======  ================  =======

Line and branch coverage both meet the target, and all 13 cover properties of
the test plan in the testbench top were hit. The 114 runs took 80 s with four
jobs.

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

The results below were measured by ``make mutants`` with all eleven units in
``MUTANT_UNITS``. Rows 13 and 27 were run again after their status was set
to ``equivalent``, and eqy then proved each mutated module equal to the
unchanged one at its ports and registers. The line numbers are those of the
draw. Ten rows had moved by the time of the run and were found by their old
text.

==  ====  =======  =========================  ===============  ================================================  ==========
ID  Unit  Kind     Line                       Operator         Tests                                             Result
==  ====  =======  =========================  ===============  ================================================  ==========
1   req   control  stv_req_sdb.sv:312         true-to-false    unit-core inject_double_bit_dirty inject_errors   survived
2   req   control  stv_req_sdb.sv:125         and-to-or        unit-core hit_store hit_sizes                     killed
3   req   data     stv_req_store_pipe.sv:270  drop-not         unit-core sibling_same_cycle perf_hit_throughput  survived
4   req   data     stv_req_miss_table.sv:47   eq-to-ne         unit-core hit_both_ports_same_cycle miss_fill     killed
5   data  control  stv_data_sched.sv:107      zeros-to-ones    unit-core hit_store bank_conflict                 killed
6   data  control  stv_data_line_rd.sv:243    bitor-to-bitand  unit-core inject_single_bit                       survived
7   data  data     stv_data.sv:483            zeros-to-ones    unit-core hit_load_port0 inject_single_bit        killed
8   tag   control  stv_tag.sv:202             and-to-or        unit-txs-abt                                      killed
9   tag   data     stv_tag.sv:216             zeros-to-ones    unit-txs-abt                                      killed
10  txs   control  stv_txs.sv:235             false-to-true    unit-txs-abt                                      survived
11  txs   data     stv_txs.sv:185             zeros-to-ones    unit-txs-abt                                      killed
12  abt   control  stv_abt_thread.sv:142      true-to-false    unit-txs-abt                                      killed
13  abt   data     stv_abt_thread.sv:154      zeros-to-ones    unit-txs-abt                                      equivalent
14  sig   control  stv_sig.sv:182             true-to-false    unit-snp                                          killed
15  sig   data     stv_sig_victim.sv:231      zeros-to-ones    unit-snp                                          survived
16  sig   data     stv_sig_victim.sv:283      eq-to-ne         unit-snp                                          killed
17  mshr  control  stv_mshr_file.sv:811       eq-to-ne         unit-mshr                                         killed
18  mshr  control  stv_mshr_file.sv:712       true-to-false    unit-mshr                                         killed
19  mshr  data     stv_mshr_install.sv:884    false-to-true    unit-mshr                                         killed
20  mshr  data     stv_mshr_install.sv:293    false-to-true    unit-mshr                                         killed
21  wb    control  stv_wb.sv:214              false-to-true    unit-mshr                                         killed
22  wb    data     stv_wb.sv:142              drop-not         unit-mshr                                         survived
23  fab   control  stv_fab.sv:229             and-to-or        unit-mshr                                         killed
24  fab   control  stv_fab_track.sv:311       eq-to-ne         unit-mshr                                         killed
25  fab   data     stv_fab_track.sv:290       zeros-to-ones    unit-mshr                                         survived
26  snp   control  stv_snp.sv:529             eq-to-ne         unit-snp                                          killed
27  snp   data     stv_snp.sv:643             zeros-to-ones    unit-snp                                          equivalent
28  snp   data     stv_snp.sv:619             true-to-false    unit-snp                                          killed
29  ras   control  stv_ras.sv:130             true-to-false    unit-snp                                          killed
30  ras   data     stv_ras.sv:199             ne-to-eq         unit-snp                                          killed
==  ====  =======  =========================  ===============  ================================================  ==========

The run ended with 23 passed and 7 failed. Every failure is a surviving
mutant, and none of the rows was waived. Each surviving row now carries the
test it still needs in its status column, and ``make mutants`` prints such a
row as a known failure that does not fail CI until that test exists and
kills it. The tests for rows 1, 6 and 10 have since been written
(``ecc_partial_store_uncorrectable``, ``ecc_line_read_single_bit`` and
``tag_parity_all_copies``), but each fails on the unmutated design for a
reason of its own, so they cannot yet be assigned to their rows. Rows 15 and
25 now also run ``vb_two_entries_readback`` and
``fabric_resend_id_quarantine``. The surviving mutants and the test
that each one needs are listed in the following table. Section numbers refer
to the Silverton-HTM L1 Data Cache Interface.

.. list-table::
   :header-rows: 1
   :widths: 6 30 64

   * - ID
     - Fault
     - Test needed
   * - 1
     - An uncorrectable word found by a tracked store merge never raises the
       ECC abort.
     - Thread 0 stores a full word to line L in a transaction, a double-bit
       error is injected into that word, and thread 0 then stores one byte
       of it. Thread 0 must abort with cause ECC, the line must be
       invalidated and DATA_UE logged (sections 9.2 and 9.3).
   * - 3
     - The store pipe picks the thread it picked last, so one thread can hold
       the pipe while the other waits.
     - The specification leaves the order between the threads free. Once it
       states that the pipe alternates when both threads have a store ready,
       both threads store to hitting lines in every cycle for 2,000 cycles
       and each must have half of the stores performed, within one.
   * - 6
     - A whole-line read enters its report state only for a word that is
       both corrected and uncorrectable, so its errors are never reported.
     - A single-bit error is injected into a word of a dirty line, which is
       then evicted by filling its set. The writeback must carry the
       corrected word, and DATA_CE must be counted once and logged with the
       line address (section 9.2). No test of the list reaches the report
       state at present.
   * - 10
     - A tag kill leaves the line's valid bit set in the state array.
     - Thread 0 reads line L in a transaction and a tag parity error is
       injected into every copy of its tag. Thread 0 must abort with ECC,
       TAG_PARITY must be logged, and the next load of L must miss and
       return the memory data (section 9.2).
   * - 15
     - With no insert, a victim-buffer lookup of the address left on the
       insert port matches every valid entry.
     - Two written lines A and B are moved into the victim buffer, B last,
       with different data. With the insert port idle, loads of B and then
       A must each return the data of their own stores (section 5.5).
   * - 22
     - The writeback buffer gives the allocation turn to the port that won
       last, so one port can hold it.
     - The order is not specified. If the microarchitecture states that the
       ports take turns, unit-mshr presents both allocation ports in every
       cycle and each port must win every other grant.
   * - 25
     - The quarantine timer of a resent request starts at its maximum, so
       its id is reused at once.
     - FAB_TIMEOUT is set to 64 and the home holds the answer to a miss past
       it, answers the resend at once and withholds the original answer,
       while 16 misses wait for ids. No request may reuse the id within 64
       cycles of the answer (section 7.6).

3 Run times
===========

The times below were measured on an 8-core machine that was shared with
other builds, with two jobs at a time. A mutant row builds its tests on its
own copy of the tree, so the build dominates its time.

=====================================  ====================  ==============
Run                                    Jobs                  Wall time
=====================================  ====================  ==============
``make coverage``                      ``COV_JOBS=2``        2 min 48 s
``make mutants``, baseline of tests    ``MUTANT_JOBS=2``     about 6 min
``make mutants``, all 30 rows          ``MUTANT_JOBS=2``     39 min 43 s
``make mutants``, rows 13 and 27       ``MUTANT_JOBS=2``     49 s
=====================================  ====================  ==============

A row of the tag, txs, abt, sig, mshr, wb, fab, snp or ras units took 58 s
to 159 s, 2,183 s in all for 23 rows, and the baselines of their three unit
testbenches took 299 s. A req or data row builds both ``unit-core`` and the
harness and took 208 s to 375 s, 1,787 s in all for 7 rows, with 250 s of
baseline. With four workers on 8 cores, the 23 unit-testbench rows would take
about 11 minutes and the whole table about 20 minutes. These two figures are
estimates from the measured times and were not run.
