# Test failures on the current RTL

Each entry gives the stimulus, the expected result, what was seen, and the
rule of the specification (doc/interface.rst) by section. Reproduce with
`./vstv --test NAME --seed 11`, and add `--verbose --keep-going` for a trace
of every port event and every failure instead of the first.

1. The miss bandwidth is below 8 B per cycle (perf_miss_bandwidth).
   Stimulus: a stream of load misses with 16 MSHRs busy at a 128-cycle
   fabric latency.
   Expected: 8 B per cycle.
   Seen: 7.504 B per cycle. Each MSHR use takes 136.46 cycles, 129.33 of them
   from the REQ to the last RDAT beat (section 7.1) and 7.13 in the L1,
   about 3 of which the MSHR waits for its install's victim way.

2. A flash in the cycle after a state-word upset does not see it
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

3. A line logged with a state-word parity error never leaves poisoned
   (stress_marked_copies, seed 14).
   Stimulus: random traffic with state-word parity injections on lines that
   are being copied. Line 0x81814a80 is snooped by SNP_INV in cycle
   136,598 and is logged with STATE_PARITY by cycle 136,749, with no
   TXS_PARITY abort near it.
   Expected: the line leaves as a WB_FULL with every word poisoned or as
   snoop data with every word poisoned (section 9.2).
   Seen: neither happens.

4. An unmarked line is answered with poisoned snoop data
   (stress_marked_copies, seed 18).
   Stimulus: line 0x81800a80 is filled by RD_SHARED in cycle 90,756 into
   set 0x2a, where line 0x8180ea80 is marked. An SNP_INV in 90,841 is
   answered SRSP_ACK_DATA with every word poisoned in 90,855, and the
   poisoned WB_FULL of 0x8180ea80 follows in 90,851.
   Expected: a line with no state-word error is answered with its data, and
   only a marked line is answered poisoned (section 8, the row on a snoop of
   a marked line, and section 9.2).
   Seen: the line ends poisoned in memory with no STATE_PARITY event for it.

5. A WB_KEEP_EXCL leaves inside the rollback hold (stress_marked_copies,
   seed 15, and stress_held_sets at seed 11 before the writeback search
   fix).
   Stimulus: a tracked store to a dirty line starts a clean copy, and its
   thread aborts while the copy's WB_KEEP_EXCL REQ is offered and not yet
   taken by the fabric port.
   Expected: no WB_KEEP_EXCL REQ is offered in the rollback cycle and the 3
   cycles after it (section 6.3).
   Seen: the REQ leaves 1 cycle after the abort note, because the
   writeback buffer keeps an offered request up until the port takes it.

6. A repeated answer past the home node's bound is taken by the next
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
7. No round of copy_marked_line meets a mark between the copy's line read
   and the sending of its data (copy_marked_line).
   Stimulus: thread 1 reads dirty Y, a state-word upset is armed on Y's next
   update, thread 1 stores to Y, and TXABORT or a snoop of Z aborts it.
   Expected: at least one round in which the abort flash marks Y while the
   copy's data is still to leave.
   Seen: every round's mark falls before the copy reads the line, because
   the store is now performed at once as a copy-waiting entry (section 6.3),
   so the update after the read is the store's own SET_WRITE and the upset is
   found before the copy starts. Every mark is still handled as the
   specification requires, and only the coverage condition fails.

8. A WB_KEEP_EXCL leaves inside the rollback hold (stress_held_sets).
   Stimulus: random stress of installs into held sets with clean copies, at
   seed 11.
   Expected: no WB_KEEP_EXCL REQ in the 3 cycles after a rollback (section
   6.3).
   Seen: the REQ of line 0x81400a40 leaves in cycle 31736, 1 cycle after the
   abort note of cycle 31735. The symptom matches entry 6, where the
   writeback buffer keeps a request offered before the rollback up until the
   fabric port takes it, and it was not traced further. It is reached here
   since stores no longer wait in their queue for their copy.
8. A repeated answer past the home node's bound is taken by the next
   request on its id while that request's resend waits for a REQ credit
   (fabric_beyond_bound_before_resend).
   Stimulus: as in entry 7, with line Q (0x80fc5040) sent on id 0 with
   generation 0 in cycle 262. The home node then returns no REQ credit and
   other misses take the credits the L1 holds, so Q's resend, due from
   cycle 365, cannot leave. P's repeated grant of generation 1 is
   delivered in cycle 371, before Q's resend has left.
   Expected: section 7.2 says that a request that has not been resent takes
   only answers of its own generation, so Q (generation 0) drops the
   generation 1 answer and the load of Q returns Q's data.
   Seen: the L1 takes P's repeat as Q's answer, Q's resend leaves in cycle
   413 once credits return, COMP_ACK with generation 1 follows in cycle 424
   and the load of Q returns P's data in cycle 427. Whether a request whose
   timer has expired counts as resent is not stated, and rule 12 of section
   7.5 forbids the home node to deliver that repeat, so this too could be
   stated as an obligation of the home node.
