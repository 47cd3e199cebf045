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
