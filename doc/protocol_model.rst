==========================================
Silverton-HTM Protocol and Pipeline Models
==========================================

1. Design
=========

Three Murphi models check the coherence and escalation protocol of
Silverton-HTM. The protocol model (``model/stv_protocol.m``) holds L1 caches,
a home node with memory and the fabric messages between them. The escalation
model (``model/stv_escalation.m``) is a cut-down protocol model for the
escalation token and the RETRY window at three caches and two lines. The
pipeline model (``model/stv_pipeline.m``) holds one L1 cycle by cycle: its
snoop, load, store, commit, abort and fill paths with their tables.

All three are checked with rumur. ``make model`` generates the C verifier of
each run, compiles it with ``cc -O2 -mcx16``, runs it under a time limit of
300 s and fails on any error, deadlock, liveness failure, unreached cover
point or time-out. It is not part of CI. The make fragment is
``model/model.mk`` and also runs alone as ``make -f model/model.mk model``
from the repository root.

A message that a state does not expect stops the check with an assertion or an
``error`` statement. Nothing is dropped silently except what the
specification itself says is dropped: the second answer of a resent request,
and a resend whose original is still in progress.

2. Protocol Model
=================

2.1 Contents
------------

The model contents are listed in the following table.

==========================  ===================================================
Part                        Modelled as
==========================  ===================================================
L1 line                     MESI state, a data value (0 or 1), R, W and the
                            signature bit of the modelled thread
Thread 0                    transactions with tracked loads and stores, commit,
                            abort on conflict, close after abort, escalated
                            TXBEGIN after an abort (stands for the count of 4)
Token-only threads          TOKEN_ACQ and TOKEN_REL without line accesses:
                            thread 1, and thread 0 as well in the timeout run
MSHR                        one per line, one outstanding per cache (the core
                            waits on a miss), generation bit kept between
                            requests, resend flag, abstract victim of another
                            set on a load or store miss
Writeback buffer            one entry per cache: WB_FULL, WB_KEEP_EXCL (clean
                            copy), WB_KEEP_SHARED (dirty read-set eviction),
                            and an abstract victim of another set
Evictions                   silent drop of clean lines (R into the signature),
                            dirty lines through the writeback buffer, never of
                            a line with a request outstanding (L1)
Snoops                      SNP_SHARED, SNP_INV, answered ACK, ACK_DATA or
                            RETRY after the conflict decision
RETRY window                opens at the first conflict of the token holder,
                            at most one RETRY per window (window counter of 1)
                            and an expiry that can happen at any time
Home node                   directory (owner, sharers), one transaction per
                            line, completion acknowledgement, token, the kept
                            answer of each transaction id
Fabric                      one slot per message that a resource can have in
                            flight; answers unordered, requests of one id in
                            order
Faults                      one timeout with a resend per run, which a lost
                            answer spends on its own request, or one L1 reset
                            per run
==========================  ===================================================

Every field that an idle record does not use is undefined, so that idle
entries add no states. The generation bit of an id is kept from one request to
the next, as section 7.2 of the interface specification requires, and is 0
only after reset.

2.2 Properties
--------------

The checked properties are listed in the following table.

===================================  ==========================================
Property                             Check
===================================  ==========================================
Single writer or many readers        invariant over all L1 line states
Committed copies                     every valid line outside a write set holds
                                     the last committed value
Read value                           a tracked load and every install return
                                     the last committed value
Serializability                      a transaction commits only if no other
                                     commit wrote a line of its read or write
                                     set since it was read (ghost sets)
Speculative data                     every ACK_DATA and writeback carries the
                                     last committed value
Token                                at most one thread holds the token, and
                                     the home node records its cache
RETRY                                sent only by the token holder inside its
                                     window
Unexpected messages                  assertion or ``error`` in every receiver,
                                     including a dataless RSP_GRANT_E to a
                                     read or to a line already exclusive
Progress                             rumur liveness: from every state, a state
                                     with every cache idle and every line free
                                     is reachable
Deadlock                             rumur stuttering deadlock detection
Timeout coverage                     four cover points, each of which the
                                     timeout run must reach (an unreached
                                     cover point is an error)
===================================  ==========================================

The cover points of the timeout run are listed in the following table.

=====================================================  ========================
Cover point                                            Case shown
=====================================================  ========================
repeated grant after a lost answer                     lost grant recovered by
                                                       the repeated answer (H7)
late original answer after the resend                  late answer racing the
                                                       resend (L3)
second answer in flight after the first was taken      second answer dropped
                                                       (L3)
resent TOKEN_REL while the sibling holds the token     resend must not release
                                                       the token (H8)
=====================================================  ========================

2.3 Runs
--------

This model does not reach three caches and two lines. Three caches with two
lines and every part enabled ran past five minutes (more than 8 million states
after 290 s, even without writebacks and data). The largest size that
completes is two caches and two lines, in the writeback run, and only with
tracked loads removed: with them that run had explored more than 8.8 million
states when it was stopped at 290 s. The escalation model of section 3 is a
smaller model of the RETRY part for that size.

The model is therefore run in the configurations listed below. Each fixes the cache count,
the line count and a scenario constant. A cache that is idle may start new work
only while fewer than two caches are busy, so the third cache of a three-cache
run holds lines and answers snoops while two others collide.

The runs are listed in the following table.

================  ======  =====  ==================================  ================================
Run               Caches  Lines  Enabled                             Left out
================  ======  =====  ==================================  ================================
escalation        3       1      transactions, token, RETRY window   writebacks, data values (stores
                                                                     keep the value), faults
data              3       1      transactions, all writeback kinds,  token, RETRY, faults
                                 clean copies, data values
escalation_data   2       1      transactions, token, RETRY,         third cache, faults
                                 writebacks, data values
timeout           2       1      one timeout with resend, one lost   writebacks, escalated TXBEGIN,
                                 answer, token-only threads (two     RETRY, token traffic during line
                                 per cache), data values             traffic
writeback         2       2      transactions with stores only,      tracked loads and read sets,
                                 WB_FULL, abstract victims that      UPGRADE, clean copies,
                                 need the one writeback entry        WB_KEEP_SHARED, data values,
                                                                     token, faults
