# Test failures on the current RTL

Each entry gives the stimulus, the expected result, what was seen, and the
rule of the specification (doc/interface.rst) by section. Reproduce with
`./vstv --test NAME --seed 11`, and add `--verbose --keep-going` for a trace
of every port event and every failure instead of the first.

1. The hit-throughput target is missed (perf_hit_throughput).
   Stimulus: both threads inside one long transaction each, a load offered on
   both load ports and a store on the store port in every cycle, all hits,
   over a 20,000-cycle window.
   Expected: at least 1.9 loads and 1 store per cycle (the targets of the
   requirements).
   Seen: 1.891 loads and 0.981 stores per cycle, with 1,306 port-1
   bank-conflict replays (section 4.4, case 1) and 386 cycles in which
   neither thread had a store ready because both store queues waited behind
   clean copies (section 6.3).

2. The miss bandwidth is below 8 B per cycle (perf_miss_bandwidth).
   Stimulus: a stream of load misses with 16 MSHRs busy at a 128-cycle
   fabric latency.
   Expected: 8 B per cycle.
   Seen: 7.501 B per cycle. Each MSHR use takes 136.46 cycles, 129.33 of them
   from the REQ to the last RDAT beat (section 7.1) and 7.13 in the L1,
   about 3 of which the MSHR waits for its install's victim way.

3. A flash in the cycle after a state-word upset does not see it
   (inject_flash_parity).
   Stimulus: thread 0 reads line A. Thread 1's tracked load writes A's
   state word with a flipped bit (injection registers) in cycle t, and
   thread 0's commit flash follows in cycle t + 1 (seed 11, round 77).
   Expected: both threads abort with TXS_PARITY, notes in t + 2, TXEND
   returns ABORTED (section 8, the row on an upset W bit during a flash,
   and section 9.2).
   Seen: TXEND returns OK and CNT_COMMIT0 rises by 1. Thread 0 gets no
   note, and thread 1's TXS_PARITY note comes in t + 3. A TXABORT flash in
   t + 1 keeps EXPLICIT, and a snoop abort flash keeps CONFLICT_EXT. The
   line is still written back once with every word poisoned.

4. Loads that miss behind a poisoned WB_FULL are never answered
   (stress_marked_copies, seeds 18 and 19).
   Stimulus: line 0x81800a40 is marked for a state-word parity error by a
   flash in cycle 14,005 (seed 19). Both load ports keep reading words 6
   and 7 of it. Four loads that missed are accepted in 14,038 and 14,039.
   The poisoned WB_FULL of the flush leaves in 14,053 and gets RSP_COMP in
   14,084.
   Expected: once RSP_COMP has arrived, the MSHR sends its request and the
   loads are answered after the install (section 8, the rows on a miss to a
   line with a writeback in flight and on the flush, and sections 4.3 and
   9.2).
   Seen: no request for the line leaves in the next 7,960 cycles, and every
   later load of the line returns LD_REPLAY until the harness replay limit
   stops the run.

5. A WB_KEEP_EXCL leaves inside the rollback hold (stress_held_sets, seed
   11).
   Stimulus: thread 0's tracked store to dirty line 0x8140ca40 starts a
   clean copy, and thread 0 aborts with CONFLICT_SIB, rollback in cycle
   94,508 and note in 94,509. A COMP_ACK takes the REQ port in 94,509.
   Expected: no WB_KEEP_EXCL REQ is offered in the rollback cycle and the 3
   cycles after it (section 6.3).
   Seen: the WB_KEEP_EXCL REQ leaves in 94,510.
