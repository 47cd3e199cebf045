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

4. A tracked load in the cycle after an untracked sibling store to its line
   is ordered before the store (hold_late_tracked).
   Stimulus: seed 11, round 3. Word 0x81040318 of a modified line holds a
   single-bit error, and word 0x81040368 of another modified line holds
   0xb0b012345678030b. Both store queues are empty and thread 0 is in a
   transaction. In cycle 1076 port 0 accepts thread 0's load of 0x81040318
   and the store port accepts thread 1's full store of 0x1b1b87654321031b to
   0x81040368. In cycle 1077 port 0 accepts thread 0's load of 0x81040368.
   Expected: with no other store waiting, the store enters the store pipe in
   its acceptance cycle (section 4.5). The load is accepted later, so it
   returns the new value, and no conflict arises, so the transaction commits
   (section 4.2, and the row of section 8 for a load and a sibling store to
   one line in adjacent cycles).
   Seen: the corrected word returns in 1080 and ld_req_ready_o[0] is low in
   1079 as required, but the load of 0x81040368 returns LD_OK with the old
   value in 1081, and thread 0 receives an abort note with CONFLICT_SIB in
   1083. The untracked loads of hold_late_t1_sibling return the new value
   in the same timing. The rows without a planted error fail the same way
   for a load accepted one cycle after the store, for example round 23 (store
   in 6021, load in 6022, old value in 6025, note in 6028). Behind a
   correction hold only the load in T+1 fails, and a load in T+2 after a
   store in T+1 passes. The same rows fail before and after the change that
   orders held loads against same-cycle stores.

5. A load through a good tag copy replays when it is accepted two cycles
   after a lookup of its line that reads a failing copy (race_tag_parity_port0,
   race_tag_parity_port1, race_tag_parity_store).
   Stimulus: seed 11, round 6. Line X (0x83800300) is installed with tag bit
   10 flipped in one copy, that of load port 0, load port 1 or the store pipe.
   The lookup that reads the failing copy is accepted in the base cycle, for
   example thread 0's load of 0x83800300 on port 0 in cycle 936, and thread
   1's load of 0x83800308 on port 1, whose copy passes, in cycle 938.
   Expected: the load through the failing copy returns LD_REPLAY and then
   hits, and the load through the good copy hits at once, because a tag copy
   that fails parity is the only tag case of the list of section 4.4 and that
   list is exhaustive.
   Seen: the first load returns LD_REPLAY in 939 as expected, and the load on
   port 1 also returns LD_REPLAY, in 941, and hits after it is issued again
   in 942. With a store through the failing store-pipe copy in cycle 961, the
   load of 0x83800300 on port 0 in 963 returns LD_REPLAY in 966. Lookups
   through a good copy from 4 cycles before to 1 cycle after the failing
   lookup, and from 3 to 8 cycles after it, hit without a replay, and every
   access completes with its data. X is not fetched again and the error is
   logged once as TAG_PARITY at its line address. The same rounds fail at
   seeds 12 to 14.

6. A tracked load in the cycle after a sibling store that entered the store
   pipe at acceptance is ordered before that store (order_store_then_load).
   Stimulus: seed 11, round 24. Line 0x80341e00 is modified, word 0x80341e20
   holds 0x96ecad121e0201fe and both store queues are empty. Thread 0 is in a
   transaction. In cycle 3879 thread 1's full untracked store of
   0xd25ec1e8b57b018a to 0x80341e20 is accepted, and in 3880 port 0 accepts
   thread 0's tracked load of that word.
   Expected: with no other store waiting, the store enters the pipe in its
   acceptance cycle and is ordered by acceptance (section 4.5), so the load
   returns the new value and no conflict arises (section 4.2, and the row of
   section 8 for a load and a sibling store to one line in adjacent cycles).
   After a tracked store the load meets the writer's W, so the writer aborts
   with CONFLICT_SIB, the load returns LD_REPLAY and then the old value, and
   the loader commits (section 5.3).
   Seen: the load returns LD_OK with the old value in 3883, and thread 0
   receives an abort note with CONFLICT_SIB in 3886. After a tracked store
   (round 72, store in 12237, load in 12238) the load returns the old value
   at once, the loader aborts with CONFLICT_SIB in 12244 and the writer
   commits, so the store stands. The 16 failing rows are every tracked load
   in T+1, on both ports, both threads and both words of the line. Untracked
   loads in T+1, every load in T+2 and T+3, and the control rows with the
   store queued behind a parked miss pass.

7. A tracked load of an aborted transaction is answered as live after 256
   further transactions of its thread (seq_wrap_waiting_load).
   Stimulus: seed 11, round 3. FAB_TIMEOUT is 0xffff. Thread 0 begins a
   transaction, and its tracked load of 0x8043b198 is accepted in cycle 2392
   and misses. The home node holds the answer. Thread 0's TXABORT is answered
   ABORTED in 2416, and 255 pairs of TXBEGIN and TXABORT follow, then one
   more TXBEGIN (depth 1, answered in 4460). The fill is then released.
   Expected: the load returns LD_ABORTED, because its transaction has aborted
   (section 5.2), and the open transaction holds nothing of the line, so an
   SNP_INV of it leaves the transaction to commit.
   Seen: the load returns LD_OK in 4476, the SNP_INV sent in 4477 aborts the
   open transaction with CONFLICT_EXT in 4482, and TXEND returns ABORTED.
   With 511 pairs (512 further TXBEGINs) the same happens. With 0, 1, 254,
   256 and 257 pairs the load returns LD_ABORTED and the transaction commits.
   A load joined to an untracked miss of thread 1 fails at the same counts.
   A tracked store miss dropped by an abort (seq_wrap_waiting_store) is never
   seen and leaves no W at any of these counts.