reset             2       1      one L1 reset in mid-traffic,        token, RETRY, timeouts
                                 writebacks, data values
upgrade_eviction  3       1      as the data run, but a shared line  token, RETRY, faults
                                 with an UPGRADE outstanding can be
                                 evicted, as the specification
                                 allows (section 8)
================  ======  =====  ==================================  ================================

2.4 Left out
------------

Every protocol run also leaves out the following:

* Three caches with two lines (section 2.3). The escalation model checks the
  RETRY protocol at that size only without the writebacks of the token holder
  (section 3.3).
  Other cross-line cases than full writeback buffers are left to the pipeline
  model and to directed tests.
* The victim buffer. A W line stays in its way, which the home node cannot
  tell apart from a victim buffer entry. The pipeline model covers the buffer.
* Suspended accesses, nesting, explicit aborts and capacity aborts.
* TOKEN_ACQ arrival order. Any waiting TOKEN_ACQ can be granted next, so
  fairness of the token queue is not checked.
* Snoop credits. Each line has its own snoop slot.
* More than one fault per run, and a lost request. Only answers are lost.
* A second timeout. A request that can never be answered shows up as a
  liveness failure instead of the fatal log.
* Abstract victims outside the writeback run.
* A lost or repeated RETRY answer, because RETRY and timeouts are never
  enabled in the same run. The escalation model covers both (section 3).

3. Escalation Model
===================

3.1 Contents
------------

The escalation model keeps the parts of the protocol model that the token and
the RETRY window use, and makes the rest atomic so that three caches with two
lines can be explored. Its contents are listed in the following table.

==========================  ===================================================
Part                        Modelled as
==========================  ===================================================
L1 line                     MESI state, a data value (0 or 1), R, W and the
                            signature bit of the modelled thread
Escalated transaction       loads and stores on both lines, commit, abort by a
                            conflict once its window has closed, eviction of a
                            read line into the signature (WB_KEEP_SHARED when
                            dirty), clean copy (WB_KEEP_EXCL) before the first
                            store to a dirty line
Other transactions          constrained, one load or store that commits in the
                            step that performs it. Their TXBEGIN is merged into
                            the first step (the miss or the access). The count
                            of consecutive aborts is left out, so an idle
                            cache can send TOKEN_ACQ at any time
Token                       TOKEN_ACQ waits at the home node while the token
                            is held, TOKEN_REL at commit or abort of the
                            escalated transaction, in flight only in the
                            retry_lost run
RETRY window                opens at the first conflict of the holder and
                            closes at any later step (for the 2,048-cycle
                            bound), once per escalated transaction, with any
                            number of RETRY answers while it is open
MSHR                        one per cache, so one transaction id serves both
                            lines, generation bit kept between requests,
                            RSP_RETRY followed by a backoff and the same
                            request as a new one
Home node                   directory per line, kept answer per id, snoops
                            delivered and answered in the step that takes the
                            request, line busy from grant to install
Writebacks                  only those of the token holder, taken at once and
                            kept only from the recorded owner
Cache without the token     holds one line at a time and drops a clean line to
                            make room
Faults                      retry_lost run only: one timeout, taken by any
                            waiting request or spent by a lost RSP_RETRY whose
                            request times out in the same step
==========================  ===================================================

A resent id carries no new request, and no request after backoff, until no
message of that id is in flight (L3). COMP_ACK, the writeback RSP_COMP and the
token answers take effect in the step that sends them.

The runs without faults take three further steps at once. Each removes only
the time that a message spends in flight while nothing else can act on it,
so every state that the properties look at is still reached:

* An answer is taken, installed and acknowledged in the step in which the
  home node sends it. The line is busy until then, and the requester waits
  on the miss.
* TOKEN_REL takes effect in the step that sends it. While it is in flight it
  only delays the next TOKEN_ACQ grant.
* RD_SHARED and RD_UNIQUE are taken by the home node in the step that sends
  them, because the requester holds no copy of the line and waits on the
  miss. UPGRADE stays in flight, because a snoop can invalidate its line on
  the way (rule 4 of section 7.5 of the interface specification).

Every run takes two more steps at once. A TOKEN_ACQ that finds the token free
is granted in the step that sends it, because the waiting thread cannot act
before its grant, and a grant to another thread first is reached when that
thread asks first. A transaction that aborts with no miss outstanding is idle
again in the same step, because the doomed thread can only close it.

Data values are reduced in two ways, so that states which no property can
tell apart are stored once:

* Every value of a line is inverted whenever the committed value of that line
  becomes 1, so the committed value is always 0. The model only copies,
  inverts and compares the values of one line with each other, so the
  inversion changes no outcome. Answers in flight carry the line of their data
  for this purpose only.
* Memory is left undefined from a committed store until the dirty copy is
  written back or given to a snoop, because no request reads memory while a
  dirty copy exists. The data of a superseded writeback entry (L2) is
  undefined for the same reason. rumur stops with an error at any read of an
  undefined value, so a protocol fault that read memory in that time is still
  found.

3.2 Properties
--------------

The checked properties are listed in the following table.

=========================================  ====================================
Property                                   Check
=========================================  ====================================
Token exclusive                            invariant: at most one cache holds
                                           the token, the home node records
                                           it, and only the holder runs an
                                           escalated transaction
RETRY only inside the window               assertion at every SRSP_RETRY that
                                           the answering cache holds the token
                                           and its window is open, and an
                                           invariant that only the holder's
                                           window is open
Holder not aborted inside its window       assertion in every conflict abort
Ownership                                  single writer or many readers, every
                                           exclusive copy is the recorded owner
                                           and every shared copy a recorded
                                           sharer, on both lines
Data                                       every valid copy outside a write
                                           set, every load, install, ACK_DATA
                                           and writeback carries the last
                                           committed value, and memory holds
                                           it once no dirty copy is left
Serializability                            the escalated transaction commits
                                           only if no other commit wrote a
                                           line of its sets (ghost sets)
Progress                                   liveness: a state with every cache
                                           idle, no token held and every line
                                           free is reachable from every state,
                                           and rumur deadlock detection
=========================================  ====================================

