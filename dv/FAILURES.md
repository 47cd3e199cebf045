# Test failures on the current RTL

Each entry gives the stimulus, the expected result, what was seen, and the
rule of the specification (doc/interface.rst) by section. Reproduce with
`./vstv --test NAME --seed 11`, and add `--verbose --keep-going` for a trace
of every port event and every failure instead of the first.

1. The miss bandwidth is below 8 B per cycle (perf_miss_bandwidth).
   Stimulus: a stream of load misses with 16 MSHRs busy at a 128-cycle
   fabric latency.
   Expected: 8 B per cycle.
   Seen: 7.392 B per cycle. Each MSHR use takes 138.48 cycles, 129.33 of them
   from the REQ to the last RDAT beat (section 7.1) and 9.15 in the L1,
   part of which the MSHR waits for its install's victim way.

2. A repeated answer past the home node's bound is taken by the next
   request on its id once that request has been resent
   (fabric_beyond_bound_resent_next).
   Stimulus: FAB_TIMEOUT is 100. The load miss of line P (0x80f80000) on id
   0 is resent in cycle 157 with generation 1, and both of its grants are
   held. The original grant is delivered in cycle 158. After the rest, the
   miss of line Q (0x80f85040) takes id 0 with generation 0 in cycle 262,
   its grants are held, and it is resent with generation 1 in cycle 365.
   P's repeated grant (generation 1, P's data) is then delivered in cycle
   370, 213 cycles after P's resend.
   Expected: the load of Q returns Q's data.
   Seen: the L1 takes P's repeat as Q's answer, sends COMP_ACK for Q in
   cycle 380, and the load of Q returns P's data in cycle 383. Rule 12 of
   section 7.5 forbids the home node to deliver that repeat, and section 7.6
   says the L1 relies on the home node once the new request has been
   resent, so this is the behaviour the specification allows. Rule 12 of
   section 7.5 states the bound as an obligation of the home node.

3. A tracked load behind an unanswered TXEND returns LD_ABORTED after the
   commit (vb_swap_back_drain_tracked).
   Stimulus: seed 11, round 1. Thread 0 writes 10 lines of one set in a
   transaction, so two of them move to the victim buffer. It then stores to
   a line outside the cache and presents the outermost TXEND, which waits
   for that store's fill. Its load of victim line 0x80190040 is accepted 14
   cycles before the TXEND response, moves the line back and is answered in
   cycle 1312, after the commit point.
   Expected: LD_OK with the committed value (sections 4.4 and 4.7).
   Seen: LD_ABORTED. Every load of the sweep that is accepted before the
   commit point and answered after it returns LD_ABORTED. The stimulus
   breaks rule 1 of section 4.7, which requires the core to wait for the
   TXEND response before it presents the loads that follow, so the L1 is
   within its specification here.

4. A store ordered ahead of a sibling load is rewound while the store data
   buffer is full, and its rerun aborts the load's transaction
   (review_order_sdb_full).
   Stimulus: seed 11. Every writeback entry is held by copies of thread 0,
   and thread 0's tracked stores to the eight words of one modified line
   wait in the store data buffer for that line's clean copy, which fills the
   buffer. With both store queues empty, thread 1 stores to word 0x811c0468
   of another modified line in cycle 1265, and thread 0's tracked load of
   that word is accepted on port 0 in cycle 1266. Round 1 repeats this with
   a tracked store of thread 1 (word 0x811d0468, cycles 2569 and 2570).
   Expected: the store entered the pipe in its acceptance cycle and is
   ordered first (sections 4.2 and 8). A full store data buffer is not among
   the causes of section 4.5 that delay a store. The load therefore returns
   0xd1d100000000001d in round 0 and thread 0 commits. In round 1 the load
   meets thread 1's W bit, aborts thread 1 with CONFLICT_SIB and replays.
   Seen: the store is rewound in S2 because the buffer has no free entry.
   The load returns the old value 0xc0c000000000000c in cycle 1269 and sets
   R, and the rerun of the store meets that R bit and aborts thread 0 with
   CONFLICT_SIB (note in cycle 1272). In round 1 thread 0 is aborted in the
   same way and thread 1 is not. With four waiting stores instead of eight,
   so that the buffer keeps a free entry, both rounds pass.
