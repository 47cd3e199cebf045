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
   Seen: 7.504 B per cycle. Each MSHR use takes 136.46 cycles, 129.33 of them
   from the REQ to the last RDAT beat (section 7.1) and 7.13 in the L1,
   about 3 of which the MSHR waits for its install's victim way.

3. The reference model orders a plain store after a later store of the
   sibling (stress_marked_copies, seeds 18, 26 and 28).
   Stimulus: thread 1's plain byte store to word 0x8181_6ab8 is accepted in
   cycle 109,638 at seed 18, and thread 0's tracked full-word store to the
   same word in 109,714, which commits in 109,834. Thread 1's next TX
   response comes in 109,925.
   Expected: the L1 performs a plain store when it enters the store data
   buffer (section 4.5), so the word holds the store that the L1 performed
   last, and a writeback carries that value.
   Seen: the writeback of the line in cycle 116,599 carries thread 0's word.
   The reference model performs thread 1's plain store only at its TX
   response in 109,925, after thread 0's commit, and so expects thread 1's
   byte on top. Seeds 26 (cycle 10,264, a tracked load) and 28 (cycle
   49,949, a writeback) show the same order. In all three the L1's data
   matches the order in which the two stores were accepted.