Every cover point of the following table must be reached. The last three hold
trivially in a run without faults, those that need a third cache or a second
line hold trivially in a smaller run, and the one on the holder's clean copy
holds trivially in the retry_without_writebacks run.

=================================================  ===========================
Cover point                                        Case shown
=================================================  ===========================
two requesters backing off after RETRY             two caches wait out one
                                                   window
requesters of both lines backing off               RETRY on both lines in one
                                                   window
RETRY and an invalidated third copy in one         H2 with three caches
request
RETRY while the holder's clean copy is in flight   copy data reaches memory
                                                   although the snoop is not
                                                   answered
RETRY on a line held only in the holder's          signature conflict answered
signature                                          RETRY
escalated commit after RETRY inside the window     the holder commits
lost RETRY answer repeated to the resend           lost answer, kept answer
two RETRY answers in flight for one request        repeated answer
backoff held until the second RETRY is dropped     L3 hold after a repeated
                                                   RETRY
=================================================  ===========================

3.3 Runs and left out
---------------------

The escalation model with every part enabled does not finish within five
minutes at three caches and two lines, so the run at that size
(retry_without_writebacks) leaves out the writebacks of the token holder.
These are its clean copies (WB_KEEP_EXCL) and the WB_KEEP_SHARED of a dirty
read line that it evicts. Its evictions of clean read lines into the
signature are kept. The retry_one_line run checks the holder's writebacks
with every other part at three caches and one line, and the retry_lost run
checks them with faults at two caches and one line.

The full run at three caches and two lines was run once by hand with two
threads and a limit of 3,000 s. It explored all 21,555,720 states in about
2,875 s with no failed invariant or assertion and no deadlock, and reached
every cover point. Its liveness check had not finished when the limit was
reached, so progress with every part at that size is not checked.

The runs are listed in the following table.

========================  ======  =====  ========================================
Run                       Caches  Lines  Enabled
========================  ======  =====  ========================================
retry_without_writebacks  3       2      every part of section 3.1 except faults,
                                         clean copies and dirty evictions by the
                                         holder
retry_one_line            3       1      every part except faults
retry_lost                2       1      every part
========================  ======  =====  ========================================

The cuts in the following table were run at three caches and two lines
without faults, with the reductions of section 3.1, on a host shared with
other jobs. A run that had not finished when it was stopped is given with the
count that the checker last reported, and its queue of unexplored states was
still growing. The liveness check of the full run is left out of its time.

================================================  =======  =====================
Parts removed                                     Threads  Result
================================================  =======  =====================
none                                              2        21,555,720 states,
                                                           explored in 2,875 s
clean copies by the holder                        2        1.63 million explored
                                                           at 351 s
evictions by the holder                           2        1.62 million explored
                                                           at 349 s
clean copies and dirty evictions by the holder    4        383,590 states,
                                                           finished in 39 s
evictions and clean copies by the holder          2        107,834 states,
                                                           finished in 59 s
================================================  =======  =====================

Exhaustive symmetry reduction (``--symmetry-reduction exhaustive``) of the
full run explored about 3,700 states per second against about 8,600 for the
default heuristic reduction, before the reductions of section 3.1, and was
not pursued.

Every escalation run leaves out the following:

* Read and write sets of transactions without the token, so conflicts among
  them are not checked here. The protocol model checks their conflicts.
* The count of consecutive aborts. Aborts of a transaction without the token
  change nothing outside its cache, so an idle cache can send TOKEN_ACQ at
  any time, which covers every count.
* The sibling thread, whose loads get REPLAY and whose stores park inside the
  window. The pipeline model checks them.
* Snoop timing. A snoop is answered in the step in which the home node takes
  the request, so the window cannot close between a snoop and its conflict
  decision. The window can still close before or after any request is taken,
  which carries that race instead.
* A resend that meets its original in progress, which the home node drops.
  It cannot occur, because the home node answers in the step that takes a
  request.
* COMP_ACK, writeback RSP_COMP and token answers in flight, TOKEN_ACQ arrival
  order, and timeouts of writebacks and of TOKEN_REL.
* WB_FULL, and writebacks and clean copies of caches without the token.
* More than one fault per run, a second timeout and a lost request.
* The victim buffer, nesting, suspend and explicit aborts of the holder.

4. Pipeline Model
=================

4.1 Contents
------------

The pipeline model is one clock rule whose parameters are the core operation
of that cycle (none, load, store, TXBEGIN, escalated TXBEGIN, TXEND, for
either thread and line), with separate rules for the fabric inputs between
clocks (snoop arrival, fill, writeback COMP). The set has one way, so in the
two-line run every fill of the other line evicts.

The tables and stages are listed in the following table.

====================  =========================================================
Part                  Modelled as
====================  =========================================================
Way                   valid, tag, exclusive, dirty, data, R0, R1, W0, W1
Signatures            one bit per thread and line
Victim buffer         one entry, owner, committed flag, data
Writeback buffer      one entry, kind, data, superseded flag
MSHR                  one, with its target (thread, load or store, tracked,
                      sequence number) and the install buffer
Load pipe             T+1 lookup (hit, conflict, R set at the end of the
                      cycle, miss to the MSHR) and T+2 data read with store
                      data buffer forwarding
Store pipe            S1 lookup and S2 flop write into a one-entry store data
                      buffer, one parked store per thread with its cause
Snoop pipe            per-line queue entry, lookup, decision in the second
                      cycle, action after the abort resolves, line interlock
                      from lookup to action
Sequencer             per thread: state, sequence number, abort request
                      performed in the next cycle, commit after store drain
                      with a one-cycle flash, abort wins over commit
Escalation            thread 0 can begin escalated; the window opens at the
                      first conflict and lasts one cycle
Home node             memory, whether the L1 is recorded as holder and owner
====================  =========================================================

The cross-pipe compares of the microarchitecture specification (load T+1 against S1 and S2, store S1
against T+1 and T+2, snoop lookup against T+1, T+2, S1 and S2) count as R or W
in every conflict decision.

4.2 Properties
--------------

The checked properties are listed in the following table.

