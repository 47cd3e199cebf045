..
   ============================================================================
   microarchitecture.rst : units, pipelines, arrays and budgets
   ============================================================================

#############################################
Silverton-HTM L1 Data Cache Microarchitecture
#############################################

1 Design
========

The cache is built from eleven units under ``stv_top``, each a directory of
modules under ``rtl/``. Four pipes read the line state: two load pipes, a
store pipe and a snoop pipe, each with its own copy of the tag array. The
line state that must change for many lines in one cycle (valid, dirty,
exclusive, error mark, R and W per thread) is held in flops, so a commit or
an abort is a single-cycle flash. Everything behind the ports is described in
the interface specification (Silverton-HTM L1 Data Cache Interface), and
this document covers only how the block meets it.

2 Units
=======

The units and their main contents are listed in the following table.

========  ============================================================================  =====================================
Unit      Contents                                                                      Main partners
========  ============================================================================  =====================================
stv_req   core ports, two load pipes, store pipe, store queues, store data buffer       all units
stv_tag   four tag SRAM copies, PLRU, victim choice, tag parity and repair              req, snp, mshr, txs
stv_data  16 data banks, bank scheduler, SECDED, correction write-back, scrubber        req, mshr, wb, snp, sig, ras
stv_txs   per-line state flops with parity, flash clear and invalidate, threads         req, snp, abt, tag
stv_sig   two read signatures, victim buffer (tag CAM in flops, data in SRAM)           req, snp, mshr, abt, wb
stv_mshr  16 MSHRs, coalescing, upgrades, install buffer, install and eviction          req, tag, data, sig, wb, fab
stv_snp   snoop queue, lookup, conflict decision, RETRY, action, line interlock         tag, txs, sig, mshr, wb, data, abt
stv_wb    writeback buffer (snoopable, searched by misses), poison, VB drain            mshr, sig, snp, data, fab
stv_abt   commit and abort sequencer, cause priority, status, escalation token          req, txs, sig, snp, mshr, fab, ras
stv_fab   fabric channels, credits, ids, timers and resend, reset handshake             mshr, wb, snp, abt, ras
stv_ras   APB registers, error log, counters, injection, interrupt                      every unit
========  ============================================================================  =====================================

The shared modules in ``rtl/common`` are the package, the RAM wrappers
(``stv_ram_1rw``, ``stv_ram_1r1w``), the reset synchronizer, the SECDED
encoder and decoder, the H3 hash with its generated table, a FIFO and a
credit counter. The FIFO (``stv_fifo``) holds its entries in flops and offers
the oldest at its pop port. A flush empties it and drops a push of its cycle.
``push_ready_o`` is low while the FIFO is full, whatever ``pop_ready_i``, and
while ``rst_ni`` is asserted.

3 Pipelines
===========

3.1 Load pipes
--------------

Each load port has its own pipe and tag copy. The stages are given in the
following table.

=====  ==============================================================================================
Cycle  Work
=====  ==============================================================================================
T      request accepted, set index registered into the tag SRAM of the port, state words read, store queue of the thread searched and the youngest overlapping word registered
T+1    tag compare, state words updated, victim buffer and store buffer search, cross-pipe compares, conflict rules, bank conflict with port 0, R update and sibling abort registered, bank row launched, queued word aligned
T+2    bank read, alignment, forwarded bytes merged, syndrome non-zero flag, response registered, word corrected and registered, R update and sibling abort sent
T+3    response valid, or corrected word sent while the pipe holds
T+4    corrected response valid, corrected word registered for write-back, error policy update and abort sent
T+5    corrected word encoded and queued for write-back
=====  ==============================================================================================

The bank is address bits [6:3] and the row is set bits [6:1] with the way, so
one bank row holds one word of every way of two sets. Only the non-zero flag
of the syndrome sits on the T+2 path, which keeps the 2.35 ns cycle with the
SRAM access in it. The correction runs behind the syndrome in T+2 off the
load path and is registered, so the T+3 word leaves ``stv_data`` from flops.
The error policy of T+4 takes the line as dirty when a store was performed
on it in T+1 or T+2, and the load pipe then tells stv_data to poison the word
in place (``ld_dirty_late``). After a tracked store in those cycles the
store's thread is aborted with ECC as the owner of the line. The corrected word is registered again before
it is encoded, and its write-back is cancelled by any other write to its bank row from the read up
to its own write, including the T+4 cycle. A load that misses is passed to
stv_mshr in T+1 and
returns later through the same pipe, which then takes the port's T slot.
stv_mshr answers the miss from a flop in the next cycle. The load's response
slot of that cycle holds LD_REPLAY, which is sent when the miss is refused and
dropped when it is taken, so the answer reaches the core port through one gate.
The miss table learns of a taken miss in the same cycle, and a store that
meets a miss of its thread and line still waiting for its answer parks as if
the miss were taken. The store pipe asks the table with its S1 line, and
the table registers the answer for S2 from its state after the edge and from
the misses sent to the MSHR in the S1 cycle, which are the ones that wait
for their answer in S2. The S2 outcome therefore takes the answer from a
flop. A refused miss counts as a release of the table, which
runs such a store again. A miss that finds no free entry is counted for its
thread as a whole. Every counted load keeps a flag, by thread and load id,
of where it was counted, and its wake is charged to that count or to its
line's entry.