=========================================  ====================================
Property                                   Check
=========================================  ====================================
No conflict between lookup and flop write  whenever the threads' sets conflict,
                                           an abort request is pending
Speculative data never given to a snoop    snoop data comes from a line outside
                                           every write set, a committed victim
                                           or a current writeback entry, and
                                           equals the last committed value
Committed image                            for each line outside every write
                                           set the newest copy equals the
                                           serial image
Abort leaves the pre-transaction image     under a write set, the writeback
                                           entry or memory holds the serial
                                           image
Load value                                 every untracked load and every
                                           tracked load outside the own write
                                           set returns the serial image
Serializability                            ghost read and write sets, as in the
                                           protocol model
Progress                                   liveness: both threads idle and the
                                           MSHR, store queue and store data
                                           buffer empty is reachable
Deadlock                                   rumur stuttering deadlock detection
=========================================  ====================================

4.3 Runs and left out
---------------------

The pipeline_victim run did not finish within five minutes (more than 8.9
million states after 283 s, even with plain accesses removed), so
``make model`` runs only the one-line pipeline run. The scenario stays in the
model, and its partial runs found the counterexamples PP7 to PP9 before they
were cut. The runs are listed in the following table.

=================  =====  ======================================================
Run                Lines  Enabled
=================  =====  ======================================================
pipeline           1      everything, including escalation and SNP_SHARED
pipeline_victim    2      victim eviction into signature, victim buffer and
                          writeback buffer; no escalation, SNP_INV only,
                          accesses inside transactions only
=================  =====  ======================================================

The pipeline model leaves out the following:

* Victim eviction, the victim buffer and the signature insert of an evicted
  line in a completed run, because they need the second line (see above).
* The second load pipe, bank conflicts and the T+4 correction path.
* Writes by other agents between snoops, so the serial image changes only
  through this L1.
* Sequence number wrap. The number is not toggled, because the abort also
  clears the tracked flag of the MSHR target, which gives the same install
  decision for a single outstanding miss.
* Nesting, suspend, TXSTAT and ECC.
* Swapping a victim back into the L1. The owner's load or store hits the
  victim buffer entry in place.

5. Rules
========

5.1 Home Node
-------------

The home node must follow these rules. They are the home-node rules of
section 7.5 of the interface specification as the models apply them, with the
differences noted in section 2.4.

H1. One transaction per line is processed at a time. The line stays busy until
the requester's completion acknowledgement, or until a RETRY answer is sent.

H2. A snoop answered RETRY cancels the transaction and the requester is
answered RETRY. Agents that answered SNP_INV with ACK or ACK_DATA in that
transaction are removed, and ACK_DATA data is written to memory.

H3. A read from the agent recorded as owner is served from memory.

H4. An UPGRADE from an agent that is no longer a sharer is answered with data
(RDAT with exclusive set). A sharer's UPGRADE is answered RSP_GRANT_E without
data, and the L1 sends COMP_ACK after it as after any grant.

H5. An agent that answers SNP_SHARED stays recorded as a sharer whatever its
answer, and the requester then gets GRANT_S. A sharer is removed only by its
answer to SNP_INV, by its WB_FULL or by its reset.

H6. A writeback is taken when it arrives, even to a busy line, and answered COMP
at once. Its data is written to memory only if the writer is still the
recorded owner, else it is discarded. Snoop data that arrives later for the
same transaction replaces it.

H7. The home node keeps each transaction id's last answer until that id carries
a new request. A marked resend is answered with the kept answer and is never
acted on. A resend that arrives while its original is still in its snoop
phase is dropped, because the original's answer is still to come and the
requester takes either generation.

H8. One token exists. TOKEN_REL is answered COMP, also when it comes from an
agent that does not hold the token, which then changes nothing. A resent
TOKEN_REL is answered under H7 and never releases the token.