A correction hold stops every stage of the pipe for one cycle. A load held
in T+2 keeps the forwarding answer, check bits and syndrome flag of the hold
cycle, so a store performed during the hold stays invisible to it. A load
held in T+1 looks its line up again in the hold cycle and runs its T+1 one
cycle late. A store performed in that late cycle was accepted no earlier
than the load and is ordered after it, so the load keeps the store data
buffer's T+1 answer of the late cycle for its T+2 merge, and its conflict
check does not count that store's W bit. A tracked late load still makes a
store of its line in S2 give way and run again, as in any T+1 cycle, because
that store is ordered after the load. When both ports hold in one cycle to correct words of one
line, only port 0 sends the error policy's invalidate.

The R update and the sibling abort decided in T+1 leave the load pipe from
flops in T+2, because the tag answer arrives too late in T+1 for an input of
another unit. The R bit therefore reaches the state flops at the end of T+2,
and the lookups that read the state before then check the registers instead.
The store pipe compares its S1 line with the registered updates and counts a
match as an R bit already set. A tracked store of the load's own thread can
then be performed in the cycle in which the R update goes out, and
``stv_txs`` takes both updates of the line together and counts the line once
for a constrained transaction. A snoop counts the load in T+2 as in flight. An update of a
thread that is flashed in T+1 is dropped, as the flash would have cleared the
bit. The victim choice of stv_tag in T+1 does not see the R bit, but the
install follows every update of its victim from the answer on, so the bit
still goes with the line. A store in S2 gives way and runs again when a
tracked load of its line is in T+1, unless the load is of the store's own
thread and the store is tracked, so that the load is ordered first and the store then meets its R
bit. It does not give way when it entered the pipe in its acceptance cycle and
the load was accepted from the core in the next cycle, because section 4.2 of
the specification orders such a store first. It performs in the load's T+1
cycle, and the load takes its data and its W bit in T+2. The update and abort of the error policy leave the
same way one cycle after the hold, and a load in T+1, or a store in S1 or
S2, that meets such an invalidate of its line replays or runs again.

A tracked load is live while its transaction runs undoomed. Its liveness
is taken at acceptance and registered again in every later cycle from the
end flag of stv_abt (``thread_end``), which is high in the cycle before an
abort or a close takes effect. The notification of an abort is valid from
that same edge, so the response of a load whose transaction ends is
registered as LD_ABORTED with zero data, and the response port, the T+1
probe and the bank claim of port 0 carry no path from the thread state. A
new transaction starts only after the thread has been inactive, so a load
that was not live never becomes live again. A load that misses keeps a live
bit by thread and load id, which is set when the MSHR takes the miss and
cleared by the end flag of its thread, and it is live when it is issued again
only while that bit is set. The sequence number is not compared for this,
because the wait for a fill has no bound and the 8-bit number matches again
after 256 transactions. Port 0 claims its bank without
the steal flags, and port 1 applies the shared steal flags and port 0's tag
answer to the claim itself. In reset the ready of each load port is held
low by stv_req, outside the pipe. The hold and valid flops drive the whole
pipe, so the ports that follow them (the two readies, the early bank valid,
the miss valid, the pending correction and the T+2 forwarding query) are
driven by copies of those flops or by flops of their own.

The interlock check that stops the bank read of T+1 is made on the line
looked up in T and registered, so the lock compare stays off the bank port.
A load whose line is locked in T or in T+1 replays. A line locked only from
T+1 is still read, and stv_req flags that read to stv_data from a flop in
T+2 (``ld_bank_drop``). stv_data then drops its error event and its
corrected-word write-back, because the load replays and reads the word again.

3.2 Store pipe and store data buffer
------------------------------------

The store pipe has its own tag copy and runs S0 (tag read), S1 (compare,
hazards and conflicts) and S2 (perform or park). The abort requests of S2
leave a register in the next cycle. Each store queue keeps its oldest store
in entry 0 and shifts its entries on a pop, so the forwarding view that the
load pipes search is read from flops. A thread whose store in S2 could park
issues nothing into S0 in that cycle, which is judged from the S2 flops
alone so that the next lookup does not wait for the S2 outcome. A performed store enters the
8-entry store data buffer, which issues at most one bank read and one bank
write per cycle, preferring banks away from the T+1 loads of the cycle in
which the choice is made. A full-word store writes without a read. A partial
store reads its word, and a two-stage merge corrects, merges and re-encodes
it. Stores to one word combine in the buffer. The read and the write are chosen one cycle ahead and leave the
buffer from flops. Each choice is formed both as if the current request is
granted and as if it is refused, and the grant only selects one of the two.
Every entry keeps the check bits of its word, computed as the word enters the
entry, so the write data is a select of entry flops.
Any whole-line read (clean copy, eviction, snoop data, move to the victim
buffer) first waits until no buffer entry matches the line, except the
copy-waiting entries described below, and matching entries drain ahead of
others. A way with a pending entry is never a victim,
and neither is a way whose line the copy engine holds (section 3.4).
The scheduler grants the buffer's read and write without regard to the loads
of the cycle. When a load takes the bank, stv_data posts the access and
performs it in the next cycle on the same bank, which it takes from the loads,
so a load hit on it replays. A written entry is released in the cycle after
its grant, which covers a posted write, and a store that combines into it in
either cycle keeps it for a second write. A posted read returns its word one
cycle later, with the data unit's valid flag, and the next read is refused in
that cycle. A request that the scheduler refuses is held until it is granted.
Corrected-word write-backs and scrub reads that are refused 8 times in a row
take their bank from the loads for one cycle. The scheduler arbitrates the other requesters as if the
loads were absent, in an order that depends only on flops, and then removes
the banks that the loads hold, so a load request only selects the row at a
bank port.
A store that needs a clean copy is performed in S2 as a copy-waiting entry.
Its SET_WRITE sets W as for any tracked store, and its request waits in a
two-entry queue until the copy engine of the MSHR unit takes it. The
copy-pending mark is that queue and the store pipe's record of the copy under
way, each entry with its set, way and thread, so the line state word gains no
bit. S2 compares its line with all three, which also covers the store one
cycle behind, and a later tracked store of the owner to the line enters as
copy-waiting too. The owner's tracked stores pass the copy engine's interlock
on the line, because the engine changes no line state of a copy that keeps
waiting stores. A store that needs a copy while the queue is full parks until
a copy ends.