H9. While an L1 signals reset, the home node discards every message from and to
it, takes its pending snoop answers as ACK without data, cancels its
transactions (collecting the other agents' snoop answers first), removes it
from every directory entry, forgets its kept answers and releases the token if
it holds it. Credits are returned only after this clean-up.

H10. The fabric delivers the requests of one transaction id to the home node in
the order they were sent. H7 depends on it, because an original that arrived
after its resend would look like a new request.

5.2 L1
------

The L1 must follow these rules.

L1. A miss to a line with a writeback in flight holds its request until that
writeback's COMP, and a line with an outstanding request is never evicted.
The one exception, checked only by the upgrade_eviction run, is a shared line
with an UPGRADE outstanding. The interface specification allows its eviction
(section 8), and the UPGRADE then completes as described in section 8 of this
document.

L2. A writeback entry whose line has been written again in the L1 after the
entry was made (a committed transactional store, or a plain store) is marked
superseded. It completes its writeback but never answers a snoop with data.

L3. The first answer of either generation is taken. A new request keeps the
generation its id last used. After a resend the id moves to the generation
of the answer it took, so a repeat that arrives after the rest carries the
other bit.
After a resent request has taken its answer, its id carries no new request
until the other answer has arrived or FAB_TIMEOUT cycles have passed, so a
stale answer never meets a request of its own generation. The models wait
until no message of the id is in flight, which L11 makes equivalent.

L4. An id carries one request at a time. The L1 has one token id for both
threads and one token request outstanding at a time (interface specification,
section 5.7). The models give each thread its own token id and let a thread
send TOKEN_ACQ once its own previous TOKEN_REL has been answered. This allows
more orders than the L1 can produce, among them case PM4, where a resent
TOKEN_REL of one thread reaches the home node after a TOKEN_ACQ of the other.

L5. RETRY is sent only while the thread holds the token and its window is open.
The window opens at the first conflict that would abort the holder, from a
snoop or from the sibling. While it is open a sibling load gets REPLAY and a
sibling store parks, and parked stores replay when the window closes or the
holder's transaction ends.

L6. A lookup that conflicts with a thread whose abort has been requested but
not yet performed treats it as a conflict: a load gets REPLAY, a store parks
until the flash and a snoop action waits.

L7. A load in T+2 takes data from a store data buffer entry of its line when
the entry is its own thread's or an untracked store of the sibling, also when
the entry was written after the load's T+1 search.

L8. A fill install waits while a load in T+1 or T+2 or a store in S1 or S2
holds the victim line, and skips a cycle in which the sequencer performs a
commit or abort flash. A committed victim buffer entry drains only while no
load in T+1 or T+2 holds its line.

L9. An install sets R for a tracked load target of the current undoomed
transaction. It never sets W. A store target sets W when the parked store
replays through S1 and S2 and passes its conflict check.

L10. A clean copy waits for a store of its line in S2 as well as for matching
store data buffer entries.

L11. The request timeout must be longer than the longest time an answer can
stay in the fabric, because a stale answer of the previous request on an id
must be gone before that id can be resent again.

6. Decisions
============

The following decisions were made while writing the models.

* Transaction ids are per line in the protocol model. In the RTL they are per
  MSHR, so the generation compare of L3 must also cover a stale answer that
  meets a request for another line. The escalation model has one id per cache
  for both lines and checks that case.
* SNP_SHARED to a valid exclusive or modified line is answered ACK_DATA and the
  line is kept shared. A plain ACK then means that the L1 holds no copy, which
  is the situation of review case a.
* The core waits on a miss, so a cache has one request outstanding. Requests
  for two lines from one cache meet only through the writeback buffer, which is
  where they interact in the design.
* Loss is limited to one answer of a timed request per run, and the request
  whose answer is lost times out in the same step. With a separate timeout
  step, another request could spend the one timeout first and leave the loser
  without an answer, a liveness failure that a per-request timer cannot
  produce. A lost TOKEN_ACQ grant is not modelled, because TOKEN_ACQ has no
  timer and could not recover by design.
* In the timeout run a token-only thread starts only while no line traffic is
  in progress, and a transaction starts only while no token message is in
  flight. Apart from the RETRY window, which the escalation runs check, token
  and line traffic share only the timeout, so this keeps every timeout case of
  each while removing their product.
* A store miss can choose an abstract victim as a load miss can, so the
  writeback run builds full writeback buffers without tracked loads.
* The abstract victim of another set is decided when the miss is sent, so that
  a full writeback buffer cannot be dodged by a later choice.
* In the pipeline model a store that misses parks and the MSHR installs the
  line, then the store replays. A load miss returns its data at install.
* The RETRY window is a count of RETRY answers (protocol) or of cycles
  (pipeline), with a length of one to keep the state count inside the time
  limit. Its expiry at any time in the protocol model stands for the
  2,048-cycle bound. The escalation model has no count, so any number of
  RETRY answers can be given before its window closes.
* The model forgets a kept answer (H7) once no resend can use it. The home node
  itself keeps it until the id carries a new request.

7. Review Cases
===============

The three cases raised in the second review of the Design Review were settled as shown
in the following table. Each "without rule" run of ``make model`` removes the
rule and must find the counterexample.

======  =======  ===========================================================
Case    Verdict  Model result and rule adopted
======  =======  ===========================================================
a       held     Without H5 the model finds it in the data run at two caches
                 and one line: A reads X in a transaction with GRANT_E, drops
                 it into the signature, answers B's SNP_SHARED with ACK, B gets
                 GRANT_E, writes X silently and commits, and A commits on a
                 stale read. With H5 B gets GRANT_S, its UPGRADE snoops A and
                 A aborts. Rule H5 adopted.
b       held     Without H6 the writeback run at two caches and two lines
                 finds the cycle as a liveness failure: A and B each evict a
                 dirty line (P and Q) into their one writeback entry, and the
                 home node holds both writebacks because the lines are busy.
                 A misses on Q and B on P, each with a victim that needs the
                 writeback entry. Each snoop is answered from the writeback
                 entry and each grant arrives, then each install waits for
                 its own writeback entry and each writeback waits for the
                 other busy line. With H6 the writeback run passes. Rule H6
                 adopted, with the owner check of rule 5 in section 7.5 of
                 the interface specification. PM3 tests it.
c       held     Without H7 the timeout run at two caches finds the TOKEN_REL
                 failure first: thread 0 of A releases, its COMP is late, the
                 timeout resends TOKEN_REL, the sibling thread of A gets the
                 token, and the resend is acted on and releases it, so the
                 home node no longer records the holder. The check stops at
                 this first error, so the lost grant is not shown as a
                 counterexample. With H7 the timeout run passes, including
                 the liveness check, and reaches every timeout cover point
                 of section 2.2. Rule H7 adopted, with H10 and L3.
======  =======  ===========================================================

The design review findings 8, 9 and 10 are covered as follows. Retry
idempotence and the single retry (finding 8) are explored by the timeout run,
with a slow or a lost answer and one resend of a read or a TOKEN_REL. A resent
writeback is in the model but is not enabled in any run. A reset in
mid-traffic (finding 9) is checked by the reset run, in which either L1 can
reset in any state, with the home node clean-up of H9.
The RETRY window and the held sibling accesses (finding 10) are checked by the
escalation runs for snoops and by the pipeline run for sibling loads and
stores, whose held stores must replay for the liveness check to pass.

8. Specification Points
=======================

The models followed their own rules on four points where the interface
specification differed. They now follow the specification, as given in the
following table.

==============================  ===========================  ===========================================
Point                           Specification                Model result
==============================  ===========================  ===========================================
Generation of the next request  the generation of the        passes (timeout, retry_lost). The models
after a resend                  answer the id took, and no   keep the generation the id last used,
                                new request on a resent id   which behaves the same under the hold.
                                until its other answer has   Without the hold the timeout_without_hold
                                gone or FAB_TIMEOUT cycles   run finds a stale answer of the same
                                have passed (sections 7.2,   generation as the next request
                                7.5 and 7.6)
Dataless answer to a sharer's   RSP_GRANT_E (section 7.3)    passes in every finished run with UPGRADE
UPGRADE
Eviction of a shared line with  allowed, and the UPGRADE      passes (upgrade_eviction)
an UPGRADE outstanding          completes without changing
                                any line, its COMP_ACK is
                                sent and the store misses
                                again (section 8)
Resend that meets its original  dropped (rule 10 of section  passes (timeout)
in progress                     7.5)
==============================  ===========================  ===========================================

The timeout_without_hold run drops the hold of L3. L1 B reads X with gen 0,
times out and resends with gen 1. The home node answers the original, and B
installs X and sends COMP_ACK. B evicts X, and the resend reaches the home
node, which repeats the kept answer with gen 1. B misses on X again and sends
RD_SHARED with gen 1, its last generation, while the repeated answer is still
in flight. B takes that answer as the grant and sends a second COMP_ACK for a
transaction that the home node has not started. With several threads the checker
can report the token form of the same case first (PM7), in which the repeated
COMP of a resent TOKEN_REL is still in flight when the next TOKEN_ACQ of that
id is answered.

In the upgrade_eviction run L1 A and L1 B share X. A stores X and sends
UPGRADE, then evicts X as a clean victim (R into the signature), which the
home node does not see. The home node still records A as a sharer, invalidates
B and answers A with RSP_GRANT_E without data. A changes no line, sends
COMP_ACK and is recorded as owner without a copy. The store misses again, and
its RD_UNIQUE is served from memory under rule 3 of section 7.5 of the
interface specification. A snoop of X to A in the meantime finds no copy and
is answered ACK without data. A cover point shows that the run reaches the
dataless grant to an evicted line, and every ownership and data property
holds. Every other run keeps the line until the UPGRADE completes (L1).

9. Results
==========

The results of ``make model`` are given in the following table. States are
those explored after symmetry reduction over caches and lines, and times are
the seconds that ``make model`` measured for each run, with two threads on a
shared host.

========================  =====  ======  =====  =========  ============  ====  ======================================
Run                       Model  Caches  Lines  States     Rules fired   Time  Result
========================  =====  ======  =====  =========  ============  ====  ======================================
case_a_without_rule       prot.  2       1      4,932      16,362        0     counterexample, as required (stale
                                                                               read committed)
case_b_without_rule       prot.  2       2      242,791    1,369,253     28    counterexample, as required (liveness,
                                                                               writeback cycle)
case_c_without_rule       prot.  2       1      1,400      3,851         0     counterexample, as required (token
                                                                               holder lost)
timeout_without_hold      prot.  2       1      1,875      5,003         0     counterexample, as required (stale
                                                                               token answer meets the next
                                                                               TOKEN_ACQ)
escalation                prot.  3       1      975,782    5,064,697     116   pass
data                      prot.  3       1      93,960     417,826       13    pass
escalation_data           prot.  2       1      971,972    5,250,084     86    pass
timeout                   prot.  2       1      485,211    1,962,402     34    pass, every cover point reached
writeback                 prot.  2       2      337,558    1,955,927     37    pass
reset                     prot.  2       1      145,764    676,364       11    pass
upgrade_eviction          prot.  3       1      105,342    475,468       13    pass, cover point reached
retry_without_writebacks  esc.   3       2      383,590    2,311,582     64    pass, every cover point reached
retry_one_line            esc.   3       1      18,216     96,844        2     pass, every cover point reached
retry_lost                esc.   2       1      80,911     311,987       4     pass, every cover point reached
pipeline                  pipe.  1       1      1,618,202  7,160,910     237   pass
========================  =====  ======  =====  =========  ============  ====  ======================================

The models are the protocol model (prot.), the escalation model (esc.) and
the pipeline model (pipe.). The time of a run that fails on an error is the
time to its first counterexample.

10. Directed Tests
==================

Every counterexample found while the models were written is a case for the
testbench. The cases and the tests that cover them are listed in the following
table. A harness test is named as in ``dv/tests/test_list.txt``, and a unit
test by its testbench and test name.

.. list-table::
   :header-rows: 1
   :widths: 5 9 32 26 28

   * - Test
     - Found by
     - Stimulus
     - Expected outcome
     - Covered by
   * - PM1
     - data run
     - L1 A holds X modified. A transaction of A stores X (clean copy WB_KEEP_EXCL
       sent, COMP held back) and commits. B reads X (SNP_SHARED to A, ACK_DATA).
       A drops its shared X silently. C sends RD_UNIQUE for X (SNP_INV to A)
       before A's COMP arrives.
     - A answers the SNP_INV with ACK and no data (L2). Memory and C's line hold
       A's committed value, and the late WB_KEEP_EXCL is discarded.
     - ``model_copy_superseded_snoop``, with B and C as directed requesters
       of the home node and the WB_KEEP_EXCL kept in the fabric.
   * - PM2
     - case a
     - A's transaction reads X and gets GRANT_E. A evicts X into the signature.
       B sends RD_SHARED X, A answers SNP_SHARED with ACK. B stores X and
       commits, then A tries to commit.
     - B gets GRANT_S (H5). B's UPGRADE snoops A with SNP_INV, A aborts with
       CONFLICT_EXT, and A's TXEND returns ABORTED.
     - ``model_signature_shared_upgrade``, with B as a directed requester.
       ``evict_read_set_snoop_evicted_line`` checks the SNP_INV step alone.
   * - PM3
     - case b, by hand
     - A and B each have one writeback entry and a set full of dirty lines.
       A holds P modified and B holds Q modified. A evicts P and B evicts Q,
       both writebacks held in the fabric. A reads Q and B reads P, each snoop
       is answered from the writeback buffer and each grant arrives. Then the
       writebacks are released to the home node.
     - Both writebacks get COMP at once although P and Q are busy (H6). Both
       installs complete, both busy periods end and no request times out.
     - ``model_crossed_writebacks``, with all 16 writeback entries of A held
       in the fabric and B a directed requester with one writeback entry of
       its own, whose grant completes only after its writeback's COMP. Only
       A's writeback of P is released, and the load of Q must finish while
       the other 15 writebacks are still held.
   * - PM4
     - case c, token
     - Thread 0 of A holds the token and sends TOKEN_REL. Its COMP is held
       past the timeout and A resends TOKEN_REL. Thread 1 of A sends
       TOKEN_ACQ and gets the token. Then the resend reaches the home node.
     - The home node repeats COMP without acting (H7). Thread 1 keeps the
       token, and B's TOKEN_ACQ waits until thread 1 releases it.
     - ``model_token_release_resend``. The L1 has one token id for both
       threads, so thread 1's TOKEN_ACQ follows the resend (H10) and the
       resend reaches the home node first. ``token_answer_lost`` loses the
       COMP instead.
   * - PM5
     - timeout run
     - A sends RD_UNIQUE for X. The home node grants GRANT_E and the fabric
       drops it. A times out and resends with the generation bit flipped.
     - The home node repeats GRANT_E with the same data (H7). A installs X and
       sends the completion acknowledgement, X's busy period ends, and no
       second timeout occurs.
     - ``fabric_timeout_resend``, for loads and stores, with the answers held
       past the timeout instead of dropped. ``tb_mshr`` test ``resend``, for a
       load miss whose request is dropped.
   * - PM6
     - upgrade_eviction
     - L1 B holds X exclusive. A reads X in a transaction (both sharers), stores
       X so that UPGRADE is sent, and misses on lines of X's set until X is
       the victim.
     - If X is kept (L1), A installs X exclusive on RSP_GRANT_E and sends
       COMP_ACK. If X is evicted, A sends COMP_ACK without changing a line,
       the store misses again, and its RD_UNIQUE returns the committed value
       of X from memory. In both cases the store is performed once.
     - ``upgrade_lost_refilled``, with X evicted and another line refilled
       into its way before the grant, so that a grant taken for X would make
       that line exclusive. ``upgrade_lost_evicted`` covers the eviction
       outside a transaction, with X granted shared by the home node instead
       of held exclusive by B.
   * - PM7
     - timeout_without_hold
     - Thread 0 of A releases the token and its COMP is held past the timeout,
       so TOKEN_REL is resent with the flipped generation. The original COMP is
       delivered, the repeated COMP is held, and thread 0 escalates again.
     - The next TOKEN_ACQ waits until the repeated COMP has arrived and been
       dropped, or FAB_TIMEOUT cycles have passed, and then carries the
       generation of the answer that was taken (the original's).
     - ``model_token_id_rest``, with the repeated COMP delivered half a
       timeout later in one round and lost in the other.
   * - PM8
     - timeout_without_hold
     - A sends RD_SHARED for X with gen 0, and the grant is held past the
       timeout, so the request is resent with gen 1. The original grant is
       delivered, A installs X, and the repeated grant is held. A evicts X and
       misses on X again.
     - The new RD_SHARED waits until the repeated grant has arrived and been
       dropped, or FAB_TIMEOUT cycles have passed, and then carries gen 0,
       the generation of the grant that was taken.
     - ``model_grant_id_rest_new_miss``, with X invalidated by a snoop
       instead of evicted, because no miss that could evict it is sent while
       the id rests. ``fabric_resend_id_quarantine`` and ``tb_mshr`` test
       ``id_rest`` hold the original answer instead.
   * - PP1
     - pipeline
     - Thread 1 plain store to X in S2 in the same cycle as thread 0's plain
       load of X in T+1.
     - The load returns the stored value, forwarded from the store data buffer
       in T+2 (L7).
     - ``pipe_sibling_store_forward``, with loads of X accepted from one
       cycle before to eight cycles after the store. A load accepted up to the
       store's cycle must return the old value, and a later one the stored
       value.
   * - PP2
     - pipeline
     - Thread 0 load of X in T+1 in the same cycle as a fill of Y is ready to
       install into the way that holds X.
     - The install waits until the load has read its data in T+2 (L8). The
       load returns X's data.
     - ``pipe_install_victim_load``, with X the only way of the set without R
       or W and the load of X accepted 0 to 15 cycles after Y's last fill
       beat, and ``pipe_install_clean_victim_store``, with X clean and a store
       to it accepted 1 to 25 cycles after Y's last beat.
   * - PP3
     - pipeline
     - Thread 0 transaction reads X (shared) and stores X (UPGRADE sent).
       Thread 1 transaction loads X in T+1 in the cycle the UPGRADE installs.
     - The install sets no W (L9). The replayed store of thread 0 conflicts
       with thread 1's R in S1, thread 1 aborts with CONFLICT_SIB, then the
       store is performed.
     - ``pipe_upgrade_install_window``, with thread 0's store parked in a
       RETRY window, and ``pipe_upgrade_install_after_abort``, with thread 0's
       store dropped by an abort before the install. In both, thread 0 must
       not abort with CONFLICT_SIB. ``pipe_upgrade_install_sibling_load``
       accepts thread 1's load 0 to 11 cycles after RSP_GRANT_E and checks
       that exactly one thread aborts, because the order of the load and the
       replayed store depends on the offset.
   * - PP4
     - pipeline
     - Thread 1 transactional store to X performed, thread 0's plain store
       requests thread 1's abort. In the next cycle, before the flash, thread 0
       loads X.
     - The load gets REPLAY (L6) and its reissue returns the pre-transaction
       value of X.
     - ``pipe_plain_store_abort_load``, with thread 0's load accepted 1 to 6
       cycles after its plain store, to another word of X or to the word of
       thread 1's store. ``sibling_load_hits_write_set`` covers a load that
       requests the abort itself.
   * - PP5
     - pipeline
     - Thread 1 transactional store to a dirty X waits for its clean copy while
       thread 0's plain store to X is in S2.
     - The clean copy starts a cycle later (L10) and copies the line with
       thread 0's store in it. An abort of thread 1 leaves thread 0's value.
     - ``meet_store_during_copy``, with thread 0 storing in the transaction and
       thread 1 storing plainly, and ``meet_partial_store_during_copy``, with a
       partial plain store accepted 0 to 15 cycles after the tracked store.
   * - PP6
     - pipeline
     - Thread 0 transactional store to a dirty X makes a clean copy, then
       thread 0 aborts. Thread 1 plain store to X, then SNP_SHARED for X, with
       the copy's COMP held back.
     - The snoop returns thread 1's value from the line. The copy entry is
       superseded (L2), later snoops get no data from it, and memory keeps
       thread 1's value after the COMP.
     - ``pipe_superseded_copy_snoop``, with the copy's RSP_COMP held for 3,000
       cycles and an SNP_SHARED and then an SNP_INV sent while it is held.
       Both answers must carry thread 1's value. ``meet_store_during_copy``
       covers the store racing the copy's read-out.
   * - PP7
     - pipeline_victim
     - Thread 1 transaction has W on X, its TXEND commit flash falls in the
       cycle a fill of Y would move X into the victim buffer.
     - The install waits one cycle (L8) and X moves as a committed entry. A
       snoop for X then returns thread 1's committed value.
     - ``pipe_commit_victim_install``, with every way of the set written by
       thread 1 and its TXEND accepted 1 to 30 cycles after Y's grant, each
       offset twice.
   * - PP8
     - pipeline_victim
     - Thread 1 transaction has W on X and X is in the victim buffer. Thread 1
       stores X again.
     - The store hits the victim buffer entry, and no request for X is sent.
     - ``pipe_victim_store_hit``, with 16 lines of one set written, so that
       8 move to the victim buffer, and full and partial stores to them.
   * - PP9
     - pipeline_victim
     - A load of X in T+1 hits a committed victim buffer entry in the cycle the
       entry would drain into the writeback buffer.
     - The drain waits until the load has read its data in T+2 (L8). The load
       returns the committed value.
     - ``pipe_committed_victim_drain_load``, with 8 of 16 written lines in
       the victim buffer and loads of all 16 accepted from 1 to 12 cycles
       after the TXEND response.

10.1 Runs Without the Fix
-------------------------

Each case's covering test was run once at seed 11 on a copy of the tree with
the case's rule taken out by the smallest edit, as given in the following
table. Rules H5 to H7 belong to the home node, so for PM2 to PM5 the edit was
made in the harness's home node model. The copies were not committed. Each
edit was applied with ``patch`` and checked with a diff of the copy's RTL
against the tree, because ``git apply`` run inside a folder of the working
tree leaves the copy unchanged without an error. A PASS means that the test
does not catch the missing rule.

.. list-table::
   :header-rows: 1
   :widths: 8 42 28 22

   * - Case
     - Edit
     - Test
     - Result
   * - PM1
     - Superseded writeback entries answer snoops (L2)
     - ``model_copy_superseded_snoop``
     - FAIL
   * - PM2
     - Home node grants exclusive after SNP_SHARED data (H5)
     - ``model_signature_shared_upgrade``
     - FAIL
   * - PM3
     - Home node holds writebacks to busy lines (H6)
     - ``model_crossed_writebacks``
     - FAIL, with the home node's ``writeback_waits_busy`` switch set. After
       only P's writeback is released the load of Q never completes, because
       each writeback waits for the other's busy line.
   * - PM4
     - Home node acts on a resend twice (H7)
     - ``model_token_release_resend``
     - PASS, the L1's single token id and its rest (L3) make the case
       unreachable at the ports. With the rest also removed the test fails.
   * - PM5
     - Home node acts on a resend twice (H7)
     - ``fabric_timeout_resend``
     - FAIL
   * - PM6
     - UPGRADE not marked lost on an eviction of its line (L1 exception)
     - ``upgrade_lost_refilled``
     - FAIL, the grant made the line refilled into the evicted way
       exclusive, and a store to that line sent no request.
       ``upgrade_lost_evicted`` still passes.
   * - PM7
     - Token id does not rest after a resend (L3)
     - ``model_token_id_rest``
     - FAIL
   * - PM8
     - MSHR id does not rest after a resend (L3)
     - ``model_grant_id_rest_new_miss``, ``fabric_resend_id_quarantine``,
       ``tb_mshr`` ``id_rest``
     - FAIL
   * - PP1
     - T+2 store forwarding from a flop instead of the live search (L7)
     - ``pipe_sibling_store_forward``
     - FAIL, the load accepted one cycle after the sibling store returns the
       old value.
   * - PP2
     - Install settle cycles after the victim line lock skipped (L8)
     - ``pipe_install_victim_load``, ``pipe_install_clean_victim_store``
     - PASS, the victim state update and the store's S2 lock test stop every
       lookup the settle cycles wait for. With the S2 test also removed,
       ``pipe_install_clean_victim_store`` fails on the install sequencer's
       assertion ``a_hold_owner_only`` for a store accepted 2 cycles after
       Y's last fill beat, and the run then hangs with the load of X
       replayed.
   * - PP3
     - UPGRADE install sets W for its first tracked target (L9)
     - ``pipe_upgrade_install_window``, ``pipe_upgrade_install_after_abort``
     - FAIL, a sibling load aborted the store's thread with CONFLICT_SIB while
       its store was parked in a RETRY window, or after an abort had dropped
       it. ``pipe_upgrade_install_sibling_load`` still passes, because either
       thread may abort there.
   * - PP4
     - No separate fix. Stand-in: a load ignores the W bits of a doomed
       sibling (L6)
     - ``pipe_plain_store_abort_load``
     - FAIL, the load whose lookup falls in the abort flash cycle returns
       thread 1's speculative word.
   * - PP5
     - Copy settle cycle skipped (L10)
     - ``meet_store_during_copy``, ``meet_partial_store_during_copy``
     - PASS, the drain check of the copy's line read waits for every store
       data buffer entry the settle cycle would. With that drain check also
       removed, ``meet_partial_store_during_copy`` fails, because memory lacks
       a partial store accepted one cycle after the tracked store.
   * - PP6
     - Clean line with a superseded writeback answers without data
     - ``pipe_superseded_copy_snoop``
     - FAIL
   * - PP7
     - Install allowed in the commit flash cycle (L8)
     - ``pipe_commit_victim_install``
     - PASS, the victim buffer stores an insert whose owner commits at the
       same edge as committed. With that commit at insert also removed, the
       test fails in the round whose flash meets the install (15 cycles after
       the grant), and the committed values are lost.
   * - PP8
     - Store does not hit the victim buffer
     - ``pipe_victim_store_hit``
     - FAIL
   * - PP9
     - Miss does not wait for a committed victim-buffer entry
     - ``pipe_committed_victim_drain_load``
     - FAIL

Every case but PM4 now has a test that fails without its rule. For PP2,
PP5 and PP7 the rule is covered by other logic, so the test fails only with
that logic removed too, as the table gives. PP4 has no fix of its own, and
the stand-in rule is the one removed.