The buffer keeps a waiting flag per entry. A waiting entry is not eligible for
a write and combines only with waiting entries, and the slot it publishes
carries the flag, so the whole-line drain skips it while the victim choice
still counts its way as held. The copy engine samples whether the copy still
has waiting stores as it takes its writeback entry. If so, it sends no CLEAN
update, the line stays dirty, and one cycle after the engine's last step the
store pipe names the set and way to the buffer, which clears the flag of
every entry of the line, including one pushed in that cycle. Otherwise the
engine sends CLEAN as before. The copy engine's ready and CLEAN leave flops,
so a request is taken no earlier than its second cycle, and a CLEAN offered
in a cycle in which an install update holds the port is offered again. The
store pipe gives ``stv_txs`` the three records while they are live, and a
rollback leaves the valid and dirty bits of those lines in the flops, which
the lookups read. A rollback of the owner cancels a waiting request and drops
the waiting entries with the other tracked entries of the thread. A snoop
interlock on the line holds the request back without cancelling it.

A rollback drops the tracked entries of its thread in its own cycle, but a
bank write that leaves the buffer's flops in that cycle is still performed,
one cycle later if it is posted. This is harmless because the line is
invalid for every reader from the next edge and its way is still held for a
victim request taken in the rollback cycle. Only a later request can choose
the way, its answer comes after the write has been performed, and the
install then writes the whole line. The lines that a rollback keeps valid
get no such write (a copy-pending line keeps its record only up to the
release of its waiting entries, a cycle before they can be issued) or leave
poisoned (a line marked for a parity error).

A store parked on an interlock or an escalation hold is judged again in every
cycle from the locks and the thread state, and it is woken by the first cycle
in which neither covers the head of its queue. It no longer listens to MSHR
wakes.

3.3 Snoop pipe
--------------

The snoop pipe takes one snoop per cycle from the 4-entry queue and returns a
credit as each one leaves. The stages are given in the following table.

=======  =========================================================================================
Stage    Work
=======  =========================================================================================
P0       snoop tag copy and state words read
P1       compare, state words, victim buffer, writeback buffer, both signatures, in-flight loads (T+1, T+2) and stores (S1, S2), conflict decision, abort request, interlock placed
Plan     waits for stv_abt to resolve any abort it asked for and for older snoops of the line to respond, looks the line up again, records the data source, way and state update
Answer   in queue order, downgrades or invalidates, reads the data after the store buffer drains, sends SRSP and WDAT
=======  =========================================================================================

The first lookup never stalls, so the conflict decision is at most 6 cycles
after the snoop is accepted (3 snoops ahead of it, then P0 and P1). A tag
error in the first lookup, from a parity error in the snoop tag copy or a read
taken by a repair, leaves the decision to the plan lookup, which follows the
repair. The next snoop is planned while the previous one answers, and RETRY
and answers without data leave straight from the plan stage. Each snoop uses
the snoop tag copy twice, so the pipe sustains one snoop every two cycles. The interlock holds the line
from P1 until the response, and its set from the plan stage until the response.

Both lookups leave flops. The first lookup goes in the cycle after the snoop
is pushed, and a plan lookup is chosen one cycle ahead in a cycle without a
push, while no abort is pending or being asked for and no MSHR lock covers
the line. The answer of the plan lookup is discarded when an MSHR lock of the
line was up in the lookup cycle (from a register) or in the answer cycle.
While a plan lookup answers, the next snoop can already be chosen, and its
own answer is discarded if an older snoop is still unplanned by then, so
plans stay in queue order. The state change leaves in the first cycle in
which the response is offered, and the line lock stays up until the
response is taken.

The answer ports and the abort request leave their own flops, which are
loaded from the next state of the queue and the answer, and no port loses a
cycle. The second data beat is moved into the lower half of the line buffer
when the first beat is taken.

The set locks leave flops and ``stv_mshr`` registers them, so a set lock is
raised one cycle ahead of the cycles it must cover: in the first lookup
cycle and in the plan lookup cycle. A waiting snoop yields its set lock one
cycle after an MSHR lock of the set is seen and takes it back one cycle after
the last one drops, which from the MSHR side looks like an MSHR lock held two
cycles longer.

A writeback buffer entry is superseded when its line is stored to again in the
L1. It still completes its writeback but never answers a snoop with data.
The stores that wait for a clean copy set W before the copy's entry exists,
so the store pipe names the thread of the copy under way to the writeback
buffer. A WB_KEEP_EXCL entry takes that thread as a pending writer when it
is allocated, unless the thread rolls back in that cycle, and the thread's
commit then supersedes the entry. The plan learns from the writeback buffer
whether an entry that still answers snoops holds the line, and whether any
entry of the line is in flight. A valid line outside every write set answers
with its own data whenever an entry of the line is in flight, because the
home node may still hold that entry's older data.

3.4 Misses, install and eviction
--------------------------------

A pipe presents a miss to stv_mshr for one cycle, and stv_mshr decides in that
cycle whether the miss joins an MSHR or install entry of its line, takes a new
MSHR, or is refused. The decision is registered. The pipe reads the answer from
the accept flops in the next cycle, and the entries take the placement in
that cycle. Every decision counts the placements of the previous cycle as
made, so their new MSHRs match their lines and are not free, their loads take
target room, and a swap-back among them holds the victim buffer and its lock.
A join that meets a hand-over or give-back of its line in the cycle it was
decided follows the line into its install entry or back to its MSHR. A store
joining an MSHR placed in the previous cycle does not turn its RD_SHARED into
RD_UNIQUE, because that request may already be leaving, and it is upgraded
after the install as for a sent one.

The writeback buffer and the victim buffer answer every miss search from flops
in the cycle after its address. The lines of the three miss ports are searched
in the cycle of the miss, straight from the miss flops of the pipes, so the
answer for the first new MSHR arrives in the cycle after the decision.
stv_mshr adds to it the line that it offers to the writeback buffer in that
cycle, the line that it inserts committed into the victim buffer, and the
speculative entries whose owner commits in that cycle, which the victim buffer
reports per owner. An entry that leaves between the search and the answer
still counts, which only makes the miss wait. An MSHR whose line was found, or
that was placed for a miss other than the first of its cycle, waits. An MSHR
whose search finds nothing enters the REQ register of stv_mshr at once when no
older request waits, and its REQ leaves that register two cycles after the
miss. stv_fab takes it into its MSHR holding register in that cycle when the
register is empty, and the REQ competes for the channel at once, so the
holding register adds no cycle to a miss. A waiting MSHR is searched again in
a cycle without a new MSHR, or after a new one took the search from it, in
rotating order. Its line is searched in the cycle before its turn, from a flop
loaded one cycle earlier, and the answer is taken in the turn. Its request
waits for the writeback's RSP_COMP. The poll takes the search in at least
every other cycle and visits the waiting MSHRs in turn, so every waiting MSHR
is searched at least once in every 2 × Mshrs cycles, however long the other
writebacks stay open. The search finds a line gone three cycles after the
RSP_COMP of its writeback reaches the L1, and the REQ leaves stv_mshr two
cycles after that search when no older request waits. The REQ of a waiting
miss therefore leaves no later than 2 × Mshrs + 4 cycles (36 at the default
configuration) after its writeback's RSP_COMP. The line moves to the 2-line
install buffer when the last data beat lands. The MSHR file hands the record
over from its flops, except the line and targets of an MSHR whose last beat
lands in that cycle, and the top of stv_mshr adds to it the line drops and
rollbacks of the hand-over cycle. The swap-back read leaves flops with its
owner, and the victim buffer withdraws it in a cycle that rolls that owner
back. The MSHR of a fill stays busy until its install has a victim way, so an
install refused a way can hand the line back to it while another line waits
for the buffer. An MSHR whose fabric id still rests after a resend is not
allocated, and a miss takes another free MSHR instead. Data beats and
swap-back lines are written into the fill buffer one cycle after they arrive,
from enable and slot flops that each of its 12 macro tiles holds for itself,
and the install reads a slot no earlier than two cycles after it takes the
line. Each install buffer entry has its own install sequence, so two installs
overlap. They share the victim, line read, line write and state update ports,
oldest first, and never work in one set at the same time. An install takes the
victim way from stv_tag, moves the victim out, writes the line into its 8
banks in free bank cycles (taking from the loads, after 8 cycles, the banks it
still lacks), writes the tag into all four copies and sets R or W for the
current undoomed transaction of each tracked target. A swap-back is installed
dirty and exclusive through the dirty field of the line-state update, whether
or not its owner has committed, because memory lacks its data and the vote of
section 3.6 would drop a clean exclusive word after one upset. COMP_ACK
follows, and the load targets are issued again through their pipes. The abort
requests of the miss unit (an ECC error in a victim read out for an install, a
second fabric timeout of a tracked miss) leave a register one cycle after the
error. The install's writes and updates do not depend on the pipes' decisions
of the same cycle. Its line-state update, eviction, signature insert and
victim buffer insert leave flops. They are chosen one cycle ahead from the
snoop set locks that cover the cycle they leave in and from the flashes of the
choice cycle, and a flash in the cycle they leave in is applied by stv_txs,
stv_sig and the victim buffer as for any update of that cycle. An install
whose line write finishes is chosen in that cycle, so its update leaves in its
first cycle of I_COMMIT. An UPGRADE whose line another port invalidates in the
same cycle is still sent, and stv_txs lets the invalidate win. An UPGRADE starts
without regard to the snoop set locks, and its line lock rises in the next
cycle. No snoop of its line can be in the L1 then, because the home node
answers the UPGRADE only after the L1 has answered every earlier snoop of the
line and sends none between the GRANT_E and the COMP_ACK (rule 1 of section
7.5 of the interface specification). A snoop of another line of the set keeps
its plan, because the update changes only the exclusive bit of the upgraded
way.

Victims are chosen in this order: an invalid way, a way without R or W (by
PLRU), a way with R only, and last a W way. A way with store data waiting and
a way held by the copy engine (the copy under way and the oldest waiting
request) are never chosen. stv_mshr_install_seq marks the copy engine's ways
in its victim request, from flops that hold the copy ways and snoop set locks
of the previous cycle for the set of each context, and stv_tag registers them
with the store data buffer
ways when the request is taken, so the answer path does not grow. The way is
chosen in the cycle after the request is taken, from the tag copy, the state
words and the updates and flashes of that cycle, and the answer leaves flops
in the cycle after that. Every way's state word and tag are registered with
the choice, and the chosen way selects the answer behind the flops, so the
late way choice ends at the three way flops and the answer valid. stv_tag
takes no other victim request while one is being chosen. When every way of the
set is held, stv_tag gives no answer and the install asks again. The victim
ready leaves flops, so a request taken in the cycle of a snoop lookup, which
has the snoop tag copy first, also gets no answer and is asked again. A valid
line that fails parity in the snoop tag copy is left out of the choice like a
held way, and the read starts a repair, which rewrites the entry from a
passing copy or invalidates the line. The check takes the state words as read,
ahead of the updates of the choice cycle, so the parity tree stays off the
late way choice. When no way is left, or a forced request (the state-word
flush, which names its way) names that line, there is no answer and the
install asks again. A copy request that arrives after the victim request was
taken is still caught on the answer, where every copy request and the copy
under way are compared with the chosen way. A store performed as copy-waiting
in the cycle of the answer shows its request only in the next cycle, so the
install compares them again while the locked line settles, and on a match it
drops the lock and asks for a victim again. A clean victim is dropped, a dirty
one goes to the writeback buffer (WB_KEEP_SHARED if it has R), a victim with R
is inserted into the signatures, and a W victim moves to the victim buffer.
The victim buffer insert is offered from a flop, because its ready comes from
stv_sig in the same cycle, and the install update that replaces the line
leaves in the cycle after the insert is taken, or later under a snoop set
lock. The line keeps its lock over that time, so no pipe, snoop or drain of
the victim buffer acts on it while both hold it, and a flash of that time
acts on both copies alike. An offered insert that a flash meets before it is
taken is withdrawn, and the install decides again from the victim as the
flash left it. A victim that the victim buffer has taken is never written
back. A valid victim with the error
mark is read out and leaves as the poisoned WB_FULL, never to the victim
buffer. A line invalidated for an uncorrectable data error is inserted into
the signatures of the threads with R on it by stv_txs. That insert leaves a
flop in the cycle after the invalidation, and a signature test answered in
that cycle matches it by address, so the reader is found as if the insert had
already been made. stv_sig holds every insert in a register for one cycle
before it writes the signature and its parity. No insert is sent for a thread
that is doomed or outside a transaction in the cycle of the invalidation or
eviction. stv_abt shows a thread so from the cycle of its flash, and stv_sig
drops the insert of a thread whose flash comes while the insert is held, so no
insert reaches a signature after the flash that ended its transaction. A store
or snoop test answered in that cycle also compares the hash positions of the
held insert, so a line counts as inserted from the cycle after its insert
arrives.

The victim buffer answers from flops. A read (swap-back or snoop) is compared
with the entries as they will be after the edge of its first cycle, and the
ready of the next cycle takes it, the snoop read first. The insert ready is
high when an entry is free after the edge and no read is answered in the
next cycle, so a read never waits for an insert. The drain valid leaves a
flop, and the line lock, a read of the drained entry and a load or store
lookup that hits it each hold the drain back from the next cycle. A lookup
hit also holds it for three more cycles, so a swap-back taken from that
lookup has raised its lock before the drain can hand the line over.

A swap-back is asked only for a speculative entry of the access's own
thread, so its entry can drain before the lock rises only when the owner
commits between the lookup and the lock. Only a load that the core presents
behind an unanswered TXEND can meet that commit. Counting from the cycle of
the lookup answer (A), the commit takes effect in A at the earliest, the
drain reads the entry from A+1 and offers the line in A+4, and the
writeback buffer takes it in A+5 at the earliest, if the locks of A+4 still
let the drain valid stay up. The miss is taken in A+1 and the lock rises in
A+2, so the drain is held back and the read finds the entry. The miss may
be taken up to two cycles later without harm, but not three, because the
read of an entry that has left is never answered.

The writeback buffer judges an allocation in the cycle it is offered,
against its entries, the line allocated in that cycle and the entries that
free at its edge, and gives the ready of the next cycle from flops. The free
entry, or for a mark offer the entry it takes over, is chosen in the judging
cycle, and a mark offer poisons the beats of that entry from the judging
cycle on. The REQ to stv_fab leaves a flop and is held until taken, and a
line taken in a cycle with no other REQ waiting goes straight into that
flop. A WB_KEEP_EXCL in the flop is withdrawn over the rollback wait, in the
rollback cycle by a mask on the valid and from the next cycle by clearing
the flop. A WB_KEEP_EXCL already in the holding register of stv_fab is not
granted over the same wait, which stv_fab counts from its own flop after the
rollback cycle.

3.5 Commit and abort
--------------------

stv_abt performs at most one flash per thread per cycle. A commit waits for
the thread's store queue and store data buffer entries to drain, then clears
R, W and the signature of the thread and marks its victim buffer entries
committed. An abort clears valid on every W line of the thread in the same
cycle, and a flash checks the state-word parity of every line it clears.
Abort requests carry the sequence number of their transaction, and requests
for an ended transaction are dropped. The end flag of a thread
(``thread_end_o``) is high in a cycle in which its transaction aborts or
closes, one cycle before the thread state shows it.

stv_txs checks the parity of every state word as it is written and registers
the result, so its TXS_PARITY request and its parity error flag leave flops
in the cycle in which the failing word is first held. In that cycle stv_abt
turns a commit flash into a rollback and answers the TXEND with ABORTED. The
check of the stored words one cycle later repeats the request, which reaches
a transaction that began in between and an upset that struck a state flop.

3.6 State word reads
--------------------

Each lookup port reads the state words of its lookup set in the tag read cycle
(T, S0 or P0) and registers them with the parity result of the set. The words
are read from the next-state planes, which already hold the updates, tag
kills, flashes and injected flips of that cycle, so the registers hold the
words of the state flops in the compare cycle and the words leave
``stv_txs`` from flops. The 1,024-line read multiplexer stays in the read
cycle. A port without a new lookup reads the set of its previous one. The
registered read is placed in ``stv_txs_lookup``, which ``stv_txs``
instantiates once for all four ports. The victim and scrub reads use a
second instance in the same way.
stv_tag gives the victim set a cycle before the answer (the request set, or
the repair set in the read cycle of a repair), and the scrubber holds its line
for a cycle before it first reads the word. A line whose tag fails parity in
every copy is killed from stv_tag flops in the cycle after the repair check.
An install of that line in the kill cycle wins over the kill, and a victim
choice in the kill cycle applies the kill to its state words. A word that
fails parity shows the vote of its valid, dirty and exclusive bits as its
valid bit to every read, the flush and the next-state logic, and the next edge
stores it so, with the dirty and exclusive bits cleared when the vote is
invalid. The reads also show the error mark of a word written failing in the
first cycle in which the flops hold it, so a victim chosen then leaves
poisoned. A SET_WRITE keeps its line valid, because the store hit it before
the upset, and the exclusive bit of an UPGRADE is set only on a line that
stays valid, which also makes an UPGRADE lose to an invalidate of its cycle.
The reads take the parity check and the vote of each word as it is written,
which covers an odd injected flip. An upset that strikes a flop after the
read is not in the registered word, so the lookups and the victim and scrub
reads see such an upset one cycle late, as the check of the stored words
does (section 3.5). The error flush request is searched on the words that the
flops hold, with their vote and error mark, so no input of the cycle reaches
the search. The registered request takes the lower of the line named and the
lowest other marked line, and leaves out either one that an install, an
invalidation, a tag kill or an injection reaches in that cycle, because only
these clear the mark of a marked line. A mark is therefore named from the
cycle after the flops first show it, and the request does not lapse when the
named line is flushed while another marked line waits.
The constrained-line count of section 5.6 of the interface specification adds
the lines of each cycle one edge later, and the access that would pass the
limit is found by comparing its new lines with the room left after the
registered count.

4 Arrays
========

The arrays and their ASAP7 implementation are given in the following table.
Arrays of 4,096 bits or less are flops inside the wrappers, and the larger
ones are tiled from the ASAP7 fakeram and fakeregfile macros.

===============================  ==========================  ================  ==================================================  ======
Array                            Size                        Wrapper           ASAP7 tiling                                        Macros
===============================  ==========================  ================  ==================================================  ======
Tag, 4 copies                    128 x (8 x 33) bits each    stv_ram_1r1w      5 fakeregfile_128x64 per copy, masked way write     20
Data, 16 banks                   512 x 72 bits each          stv_ram_1rw       2 fakeram_256x64 and 1 fakeram_512x8 per bank       48
Victim buffer data               32 x 576 bits               stv_ram_1rw       13 fakeram_32x46                                    13
Writeback buffer data            16 x 576 bits               stv_ram_1r1w      13 fakeregfile_32x46                                13
MSHR fill and install buffers    18 x 512 bits               stv_ram_1r1w      12 fakeregfile_32x46                                12
Line state                       1,024 x 9 bits              flops             none                                                0
PLRU                             128 x 7 bits                flops             none                                                0
Signatures                       2 x 1,024 bits and parity   flops             none                                                0
Buffer tags and queues           small                       flops                        none                                                0
===============================  ==========================  ================  ==================================================  ======

The tag way entry holds the 31-bit tag and its parity bit. The line state word
holds valid, dirty, exclusive, the error mark, R0, R1, W0, W1 and parity. A
line's MESI state is decoded from the valid, exclusive and dirty flops, and
reset clears the flops, so the SRAMs need no initialisation sweep. The data
words of the victim buffer, writeback buffer and store data buffer are stored
with their check bits.

Each tag copy compares the macro word itself, ahead of the hold register and
the write bypass, which select finished per-way results only. A way matches
when its tag equals the lookup tag and its parity bit equals the parity of the
lookup tag, which is registered with the tag, so the hit, the way and the
state never wait for the parity tree of the entry. Only the tag error waits
for it, and there the parity of each way read from the macro is gated by its
valid bit and joins one final OR. The results of a held word and of a
forwarded write are formed a cycle ahead and registered. The copy wrapper is
built without its own hold for this (``HoldRead`` off), and the copy keeps
the last word read instead.

5 Flow control
==============

The queues and credit pools are given in the following table.

===========================  ======  ==============================================================
Resource                     Depth   Full behaviour
===========================  ======  ==============================================================
Store queue                  4/thr   ``st_req_ready_o[t]`` low
Store data buffer            8       stores stay in the store queue
MSHRs                        16      loads replay, stores stay parked
MSHR targets                 4       loads replay
Install buffer               2       fills wait in their MSHR buffer
Writeback buffer             16      evictions, copies and installs wait
Victim buffer                32      eviction waits for a drain, or the owner aborts with CAPACITY
Snoop queue                  4       cannot overflow, the fabric holds one credit per entry
REQ, WDAT, SRSP credits      16      the channel waits for a credit
REQ holding registers        1/src   the source's ready is low until its request is granted, and a writeback REQ always passes the register
===========================  ======  ==============================================================

6 Budgets
=========

The budgets behind the measured targets are given in the following table.

============================================  ================================================================================================
Target                                        Budget
============================================  ================================================================================================
1.9 loads and 1 store per cycle on hits       16 banks give 1.94 loads per cycle on a uniform stream, and the store buffer, copies, scrub and installs use free banks unless starved for 8 cycles
Clean copies in that stream                   a copy holds a writeback entry for about one round trip, so 16 entries sustain one copy per 8 cycles
Abort note within 12 cycles of snoop accept   6 cycles to the decision, 1 to stv_abt, 1 to the registered notification, independent of the write-set size
8 B per cycle at 128-cycle fabric latency     16 lines of 64 B per 128 cycles leaves no cycle for the second beat or the MSHR's own 2 cycles (allocation and send), so 16 MSHRs give at most 7.82 B per cycle
Escalated transaction commits in 5 attempts   token after 4 aborts, RETRY window of 2,048 cycles from the first conflict (about 15 serial misses)
3-cycle hit at 425 MHz                        one SRAM access per stage, only the syndrome flag on the T+2 path, correction in T+3
============================================  ================================================================================================

The full-size block is estimated at about 25,000 flops and has 106 macros,
well past 40,000 cells, so ``make synth`` times the full size and ``make pnr`` lays out the
layout configuration from the same configuration struct and SDC.

6.1 Timing budgets between units
--------------------------------

The timing budgets of the units compose. A signal that one unit sends to
another leaves a flop or an SRAM macro through at most 30% of the period of
logic, and the receiving unit's path from that input to a flop takes at most
the remaining 70%. No path runs combinationally from an input of a unit to
one of its outputs unless the table below names it with its budget. The
ports of ``stv_top`` keep the 30% input and output delay of the fabric and
the core.

Each unit is synthesized and timed alone at the default configuration with
these delays by ``make synth-budget-NAME``. The constraints give the unit's
outputs to other units a 70% output delay and its inputs a 30% input delay,
and ``syn/budgets.tcl`` holds the signals with another split. A unit passes
when its setup slack after the pre-placement buffering is not negative at WC
and BC. A submodule timed this way gets the inter-unit budget on every port,
which is stricter than its unit's own rule for ports that stay inside the
unit.

A retimed signal keeps its meaning for every reader. A conflict check, a
victim choice or a count that reads a value that is now registered one cycle
later also checks the value in that register. A corrected-word write-back,
from a load or from the scrubber, is cancelled when any other write reaches
its bank row between its read and its own write.

The signals with a split other than 30/70 are given in the following table,
with the external delay that each side is timed with. The first five are the
steps of the 3-cycle load hit, which crosses units in every cycle. The load pipe
submodule ``stv_req_load_pipe`` is timed with the same splits on its matching
ports, and so is ``stv_req_sdb`` on its grant inputs. The four forwarding
rows join two submodules of ``stv_req`` and only apply when those submodules
are timed alone. The last five rows join the submodules of ``stv_data`` in
the same way. ``stv_data_sched`` and ``stv_data_fix`` also take the splits
of ``stv_data`` on the ports that it wires straight to its load and store
data buffer ports.

.. list-table::
   :header-rows: 1
   :widths: 24 26 8 8 34

   * - Sender port
     - Receiver port
     - Sender
     - Receiver
     - Reason
   * - ``stv_req`` ``lookup_valid_o``, ``lookup_req_o``
     - ``stv_tag`` and ``stv_sig`` ``lookup_valid_i``, ``lookup_req_i``
     - 50%
     - 50%
     - A load accepted in T reads the tag copy in T, so the core request
       reaches the macro address through the T-stage select without a flop.
   * - ``stv_tag`` ``lookup_rsp_o``
     - ``stv_req``, ``stv_mshr`` and ``stv_snp`` ``lookup_rsp_i``
     - 60%
     - 40%
     - The hit and way come from the tag macro read and compare in T+1 and
       select the bank row in the same cycle.
   * - ``stv_req`` ``ld_bank_valid_o``, ``ld_row_o``, ``ld_dirty_o``
     - ``stv_data`` ``ld_bank_valid_i``, ``ld_row_i``, ``ld_dirty_i``
     - 50%
     - 50%
     - The row holds the hit way and is registered by the data macros at the
       end of T+1.
   * - ``stv_data`` ``ld_code_o``
     - ``stv_req`` ``ld_code_i``
     - 50%
     - 50%
     - The raw word leaves the bank macro in T+2 through the bank select and
       is aligned into the response flop.
   * - ``stv_data`` ``ld_syndrome_nz_o``
     - ``stv_req`` ``ld_syndrome_nz_i``
     - 35%
     - 65%
     - The syndrome flag of the T+2 word needs the check-bit tree after the
       macro, and it only sets the hold that cancels the T+3 response.
   * - ``stv_data`` ``sdb_rd_grant_o``, ``sdb_wr_grant_o``
     - ``stv_req`` ``sdb_rd_grant_i``, ``sdb_wr_grant_i``
     - 40%
     - 60%
     - The store data buffer's bank read and write leave its flops and are
       granted in the same cycle against the other requesters. The loads of
       that cycle do not reach the grant.
   * - ``stv_req_load_pipe`` ``sdb_query_o``
     - ``stv_req_sdb`` ``query_i``
     - 80%
     - 20%
     - The T+2 forwarding query leaves the S2 flops and is compared with
       every buffer entry in the same cycle.
   * - ``stv_req_sdb`` ``forward_o``
     - ``stv_req_load_pipe`` ``sdb_forward_i``
     - 50%
     - 50%
     - The forwarded bytes are merged with the T+2 bank word, which arrives
       at the same point of the cycle.
   * - ``stv_req_load_pipe`` ``sdb_early_query_o``
     - ``stv_req_sdb`` ``early_query_i``
     - 55%
     - 45%
     - The T+1 check takes its way from the tag compare of the same cycle.
   * - ``stv_req_sdb`` ``early_forward_o``
     - ``stv_req_load_pipe`` ``sdb_early_forward_i``
     - 25%
     - 75%
     - The T+1 check only flags a load for replay, from the match of that
       cycle. The load pipe's path from these flags to its T+1 line state
       update does not meet this budget.
   * - ``stv_wb`` ``snp_read_rsp_o``
     - ``stv_snp`` ``wb_read_rsp_i``
     - 45%
     - 55%
     - The line is read from the buffer macro and SECDED-decoded in the cycle
       it is sent, and the snoop unit only registers it.
   * - ``stv_abt`` ``txop_ready_o``
     - ``stv_req`` ``txop_ready_i``
     - 60%
     - 40%
     - The ready is the busy flag of the thread that ``txop_i`` names, so the
       request reaches the ready through one multiplexer. A ready taken from
       a flop alone would be low while either thread is busy, and an
       escalating TXBEGIN waiting for the token would then hold back the
       TXEND that releases it.
   * - ``stv_abt`` ``thread_end_o``
     - ``stv_req`` ``thread_end_i``
     - 30%
     - 70%
     - The end flag comes from the abort requests and the TX operation of
       the cycle through the arbitration, and the load pipes only register
       the liveness of their T+1 load, their response and their waiting misses
       with it.
   * - ``stv_txs`` ``sig_insert_valid_o``, ``sig_insert_o``
     - ``stv_sig`` ``txs_insert_valid_i``, ``txs_insert_i``
     - 90%
     - 10%
     - The insert of a line invalidated for an uncorrectable error leaves
       a flop in the cycle after the invalidation, and a signature test
       answered in that cycle compares its address with the registered
       test address.
   * - ``stv_mshr`` ``miss_accept_o``
     - ``stv_req`` ``miss_accept_i``
     - 85%
     - 15%
     - The accept leaves a flop in the cycle after the miss, and a refused
       load answers LD_REPLAY in that cycle, so the accept reaches the core's
       load response port through one gate.
   * - ``stv_txs`` ``parity_error_o``
     - ``stv_abt`` ``txs_parity_error_i``
     - 90%
     - 10%
     - A state word that fails parity turns a commit flash of the cycle in
       which the flops hold it into a rollback, so ``stv_abt`` passes it on
       to ``flash_o`` within the cycle. The signal leaves its own flop in
       ``stv_txs``.
   * - ``stv_wb`` ``fab_req_valid_o``
     - ``stv_fab`` ``wb_req_valid_i``
     - 60%
     - 40%
     - The REQ valid leaves a flop, and a rollback in its cycle masks it when
       it offers a WB_KEEP_EXCL, so that no clean copy is taken in the cycle
       that may mark its line.
   * - ``stv_tag`` ``state_set_o``
     - ``stv_txs`` ``state_set_i``
     - 35%
     - 65%
     - The set of a lookup is read from the state words in the tag read
       cycle, so the request set passes the hold multiplexer of the port
       and is registered by ``stv_txs`` after the read multiplexer.
   * - ``stv_txs`` ``state_o``, ``state_error_o``
     - ``stv_tag`` ``state_i``, ``state_error_i``
     - 80%
     - 20%
     - The words leave the flops of the registered read, and the tag compare
       needs their valid bits for the hit, the way and the PLRU touch of the
       same cycle.
   * - ``stv_tag`` ``victim_set_o``
     - ``stv_txs`` ``victim_set_i``
     - 60%
     - 40%
     - The victim set is the request set, passed through one multiplexer
       with the repair set, and ``stv_txs`` registers it after the read
       multiplexer.
   * - ``stv_data_line_rd`` and ``stv_data_line_wr`` ``banks_o``,
       ``row_o``, ``codes_o``, ``stv_data_fix`` ``wb_*_o``,
       ``stv_data_scrub`` ``rd_valid_o``, ``rd_bank_o``, ``rd_row_o``
     - ``stv_data_sched`` ``line_rd_*_i``, ``line_wr_*_i``, ``fix_*_i``,
       ``scrub_*_i``
     - 75%
     - 25%
     - The bank requests leave flops of the engines, or one gate behind
       them, and are granted against each other in the same cycle.
   * - ``stv_data_sched`` ``line_rd_grant_o``, ``line_wr_grant_o``,
       ``fix_grant_o``, ``scrub_grant_o``
     - ``stv_data_line_rd`` and ``stv_data_line_wr`` ``grant_i``,
       ``stv_data_fix`` ``wb_grant_i``, ``stv_data_scrub`` ``rd_grant_i``
     - 25%
     - 75%
     - The grants come from the requests of the same cycle, and the engines
       only register them.
   * - ``stv_data_sched`` ``bank_req_o``, ``bank_we_o``, ``bank_row_o``,
       ``bank_wdata_o``
     - ``stv_ram_1rw`` ``req_i``, ``we_i``, ``addr_i``, ``wdata_i``, and
       ``bank_we_i``, ``bank_row_i`` of ``stv_data_fix``,
       ``stv_data_line_rd`` and ``stv_data_scrub``
     - 25%
     - 75%
     - The bank ports drive the macro pins directly. The engines compare the
       written rows with their own and register the result.
   * - ``stv_data_sched`` ``sdb_read_o``, ``sdb_read_bank_o``
     - read return flops of ``stv_data``
     - 25%
     - none
     - A store data buffer read posted behind a load is released by the
       loads of the cycle, and the read return only registers it.
   * - ``stv_ram_1rw`` ``rdata_o``
     - ``stv_data_fix`` ``bank_rdata_i``
     - 75%
     - 25%
     - The word leaves the macro through the hold multiplexer, and the load
       stage selects it and checks its syndrome in the same cycle. The
       other bank readers keep the 30% input delay.
