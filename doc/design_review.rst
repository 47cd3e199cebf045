..
   ============================================================================
   design_review.rst : findings of the architecture reviews
   ============================================================================

#########################################
Silverton-HTM L1 Data Cache Design Review
#########################################

1 Plan review
=============

The architecture plan was reviewed before any design work by reviewers who had
no part in it and who received only the requirements and the plan. They
worked concrete cases through the plan, recomputed its budgets and reported
only faults that they could show with a failing case. Each fault below was
fixed in the plan before the RTL was started, and the fix is stated in the
terms of the interface specification (Silverton-HTM L1 Data Cache Interface).

The findings of the plan review are listed in the following table. The
"Covered by" column names the test or model run that exercises the failing
case. The results of those runs are given in the Measured results section of the project overview.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 34 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Thread 0's tracked store to a line is in S1 while thread 1's tracked
       load of the line is in T+1. Neither sees the other's bit, because both
       bits are written after the lookups, so the load returns the old value
       and both transactions commit. A load could also take data from the
       sibling's tracked store.
     - high
     - Lookups compare line addresses across the load, store and snoop pipes,
       and a match counts as an R or W bit already set. A load never takes
       data from a sibling's tracked store, and a load that requests a sibling
       abort returns LD_REPLAY (interface sections 5.3 and 8).
     - ``sibling_same_cycle``, ``sibling_store_hits_read_set``,
       ``sibling_load_hits_write_set`` (LD_REPLAY of a load that aborts the
       writer), ``random_alone``
   * - 2
     - A performed store still in the store data buffer is missed by a clean
       copy, a victim read-out or a snoop data read. The store is lost, or is
       later written into the row of a new line.
     - high
     - A whole-line read waits until no buffer entry matches the line, and
       matching entries drain first. A way with a pending entry is never
       chosen as a victim.
     - ``unit-core`` (drain), ``meet_store_during_copy``, ``random_alone``
   * - 3
     - A snoop finds no conflict at lookup, and a tracked load or store hits
       the line before the snoop's action invalidates it. The conflict is
       missed, or speculative data leaks.
     - high
     - The snoop lookup compares against core accesses in flight. From lookup
       to action the line is interlocked, so loads return LD_REPLAY and stores
       park.
     - ``unit-snp`` (``test_inflight``), ``meet_snoop_commit`` for a snoop
       around the commit, and the required-abort check of ``random_agents8``
   * - 4
     - A miss to a line whose writeback is still queued sends RD_SHARED. The
       home node serves it from stale memory because this cache is still the
       recorded owner.
     - high
     - A miss to a line with a writeback in flight holds its request until
       that writeback's RSP_COMP.
     - ``unit-mshr`` (``wb_wait``), ``eviction_writeback``
   * - 5
     - A fill for a tracked store arrives after its transaction aborted and
       sets W. A later plain store to the line is then invalidated by the next
       abort.
     - high
     - MSHR targets carry the transaction sequence number. An abort clears its
       thread's tracked targets, and an install sets R or W only for the
       current undoomed transaction.
     - ``unit-mshr`` (``tracked``), ``random_alone``
   * - 6
     - After a commit, a snoop takes the pre-transaction value from the clean
       copy in the writeback buffer instead of the committed line, and the
       committed store is lost.
     - high
     - The snoop answers from the newest copy: the L1 line outside every
       write set, then a committed victim buffer entry, then the writeback
       buffer. At most one writeback per line is in flight.
     - ``meet_snoop_writeback_in_flight``, ``unit-snp`` (``test_writeback``,
       ``test_superseded_writeback``), ``model_copy_superseded_snoop`` for
       case PM1 of the message model run ``data``
   * - 7
     - A poisoned word in a clean line decodes as uncorrectable, so the line
       is invalidated and refetched with the same poison without end.
     - high
     - Poison has its own decode result (syndrome 0xFF). It returns LD_POISON
       in every line state and is never refetched, logged again or scrubbed.
     - ``poison_fill``
   * - 8
     - A slow answer to a request that timed out and was resent is dropped as
       late. The token is then never released, or a line stays busy at the
       home node. A duplicate TOKEN_REL frees another agent's token.
     - high
     - The first answer of either generation is taken. The home node never
       acts twice on a resend and ignores a TOKEN_REL from an agent that does
       not hold the token. TOKEN_ACQ has no timer.
     - ``fabric_timeout_resend``, ``fabric_timeout_fatal``,
       ``model_token_release_resend`` (a second TOKEN_REL), ``unit-mshr``
       (``resend``, ``timeout``), message model run ``timeout``
   * - 9
     - A reset in mid-traffic reuses transaction ids while old answers are in
       flight, abandons half-sent writebacks and pending snoops, and keeps the
       token.
     - high
     - ``fab_reset_o`` tells the home node, which cancels, discards,
       completes and releases, and returns credits only afterwards.
     - ``reset_mid_traffic``, ``reset_first_cycle_access``, message model run ``reset``
   * - 10
     - The RETRY window opened only with the first RETRY, so a sibling
       conflict aborted the token holder. A store parked by a hold had no
       event to replay it.
     - high
     - The window opens at the first conflict from a snoop or the sibling.
       Held stores are replayed when the window closes or the transaction
       ends.
     - ``escalation_sibling_held``, ``escalation_retry_window``, message model run ``escalation``
   * - 11
     - Every first store to a line left dirty by the previous transaction
       needs a clean copy. If copies held an MSHR for a round trip, stores
       would be limited to about one per 8 cycles.
     - high
     - Copies use writeback buffer entries, not MSHRs. The throughput run
       states its stores per copied line and reports copies per store. The
       copy itself is required.
     - ``perf_hit_throughput``
   * - 12
     - Bank select, full SECDED correction, alignment and forwarding in T+2
       do not fit the 2.35 ns cycle together with the SRAM access.
     - high
     - Only the syndrome's non-zero flag is on the T+2 path. A corrected word
       returns in T+4 and the pipe holds for one cycle.
     - ``inject_single_bit`` and ``unit-core`` (single-bit errors) for the
       behaviour, and ``make synth`` for the timing. In the current run the
       load pipes meet the period after buffering, and the worst path of the
       data array ends at the correction write-back, not on the T+2 path.
   * - 13
     - An escalated attempt with 20 serial misses after its first conflict
       outlives the 2,048-cycle window and aborts a fifth time.
     - medium
     - The window opens at the first conflict and covers about 15 serial
       misses. The bound is stated in the specification, and the progress
       run uses the required workload of one hammered line.
     - ``progress_one_line``
   * - 14
     - An MSHR lives 131 cycles (send, latency, second beat, install), which
       gives 7.8 B per cycle instead of 8.
     - medium
     - The request is sent in the allocation cycle, the MSHR is freed at the
       last beat, and a two-line install buffer takes the line.
     - ``perf_miss_bandwidth`` (a listed known failure),
       ``perf_install_rate``
   * - 15
     - A partial store needs a bank read and a bank write, but the store data
       buffer had one bank slot per cycle, so stores were limited to about
       0.57 per cycle.
     - medium
     - The buffer gets one read and one write per cycle on free banks, its own
       decoder and encoder, and combines stores to the same word.
     - ``perf_hit_throughput``

2 Second review
===============

The plan with its first fixes was reviewed a second time, working through
operations that meet on one line, errors in mid-operation and the home node's
rules. The cases found are listed in the following table with their fixes.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 34 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A clean copy checks the store data buffer, finds no entry for the
       line, and a store to the line is performed before the copy is read
       out. The copy then carries data that memory treats as clean, or an
       eviction reads the line and the store lands in the row of the next
       line.
     - high
     - For every clean copy and eviction the line is interlocked from before
       the buffer drain check until its flops change. Stores to it park,
       loads return LD_REPLAY, and lookups already in flight finish first.
     - ``unit-core`` (drain), ``random_alone``, ``meet_store_during_copy``,
       ``meet_partial_store_during_copy``, ``meet_victim_tracked_load``,
       pipeline model run ``pipeline`` (case PP5). The directed tests of PP5
       still pass with the copy settle cycle removed, because the drain check
       guards the same hazard.
   * - 2
     - An agent holding a read-set line answers SNP_SHARED with ACK, and the
       home node drops it from the sharers. A later RD_UNIQUE by another
       agent sends it no SNP_INV, so its read-set conflict is missed.
     - high
     - An agent that answers SNP_SHARED stays recorded as a sharer whatever
       its answer, and the requester gets GRANT_S. Only SNP_INV, WB_FULL or a
       reset of the agent removes it.
     - message model run ``case_a_without_rule`` (counterexample without the rule) and ``data``
   * - 3
     - A load corrects a single-bit error and queues the corrected word for
       write-back. A store writes the word first, or the way is reallocated,
       and the write-back then overwrites the newer data.
     - high
     - A correction or scrub write-back is cancelled if its word was written,
       or its way reallocated, since the read.
     - ``meet_correction_store``
   * - 4
     - A particle flips a W bit. An abort then invalidates a committed dirty
       line that was never speculative, or keeps a speculative line whose W
       bit was lost, and the pre-transaction image is broken.
     - high
     - A flash invalidate checks the state-word parity of every line it
       clears. A line that fails keeps its valid bit with a sticky error mark,
       both threads abort with TXS_PARITY, and the line is later written back
       poisoned.
     - ``inject_state_parity``, ``inject_state_parity_abort``
   * - 5
     - The L1 writes back a line that the home node is busy on while it waits
       for the L1's snoop answer. If the home node holds the writeback until
       the line is free, and the L1's next miss to the line waits for that
       writeback's RSP_COMP, neither side can proceed. If it applies the
       writeback after the snoop data, older data replaces newer.
     - medium
     - The home node accepts a writeback to a busy line and returns RSP_COMP
       at once. It keeps the data until the snoop answers, and newer snoop
       data replaces it.
     - message model runs ``case_b_without_rule`` (deadlock without the rule) and ``writeback``, ``meet_snoop_writeback_in_flight``
   * - 6
     - A WB_FULL times out and is resent after the home node had already
       applied it. The home node applies the resend again after another agent
       has written the line, and memory goes back to older data.
     - high
     - A resend is never acted on twice. The home node keeps each id's last
       answer until the id carries a new request, repeats that answer to a
       resend without acting, and drops a resend whose original it is still
       processing.
     - message model run ``case_c_without_rule``, ``fabric_timeout_resend``

3 Findings in the RTL
=====================

The following faults were found after the first landing, by reading the RTL
against the specification and by new directed tests. Each was shown with a
failing case before it was fixed.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 34 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The owner commits while its MSHR waits to read its own victim-buffer
       entry back. The entry becomes committed and drains, the read finds
       nothing, and the MSHR waits forever.
     - high
     - The victim buffer never drains an entry whose line is named by an
       MSHR lock. A swap-back read cancels a drain in progress.
     - ``unit-snp`` (``test_swap_back_drain``)
   * - 2
     - A load misses on a line held as a committed victim-buffer entry that
       has not drained. Only the writeback buffer is searched, so the fill
       brings the older memory data.
     - high
     - Committed victim-buffer entries answer the MSHR's writeback search,
       so the miss waits for the entry's writeback.
     - ``vb_committed_miss``, ``unit-snp`` (``test_vb_search``)
   * - 3
     - A clean line with R bits is invalidated for an uncorrectable error.
       Its R bits are lost, and a later SNP_INV of the line misses the
       conflict with the reading transaction.
     - high
     - The line-state array inserts the line into the signatures of the
       threads with R on it, in the cycle it clears the line.
     - ``txs_invalidate``, ``unit-txs-abt`` (invalidate insert)
   * - 4
     - The scrubber invalidates a line or rewrites a word while a load,
       store or snoop on that line is in flight.
     - medium
     - The scrubber reads the line's tag and locks the line before it acts.
       Stores park, loads return LD_REPLAY and snoop actions wait.
     - ``scrub_invalidate_load_replay``, ``scrub_invalidate_store_parks``
   * - 5
     - Two loads per cycle on the banks of a whole-line read keep it from
       its banks, so a snoop's data read never finishes.
     - medium
     - A whole-line read still short of words 8 cycles after its first bank
       request takes those banks, and the loads on them return LD_REPLAY.
     - ``line_read_bank_steal``
   * - 6
     - An UPGRADE is answered RSP_COMP by a faulty or stale answer, and the
       MSHR takes it as the grant.
     - medium
     - Only RSP_GRANT_E grants an UPGRADE. An answer that the request does
       not expect is dropped, so the request times out.
     - ``unit-mshr`` (``id_rest``, which offers RSP_COMP to an UPGRADE)
   * - 7
     - Under streaming misses the install path moved ready lines lowest MSHR
       first, and MSHR 15 starved until the home node reported its missing
       COMP_ACK.
     - high
     - Ready lines move from a rotating start.
     - ``perf_miss_bandwidth`` (a listed known failure), ``perf_install_rate``
   * - 8
     - A store's UPGRADE is outstanding when its clean shared line is
       invalidated for an uncorrectable error, and a shared fill reuses the
       way. The dataless RSP_GRANT_E then makes the new line exclusive, and a
       store to it is performed without a request.
     - high
     - An invalidate of the line on any update port marks the UPGRADE lost.
       A lost UPGRADE completes with COMP_ACK, changes no line, and the
       parked store misses again.
     - ``upgrade_lost_invalidated``, ``review_upgrade_after_ue_invalidate``,
       ``review_upgrade_after_scrub_invalidate``
   * - 9
     - A write-set line comes back from the victim buffer. In the cycle its
       MSHR waits in M_READY, neither the MSHR's swap-back lock nor the
       install entry's lock is up, and a snoop planned in that cycle finds
       the line nowhere and misses the conflict.
     - high
     - The swap-back lock stays up until the install buffer takes the line.
     - ``review_swap_back_snoop``
   * - 10
     - An upset sets an R bit of a thread outside a transaction. The flush
       of the line inserts it into that thread's signature, and the thread's
       next transaction aborts on a snoop of a line it never read.
     - low
     - Only the R bits of threads in a transaction are inserted, on an
       eviction, a flush or an invalidate for a data error.
     - ``review_state_upset_idle_reader``
   * - 11
     - Full-size synthesis times a path from the line-state read through the
       tag lookup, the pipes, MSHR allocation and the writeback-buffer match
       to ``fab_req_o``, because a new miss sent its request in its
       allocation cycle.
     - high
     - A new MSHR is written in its allocation cycle and sends its request
       from its own flops one cycle later at the earliest. The search over
       the writeback buffer and the committed victim-buffer entries still
       runs in the allocation cycle.
     - ``make synth``, in which no path ends at ``fab_req_o`` and the worst
       path into ``u_fab`` has positive slack, and ``unit-mshr``,
       ``formal-mshr``, ``miss_fill`` and ``perf_miss_bandwidth`` (a listed
       known failure) for the behaviour
   * - 12
     - The write enable, address and mask of the fill buffer's 12 macros
       were decoded from the RDAT input in the cycle of the beat.
     - high
     - Beats and swap-back lines are written one cycle after they arrive,
       from flops. An assertion checks that the install never reads a slot
       in the cycle its write is still pending.
     - ``make synth``, in which the worst path into the MSHR unit ends at
       the install sequencer, not at the fill-buffer macros, and
       ``unit-mshr`` (``a_fill_written_before_read``) and ``miss_fill`` for
       the behaviour
   * - 13
     - ``wb_wait`` in ``unit-mshr`` stops on ``a_wr_addr_in_range`` of the
       fill buffer at simulator seed 13, at the first clock edge. The
       testbench started ``rst_n`` low, so when its random start value was
       already 0 there was no falling edge, and the flops kept random values
       until that edge. The testbench broke the asynchronous reset of
       section 11 of the interface specification. The RTL was not at fault.
     - low
     - The testbench raises ``rst_n`` and drops it before the first clock
       edge, and checks that every MSHR is free and the fill buffer is not
       written before that edge and during reset.
     - ``unit-mshr`` (``reset_start`` and ``wb_wait`` at seeds 11, 12 and 13)
   * - 14
     - The ``unit-mshr`` testbench drove its inputs only from the first
       cycle of stimulus, so at the first edge out of reset they held random
       start values, and a line-read answer without a request could appear.
     - low
     - The testbench sets every input to its idle value when it asserts
       reset.
     - ``unit-mshr``
   * - 15
     - Thread 0 stores to its dirty line X in a transaction, which sends a
       clean copy, and a plain store of thread 1 aborts it and is performed
       into X. An SNP_SHARED is answered with data and leaves X shared and
       clean. An SNP_INV of X before the copy's RSP_COMP is then answered
       SRSP_ACK without data, because the plan counted only writeback entries
       that still answer snoops. A home node that keeps the copy's data
       until a newer snoop answer would keep stale data.
     - high
     - The writeback buffer tells the plan whether any entry of the line is
       in flight, superseded or not, and a valid line outside every write
       set answers with its own data while one is. A superseded entry still
       never answers with data.
     - ``pipe_superseded_copy_snoop``, ``unit-snp``
       (``test_superseded_writeback``)
   * - 16
     - The fabric answers are captured in flops. A writeback's timer runs out
       in the cycle its RSP_COMP arrives at the port, so the resend leaves
       while the COMP waits in its flop. The COMP then frees the entry, a clean
       copy of another line takes the entry's data row and id, and a resend
       that read its data from the row would send that line's data under the
       first line's address. A late answer could also complete the new
       request on the id.
     - high
     - The timers inside the L1 run two cycles past FAB_TIMEOUT, so an answer
       that arrived in the last cycle of the timeout cancels the expiry of its
       id from its input flop. The resend of a writeback repeats only the REQ,
       and the entry keeps its line until both WDAT beats have left. A resent
       id rests until the other answer arrives or FAB_TIMEOUT cycles pass, and
       an answer that arrived before its request left is dropped (interface
       sections 7.3 and 7.6).
     - ``fabric_resend_comp_boundary``, ``fabric_resend_id_quarantine``,
       ``unit-mshr`` (``id_rest``)
   * - 17
     - The victim choice is split over two cycles for timing, with the
       blocked ways and the state words registered when the request is
       accepted. A tracked store in S2 that sets W and takes a store data
       buffer slot in that cycle is then missed, and its speculative data
       leaves as WB_FULL. A load that sets R in that cycle is missed as well,
       and the R line leaves without entering the signature.
     - high
     - Only the blocked ways are registered. They are built from the slots
       of the acceptance cycle and the store update of that cycle, which has
       no slot yet. The state words are still read in the answer cycle, so
       they carry every update of the acceptance cycle. Both naive versions
       (slots alone, and slots with registered state words) fail the test.
     - ``unit-txs-abt`` (``test_victim_meet``)
   * - 18
     - Loads keep the bank of a store data buffer entry busy in every cycle
       while a whole-line read of the entry's line waits for its drain. The
       drain never ends, and the clean copy, eviction or snoop behind it
       waits forever.
     - high
     - Loads no longer refuse a buffer read or write. An access whose bank
       a load takes in the cycle of its grant is performed in the next
       cycle on that bank, taken from the loads. The drain ends within 48
       cycles.
     - ``unit-core`` (drain)
   * - 19
     - A sibling's untracked store is performed on a clean line in the S1
       cycle of a tracked store to the same line. The tracked store's state
       read misses the new dirty bit, so it is performed without a clean
       copy, and an abort then invalidates the line with the sibling's
       committed data. In the mirror case a tracked store that sets W in the
       S1 cycle of the next store of its thread leaves that store asking for
       a copy of a write-set line, which sends speculative data to memory.
     - high
     - S2 counts the store performed in the previous cycle on the same line
       as having made the line dirty, and a tracked one of the same thread as
       having set its W.
     - ``unit-core`` (sibling store ahead, and the copy and write checks of
       its model)
   * - 20
     - A store parked on a miss is run again on every MSHR store wake,
       including those of other lines. Under many misses each parked store
       takes a store pipe pass per install and misses again.
     - low
     - A store whose miss was taken waits for the MSHR wake that names its
       own line, sent when the install of the line or its lost UPGRADE ends.
       Wakes that name no line (MSHR-free retries, clean-copy ends) are sent
       separately.
     - ``unit-core`` (store misses), ``store_wake_lineless``
   * - 21
     - With per-line wakes, a store refused because all 16 MSHRs are busy
       has no line install to wait for and stays parked until its time-out.
     - medium
     - A store whose miss was refused is woken by any MSHR wake, which
       includes the retry sent when an MSHR comes free. The queue learns of
       the refusal one cycle after the park, before that retry can come.
     - ``unit-core`` (refused store)
   * - 22
     - With per-line wakes, a store looks its line up just before the
       install writes the tags and parks just after it. The install's wake
       has passed, so the store waits for its time-out.
     - medium
     - An install of the line seen from S0 to S2 of the store wakes it in
       its park cycle, so the store runs again at once.
     - ``unit-core`` (install race)
   * - 23
     - A read's timer runs out while the L1 holds no REQ credit, and its
       grant arrives before the resend can leave. The id rests for
       FAB_TIMEOUT cycles from the grant, but the pending resend is still
       sent when a credit comes. With the credit held back past the rest, a
       new miss on the same MSHR leaves right behind the resend with the same
       generation and takes the home node's repeated grant, so its load
       returns the first line's data. By the same path, a resent TOKEN_REL
       is followed on id 32 by a TOKEN_ACQ of the other thread, whose
       repeated RSP_COMP is taken as a token grant while another agent holds
       the token. On a writeback id, a clean copy that takes the freed entry
       leaves three cycles behind the resend with the same generation, before
       the repeated RSP_COMP arrives.
     - high
     - The pending resend is still sent, and the rest of its id now begins
       in the cycle it leaves. The rest timer and the answer that ends the
       rest both wait for the resend, on every id. Dropping the resend
       instead would break the rule that a request answered after its
       timeout is sent once more. The timeouts section of the interface
       specification states the rule, and the testbench home node fails a
       new request on an id that rests after a resend.
     - ``fabric_resend_after_rest``, ``fabric_token_release_late_resend``,
       ``fabric_wb_resend_after_rest`` for writebacks, and the random tests
       through the home node check
   * - 24
     - A read is answered with its first beat at t + FAB_TIMEOUT, one cycle
       later and two cycles later. No fault. The first stops the timer, and
       each of the other two is taken from either generation, with one
       resend 103 cycles after t at FAB_TIMEOUT 100 and one FAB_TIMEOUT
       count. The resend of the second is granted in the cycle its
       original's answer is taken from the input flop, and leaves one cycle
       later.
     - none
     - None needed.
     - ``fabric_read_answer_timeout_edges``, and
       ``fabric_resend_comp_boundary`` for writebacks
   * - 25
     - Stray RDAT beats for id 0 arrive in the last cycle of ``fab_reset_o``,
       in the first cycle after it falls, and in the cycle the first
       RD_SHARED on id 0 leaves. No fault. All three are dropped and the load
       returns its own data. Note that the first two would be dropped even
       if taken, because no id is outstanding after reset, so the test
       cannot tell an ignored input from a dropped answer. With the filter
       of answers to requests of the last two cycles removed from the RTL,
       the test fails with the stray data in the load.
     - none
     - None needed.
     - ``fabric_stray_rdat_reset_edge``
   * - 26
     - The REQ credit count of the L1 is at zero with a miss waiting, and
       one credit pulse arrives. No fault. The pulse is spent from its
       input flop in the cycle after it arrives, the count stays at zero, and
       the RD_SHARED leaves two cycles after the pulse. The count with the
       pulse in its flop never exceeds what the fabric counts at the port,
       so a 17th credit cannot arrive from a fabric that keeps the 16-credit
       limit. The counter is 5 bits wide and ``a_credit_counts_bounded``
       would stop a simulation that broke the limit.
     - none
     - None needed. The WDAT and SRSP counters use the same logic and have
       no directed test.
     - ``fabric_credit_from_flop``
   * - 27
     - Four snoops arrive back to back against the four credits held, and a
       later snoop arrives in a cycle in which a returned credit is still on
       ``fab_snp_credit_o``. No fault. A credit leaves two cycles after its
       queue entry is freed, so every snoop finds an entry, and each snoop is
       answered once. The case right after reset, with the four credits just
       granted, has the same queue state but no directed test, because the
       home node has no line of the L1 to snoop after a reset.
     - none
     - None needed.
     - ``fabric_snoop_credit_in_flight``
   * - 28
     - ``rst_ni`` falls while a RD_SHARED waits in the REQ output flop, and
       again while the first RDAT beat of a grant waits in its input flop.
       No fault. The flops are reset asynchronously, so the request never
       reaches the port and the beat is never taken, and a load presented in
       the first cycle after each reset is accepted, misses and returns its
       line's data. When the reset is moved one cycle later in the test, the
       request is seen at the port and the test fails.
     - none
     - None needed.
     - ``fabric_reset_boundary_flops``, and ``reset_mid_traffic`` for resets
       at random points
   * - 29
     - A load miss and a store miss are accepted in cycle T with REQ credits
       held, nothing else waiting and no writeback of the line. Each request
       reaches the port in T+4, not in the T+3 that the misses section of the
       interface specification gives as the earliest cycle. The MSHR sends
       from its own flops in T+3, and the REQ output flop of the registered
       fabric boundary adds the fourth cycle. The two changes each restated
       their own sections, and neither accounted for the other.
     - low
     - The RTL behaves as both designs intend, so the misses section of the
       interface specification was changed to give T+4. The miss bandwidth
       was measured again with the extra cycle.
     - ``mshr_miss_request_latency``, which expects T+5 since the miss
       placement was registered
   * - 30
     - A second access to a missing line, a load of the other thread or a
       store of the same thread, is accepted 0 to 5 cycles after the first,
       so it meets the MSHR in its allocation cycle, between allocation and
       send, or after the REQ has left. No fault. The line is read once and
       both accesses complete. A store accepted with the load makes the read
       RD_UNIQUE, and a store accepted one or more cycles later sends one
       UPGRADE after the shared grant.
     - none
     - None needed.
     - ``mshr_join_before_send``
   * - 31
     - A second load of a line is accepted from 4 cycles before to 8 cycles
       after the first RDAT beat of its grant, so it meets the MSHR before
       its data, in the cycle of each beat, in the hand-over cycle and while
       the line waits in the install buffer. No fault. The line is requested
       once and both loads return its data, with the fill written one cycle
       after each beat. A miss in the hand-over cycle joins the MSHR that is
       freeing, and ``formal-mshr`` still proves that no two MSHRs hold one
       line.
     - none
     - None needed.
     - ``mshr_join_at_hand_over``, ``formal-mshr``
   * - 32
     - The grants of four misses are released in one cycle, so their beats
       arrive interleaved in consecutive cycles and each fill-buffer write,
       made one cycle after its beat, falls in the cycle of the next line's
       beat. No fault. Every load returns its own line's data. A beat for one
       MSHR in the cycle the install reads another slot is guarded by
       ``a_fill_written_before_read``, which held in every test run here.
     - none
     - None needed.
     - ``mshr_interleaved_fills``
   * - 33
     - A store to a shared line misses and allocates an UPGRADE, and an
       SNP_INV of the line arrives from 10 cycles before to 9 cycles after
       the store is accepted. No fault. A snoop up to one cycle before the
       store makes it miss on an invalid line and send RD_UNIQUE. A later one
       invalidates the line around the MSHR's allocation and send, the
       UPGRADE still leaves in T+4, and the home node answers it with data
       because the L1 is no longer a sharer. The store completes once and a
       later load reads its value.
     - none
     - None needed.
     - ``mshr_snoop_before_send``
   * - 34
     - A clean shared line of a full set holds a double-bit error, and a
       load of the bad word invalidates it in the allocation cycle of a
       store's UPGRADE, or one cycle before it. The MSHR clears its lost mark
       when it is allocated, and only marks MSHRs that were valid before, so
       this invalidate is missed. A fill of another line takes the freed way,
       the dataless RSP_GRANT_E of the UPGRADE is installed into that way, and
       the other line, granted shared, becomes exclusive. A store to it is
       then performed without a request. An invalidate two or more cycles
       before the allocation makes the store miss with RD_UNIQUE, and one after
       it marks the UPGRADE lost, as the meeting-points table requires.
     - high
     - The MSHR file keeps the lines evicted or invalidated in the previous
       cycle, and an UPGRADE allocated in the cycle of such a drop, or in the
       cycle after it, starts with its lost mark set.
     - ``mshr_upgrade_invalidate_sweep``
   * - 35
     - A writeback of a line can start while a miss of it is being allocated
       only when a committed victim-buffer entry of the line moves into the
       writeback buffer, because a line the L1 holds dirty is a hit. A
       transaction writes 16 lines of a set and commits, and loads of every
       line are presented 0 to 23 cycles after the commit, so that misses
       meet entries before, during and after their move. No fault. The
       writeback search sees writeback entries allocated in the same cycle,
       every miss on a moving line is requested after its WB_FULL, and every
       load returns the committed value.
     - none
     - None needed.
     - ``mshr_miss_during_victim_drain``, ``vb_committed_miss``
   * - 36
     - A resent request takes its answer and its id rests for FAB_TIMEOUT
       cycles. The lowest free MSHR is that id's own, so the next miss is
       allocated to it, and its request, held at the fabric port, blocks
       every later MSHR request until the rest ends. A load on an unrelated
       line waited 790 cycles, and 16 misses about 2,000 cycles.
     - high
     - The fabric port reports which ids cannot take a new request. An MSHR
       whose id is among them is not allocated, and an MSHR that waits to
       send on such an id (a RETRY after a resend) is passed over, so the
       other MSHRs keep sending.
     - ``unit-mshr`` (``rest_new_miss``), ``model_grant_id_rest_new_miss``
   * - 37
     - Full-size synthesis times a path from the pipes' tag hit and store
       data buffer match through the install's UPGRADE decision to the tag
       copy write data (-2,891 ps). The UPGRADE checked this cycle's
       invalidates on the other update ports before it was sent.
     - high
     - The UPGRADE is sent from registered state only, with invalidates of
       earlier cycles already recorded as lost. When another port
       invalidates the line in the cycle of the UPGRADE, the line-state array
       lets the invalidate win, so the line stays invalid and not exclusive.
     - ``make synth``, in which the worst path into the tag copies now
       starts at the MSHR file flops and still has negative slack, and
       ``upgrade_lost_invalidated``,
       ``review_upgrade_after_ue_invalidate``,
       ``review_upgrade_after_scrub_invalidate`` and ``unit-mshr``
       (``upgrade_lost``) for the behaviour
   * - 38
     - The write enable and slot of the fill buffer come from one flop each,
       which drives all 12 macro tiles.
     - medium
     - The RAM wrapper takes a ``TileWriteRegs`` option, with which each tile
       registers its own copy of the write enable and address one cycle
       before the write. The fill buffer uses it, so the write lands in the
       same cycle as before.
     - ``make synth``, in which the worst path into the MSHR unit no longer
       ends at the fill-buffer macros, and ``unit-ram``
       (``u_1r1w_18x512_tile_regs``) and ``unit-mshr`` for the behaviour
   * - 39
     - A tracked store to a dirty line waits with its clean-copy request
       while the copy engine serves another line, and an SNP_INV or
       SNP_SHARED of the line is answered meanwhile. The request still names
       the old set and way, so the engine later sends WB_KEEP_EXCL for a line
       that was invalidated or downgraded. After SNP_INV the stale data
       overwrites the new owner's write at the home node. After SNP_SHARED
       and the store's UPGRADE, the copy carries the tracked store's
       speculative data, which stays in memory when the transaction aborts.
     - high
     - A waiting copy request is dropped as soon as a snoop holds its line
       lock, and is never offered to the engine while that lock is held. Its
       store is woken and looks the line up again behind the snoop.
     - ``copy_wait_snoop``
   * - 40
     - Thread 0 loads one word on both load ports in every cycle, and plain
       stores of thread 1 to the same bank in every way of a set wait in the
       store data buffer. Loads take the bank first in every cycle, so the
       entries are never written. A way with an entry is never a victim, and
       a miss in the set is not written back after 3,000 cycles, against 18
       cycles without the loads. A full buffer would hold the store port in
       the same way.
     - high
     - The buffer asks again for a refused bank read or write until it is
       granted, and the bank scheduler takes the bank from the loads after 8
       refused cycles in a row. A load hit on that bank then returns
       LD_REPLAY.
     - ``store_drain_busy_banks``, ``unit-core``
   * - 41
     - A tracked store to a dirty line waits with its clean-copy request
       while the copy engine serves another line, and the abort flash of the
       sibling finds a state-word parity error on the line. Both threads
       abort with TXS_PARITY and the line is marked for its poisoned
       WB_FULL, but the waiting request is still taken once the engine is
       free. The line leaves unpoisoned as WB_KEEP_EXCL 180 to 290 cycles
       after the flash and the WB_FULL follows, so data that can no longer
       be trusted reaches memory and the line is written back twice.
     - high
     - A waiting copy request is dropped when the thread of its store
       aborts, and no copy is started by a store in the cycle of its
       thread's rollback. The MSHR unit treats a request whose set and way
       are named by the state-word flush as stale, so the engine skips it
       and wakes the store.
     - ``copy_wait_flush``
   * - 42
     - Both load ports read one word of a line in every cycle while a fill
       of another line in the same half waits to be installed. The install
       is given only the banks the loads leave free, so it waits as long as
       the loads go on, and with it its waiting load, its parked stores, its
       MSHR and any state-word flush. The waiting load was not answered
       after 3,000 cycles, against 12 cycles without the loads.
     - high
     - An install still short of words 8 cycles after its first request
       takes their banks from the loads, which return LD_REPLAY. Every word
       is written within 16 cycles of the first request.
     - ``install_load_starve``
   * - 43
     - A corrected word's write-back is refused in every cycle because loads
       of another line hold its bank. The word is never rewritten, so it is
       counted again on the next read, and a second upset would make it
       uncorrectable. Scrub reads and scrub write-backs wait in the same way.
     - medium
     - Corrected-word write-backs, scrub reads and scrub write-backs
       refused 8 cycles in a row take their bank from the loads, so each is
       granted within 9 cycles of its first refusal.
     - ``correction_load_starve`` for a corrected word,
       ``meet_a_scrub_read_bound`` for a scrub read and
       ``scrub_writeback_starve`` for a scrub write-back
   * - 44
     - A line is marked for a state-word parity error while its clean copy
       is being read. The copy still sends WB_KEEP_EXCL with unpoisoned data
       ahead of the line's poisoned WB_FULL.
     - high
     - The copy engine drops a copy whose line is marked before its line
       read answers. When the flush names the line after the read, by the
       copy's CLEAN update or while a rollback holds the copy's REQ for 3
       cycles, the copy engine offers the line's poisoned WB_FULL. The
       writeback buffer takes it into the copy's entry, or, once the copy's
       REQ has been offered, poisons the beats not yet offered and sends the
       WB_FULL after its RSP_COMP (section 6.3 of the interface
       specification).
     - ``unit-mshr`` (``marked_copy``, ``copy_marks``),
       ``copy_marked_after_clean``, ``stress_marked_copies`` and
       ``copy_marked_line`` (a listed known failure)
   * - 45
     - A double-bit error sits in a word of a dirty line, and a tracked store
       to another word of the line starts its clean copy. The copy leaves
       with the word poisoned, but the word is left unpoisoned in its bank,
       so the next load of it logs DATA_UE a second time.
     - medium
     - A whole-line read writes every word it finds in error back to its
       bank, a corrected word re-encoded and an uncorrectable word poisoned.
     - ``copy_data_error``
   * - 46
     - A read is resent after FAB_TIMEOUT, its original's grant is taken, and
       the repeated grant arrives after the id's rest has ended. The next
       miss on the id carries the resend's generation, so it takes the late
       repeat as its own grant and installs another line's data. A late
       RSP_COMP completes a new writeback early in the same way, or is taken
       as a token grant.
     - high
     - The specification bounds every answer to a resent request to
       FAB_TIMEOUT cycles after the resend (rule 12 of section 7.5), and the
       id moves to the generation of the answer it took, so a repeat beyond
       the rest no longer matches the next request.
     - ``fabric_late_repeat_read``, ``fabric_late_repeat_writeback``,
       ``fabric_late_repeat_token``
   * - 47
     - A lost UPGRADE ends in the cycle an install of another line writes its
       line state. The store queue took a wake next to a line update for that
       line's wake, so the parked store waited for its 64-cycle time-out and
       its RD_UNIQUE left 57 cycles after the COMP_ACK.
     - low
     - Every store wake of the MSHR unit names its line, or is sent on a
       separate wake for every parked store, and a store parked on its own
       miss compares only the named line.
     - ``store_wake_lineless``
   * - 48
     - Every writeback entry waits for its RSP_COMP, a clean copy waits for an
       entry, and fills arrive for the copy's set. The pseudo-LRU choice keeps
       naming the copy's line, so both install entries ask again for a victim
       while the copy waits, and a load to another set was still unanswered
       after 1,500 cycles.
     - medium
     - The ways of the copy under way and of the waiting copy request join the
       blocked ways of the victim choice, registered when the victim request
       is accepted, so an install takes another way. An install waits only
       while every way of its set is held.
     - ``copy_blocks_install``
   * - 49
     - A CTRL write with CNT_CLEAR in the cycle in which an abort takes effect
       leaves the abort counted, because the counter event of an abort is in
       its notification cycle. The specification did not say which cycle an
       abort's counter event is in.
     - low
     - The specification gives the notification cycle as the event cycle of
       an abort (section 9.5).
     - ``meet_b_cnt_clear``
   * - 50
     - Every way of a set is held by store data buffer entries and clean
       copies waiting for writeback entries. Two fills of that set take both
       install entries, so a fill of a set with free ways waited about 400
       cycles, until the writebacks were answered.
     - medium
     - A filled line keeps its MSHR until its install has a victim way. When
       every install entry is taken and another fill waits, an install that
       is refused a way, or waits behind an install of its own set, hands its
       line back to its MSHR (section 4.3 of the interface specification).
     - ``install_held_ways``, ``unit-mshr`` (``held_set``)
   * - 51
     - The RETRY window held conflicts for 2,049 cycles, and the abort unit
       judged a snoop's request by the window one cycle after the snoop unit
       had. A snoop 2,049 cycles after the opening one was answered
       SRSP_RETRY and also aborted the holder.
     - high
     - The window covers the opening decision cycle and the next 2,047, and
       every conflict is judged by the window of its own decision cycle
       (section 5.7 of the interface specification).
     - ``escalation_retry_window``, ``unit-txs-abt`` (``test_window_edge``)
   * - 52
     - A state word written with an upset in cycle t is found in t + 2, so a
       commit flash in t + 1 commits and a rollback in t + 1 keeps its own
       cause, and only the sibling aborts with TXS_PARITY. The line is still
       written back poisoned.
     - high
     - Every state word is checked as it is written, so its TXS_PARITY
       abort of both threads comes in the cycle in which the flops hold it,
       and a commit flash in that cycle becomes a rollback whose TXEND
       returns ABORTED (section 8 of the interface specification). The
       signal into the abort unit leaves a flop and has its own timing
       budget (section 6.1 of the microarchitecture).
     - ``inject_flash_parity``, ``unit-txs-abt`` (``test_state_parity``)
   * - 53
     - An MSHR that waits for a writeback of its line is searched again only
       in a cycle without a miss. A load that finds its line's MSHR full is
       offered again nearly every cycle, so the waiting MSHR never got the
       search back, never sent its request after the RSP_COMP, and its
       loads waited for ever. The RTL before this round had the same hang.
     - high
     - The waiting MSHR takes the search in the cycle after a miss took it
       (section 4.3 of the interface specification).
     - ``stress_marked_copies`` (seeds 18 and 19), ``unit-mshr``
       (``wb_poll_busy``)
   * - 54
     - In random stress with state-word upsets on lines under clean copy, a
       line with no logged error was answered to a snoop with every word
       poisoned. The snoop's plan read its set in the cycle in which another
       line of the set failed parity, and took the set-wide state error flag
       as its own line's mark.
     - high
     - A snoop plan that sees the state error flag looks again, and only the
       line's own error mark makes its answer poisoned.
     - ``snoop_set_upset``, ``stress_marked_copies`` (seed 18, up to the
       reference-model limit listed in the README's known issues),
       ``meet_a_snoop_marked``
   * - 55
     - A WB_KEEP_EXCL offered before a rollback and not yet taken by the
       fabric port stays offered through the 3-cycle hold of section 6.3 of
       the interface specification.
     - medium
     - The writeback buffer withdraws an offered WB_KEEP_EXCL for the hold,
       and the request stability assertions of the buffer and the fabric
       port allow that withdrawal.
     - ``stress_marked_copies`` (seed 15), ``stress_held_sets``
   * - 56
     - The corrected word of a load is registered before it is encoded, so
       its write-back reaches the slot one cycle later than before. A full
       8-byte store written by the store data buffer to the same bank row in
       that added cycle was not seen by the slot's cancel check, and the
       write-back then put the old word back over the store.
     - high
     - The write-back is cancelled by any other write to its bank row from
       the read to its own write, the added cycle included. The slot of a
       line read or of the scrubber also checks the cycle of its push.
       Section 9.2 of the interface specification gives what a cancelled
       write-back means.
     - ``ecc_writeback_store_race``
   * - 57
     - A repeated answer of a resent request, delivered by the home node past
       its bound while the next request on the same id had expired but its
       resend still waited for a REQ credit, was taken by that request,
       which then completed with the earlier line's data.
     - medium
     - A request takes answers of either generation only once its resend has
       left the L1, and before that only the generation it was first sent
       with (section 7.2 of the interface specification). The case of a
       repeat that arrives after the next request's resend has left cannot be
       told apart from that request's own answer and is an obligation of the
       home node (rule 12 of section 7.5).
     - ``fabric_beyond_bound_before_resend``, and
       ``fabric_beyond_bound_resent_next`` (a listed known failure)
   * - 58
     - With copy-waiting stores, the registered lookup copy of the state
       words replayed a rollback as invalidating every W line, while the
       flops kept a copy-pending line valid, so a lookup in the cycle after
       the rollback saw the line as invalid.
     - high
     - The copy-pending lines go to the lookup replay as well, registered with
       the flash they meet.
     - ``copy_wait_snoop``, ``copy_pending_abort``
   * - 59
     - The copy-pending mark first cleared when the copy had read the line.
       An abort after the read then invalidated the line as any W line, so a
       copy that waited for a writeback entry no longer left the line clean
       and exclusive, as section 6.3 of the interface specification requires.
     - medium
     - The mark clears once the copy has read the line and taken its
       writeback entry, and the waiting entries are released then.
     - ``copy_wait_abort``
   * - 60
     - The copy engine's interlock parked the owner's later stores to the
       copied line, so a thread still waited for a copy in its queue.
     - medium
     - Tracked stores of the owner to the line of the copy under way pass the
       engine's interlock and enter as copy-waiting entries.
     - ``perf_hit_throughput``, ``unit-core``
   * - 61
     - A store parked on an escalation hold or an interlock was run again only
       by wake events. When the hold or interlock ended in the store's own S1
       or S2 cycle, the only event that could wake it had already passed.
     - high
     - A store parked on a hold or an interlock is judged again in every cycle
       from the locks and the thread state (section 4.5 of the interface
       specification).
     - ``unit-core`` (escalation hold phase, the holder's commit only),
       ``escalation_sibling_held``, ``progress_one_line``
   * - 62
     - Thread 0's TXEND commits in the cycles in which the scrubber decides
       on an uncorrectable word of a line in thread 0's write set. The
       scrubber reads W of the owner from the line state, which still shows
       it in the cycle of the commit flash, and asks for an ECC abort that
       the abort unit drops because the transaction has closed. The word is
       then neither poisoned in place nor taken by an abort (interface
       section 9.2), and a later load of it logs and counts DATA_UE a second
       time. The RTL before the register stages fails for a TXEND response
       2 cycles before irq_o rises for the scrubber's DATA_UE. The scrubber
       that decides in ACT and acts in ISSUE also fails for one 3 cycles
       before, so the window is two cycles wide.
     - medium
     - The scrubber receives the commit flash. A decision made in the
       owner's commit flash treats the line as outside write sets, so the
       word is poisoned in place. An ECC abort issued in the owner's commit
       flash is dropped by the abort unit, and the scrubber then holds its
       action for one more cycle and poisons the word from a decision that
       sees the flash, without a second DATA_UE event. An abort issued
       earlier wins over the commit, which returns ABORTED (interface
       section 6.4).
     - ``retime_scrub_commit_meet``
   * - 63
     - The signature insert is registered to keep the tag read of an
       eviction off the signature's parity update. A snoop looked up in the
       cycle of the insert is decided while the insert waits in that
       register, tests a signature without the line and misses the
       conflict.
     - high
     - A store or snoop test answered while an insert waits in the register
       also compares the insert's hash positions, so the line counts as
       inserted from the cycle after its insert arrives, as it did before the
       register.
     - ``unit-snp`` (``test_signature_held_insert``)
   * - 64
     - A victim request is accepted in the cycle in which the MSHR port sets
       W on a way of its set, which blocks no way. A victim read registered
       in that cycle without the update sees the way untracked, so the W line
       can be evicted as a clean victim without moving to the victim buffer.
     - high
     - The victim and scrub reads are registered reads of a set given a
       cycle ahead, and the updates, tag kills, flashes and injected flips of
       that cycle are applied to the registered words, as for the lookups
       (section 3.6 of the microarchitecture document).
     - ``unit-txs-abt`` (``test_victim_meet``, set 10)
   * - 65
     - In the same stress run, a line logged with STATE_PARITY never left
       poisoned. The upset had come with the state write of an SNP_INV that
       invalidated the line after reading its data, so the L1 held nothing of
       the line to write back. This is correct, and the test had expected a
       TXS_PARITY note to recognize the case, which no thread gave because
       neither was in a live transaction.
     - none
     - No design change. The test now recognizes the case by the cycle of the
       flipped write, and the specification states it (section 9.2 of the
       interface specification).
     - ``stress_marked_copies`` (seed 14)
   * - 66
     - A line marked after its clean copy has let go sends the copy's REQ and
       beats unpoisoned until the flush's poisoned WB_FULL reaches the
       writeback buffer.
     - none
     - No design change. The beats carry the committed line, read and checked
       before the mark, and the poisoned WB_FULL replaces them at the home
       node. The specification states why this is correct (section 6.3 of
       the interface specification).
     - ``copy_marked_after_clean``
   * - 67
     - X is modified in the L1 and a transaction stores it, so its clean copy
       leaves as WB_KEEP_EXCL, which the home node holds. The transaction
       commits, an SNP_SHARED takes the committed line, and the L1 drops the
       shared line. An SNP_INV while the copy is still held was answered with
       the copy's pre-transaction data. The copy-waiting store had set W
       before the copy's writeback entry existed, so the entry never recorded
       the thread as a writer and the commit did not supersede it.
     - high
     - The store pipe names the thread of the copy under way to the writeback
       buffer, and a WB_KEEP_EXCL entry takes it as a pending writer when it
       is allocated, unless the thread rolls back in that cycle. The commit
       then supersedes the entry (section 7.4 of the interface
       specification).
     - ``model_copy_superseded_snoop``
   * - 68
     - The STATE target of the injection now reports its flip from a flop,
       so INJ_DONE and the clearing of ARM come one cycle later than the
       interface specification gave. The flash test took the flipped write to
       be two cycles before irq_o rose and judged a commit flash that met the
       upset in its first held cycle as a flash before the write.
     - none
     - No design change. The interface specification gives the new ARM
       timing (section 9.6), and the tests take the write to be three cycles
       before irq_o rises and read ARM back only after the access to A.
     - ``inject_flash_parity``, ``stress_marked_copies``
   * - 69
     - A store that waits for its clean copy in the store data buffer writes
       W before the copy reads the line, and the copy sends no CLEAN update
       while the store waits. A flip armed after the store therefore found no
       later write of the line, so no round marked the line after its copy
       had let it go.
     - none
     - No design change. The flip is now armed behind the store and lands on
       a read of the line by the store's thread, a swept number of cycles
       later.
     - ``copy_marked_after_clean``
   * - 70
     - A line marked for a state-word parity error after its clean copy had
       sent every beat never left as the poisoned WB_FULL. The flush's
       WB_FULL reached the writeback buffer in the cycle in which the copy's
       RSP_COMP completed its entry. The take-over flagged the entry to be
       sent again, but the completion read the flag before that write and
       freed the entry, so the flush invalidated the line with no writeback.
       The next TXEND that appeared to hang was never presented, because the
       test stopped at its first failure.
     - high
     - An entry completed in the cycle of a take-over now counts the
       take-over and is sent again as the WB_FULL. An assertion checks that
       an entry that takes over a WB_FULL is still live in the next cycle.
     - ``copy_marked_line`` (seed 11, round 33), ``copy_marked_comp_race``,
       ``unit-mshr`` (``copy_marks``)
   * - 71
     - A tracked store of a dirty line is performed as copy-waiting in S2 in
       the cycle in which stv_tag answers a victim request that chose the
       line's way. Its copy request appears a cycle later, after the answer's
       address check, and the install locks and evicts the line. The copy
       engine then finds the request stale and skips it, so the waiting
       entries are never released and the store pipe keeps the copy under way
       without its lock. The window opened when the answer moved to two
       cycles after the request.
     - high
     - The install compares the victim way with every copy request and the
       copy under way, as published for stv_txs, at the answer and in every
       settle cycle after it. A match at the answer refuses the way, and a
       match while settling drops the lock and asks for a victim again, when
       the new store data buffer slots keep the way out of the choice.
     - ``random_crowd``, ``stress_held_sets`` (seed 11)
   * - 72
     - A store parked on its own UPGRADE still left the park after the
       64-cycle time-out, and every retried lookup hit its shared line and
       made it most recently used. With the installs of one set now a few
       cycles longer, because the victim answer comes two cycles after the
       request, fewer than eight installs fell between two retries. The line
       was then never evicted, and the UPGRADE that should have been lost was
       granted.
     - low
     - The time-out no longer ends the park of a store whose miss was taken.
       That store is run again only by its line's wake, or by the time-out
       once the miss turns out to have been refused.
     - ``store_wake_lineless``
   * - 73
     - A plain store of one thread and a transactional store of the other
       wait for the same fill. The plain store is performed first, the
       transactional store then takes a clean copy (WB_KEEP_EXCL) of the
       dirty line, and the transaction commits before the copy's last data
       beat is sent. The reference model took the copy's data, which holds the
       plain store over the pre-transaction image, as proof that the plain
       store was performed at that beat, and so ordered it after the commit.
       A later tracked load of the committed data was then reported as a
       wrong value.
     - none
     - No design change. The data of a writeback is read from the line before
       its REQ is sent, and a superseded entry holds data older than the line
       (section 7.4 of the interface specification). The model now orders
       pending plain stores seen in writeback data before a commit that wrote
       the word after the REQ.
     - ``stress_held_sets`` (seed 11)
   * - 74
     - The victim buffer's drain valid leaves a flop, so it is set from the
       line locks of the cycle before. A load that hits a speculative entry
       takes an MSHR for a swap-back, and the MSHR's lock rises in the cycle
       after. If the owner commits in between, the entry is committed and its
       drain can be ready. The drain could hand the line to the
       writeback buffer in that cycle, and the swap-back read would then find
       no entry.
     - high
     - A load or store lookup that hits the drained entry holds the drain
       back from the next cycle and for three cycles more, which covers the
       miss, the allocation and the lock. The lock and a read of the entry
       hold it back from the next cycle. The assertion that no drain hands
       over a locked line runs in every simulation.
     - ``pipe_committed_victim_drain_load``, ``vb_committed_miss``,
       ``vb_swap_back_drain_sweep``, ``random_agents8``
   * - 75
     - stv_mshr answered a miss in the cycle the pipe presented it, and the
       accept, the new MSHR, the target lists, the install entries and the
       writeback search all followed the miss address within that cycle.
       With the miss arriving at 30% of the cycle, the accept left the unit
       1,598 ps late against its budget at WC and the install's abort flags
       945 ps late. Registering the decision alone would have let a miss of
       the next cycle miss the line of a new MSHR, overfill a target list,
       or join an MSHR whose line was handed to the install buffer in
       between, and the victim buffer could have drained a line whose
       swap-back was already placed.
     - medium
     - The placement is decided from flops and the miss and registered, and
       the entries take it in the next cycle, when the pipe reads the answer.
       Every decision counts the registered placements as made, a join
       follows its line across a hand-over or give-back of that cycle, and a
       placed swap-back holds the victim buffer lock from the cycle after
       the miss. A refused load answers LD_REPLAY in its usual response slot.
       The REQ leaves a register, so a miss presents its REQ in T+5.
     - ``mshr_join_at_hand_over``, ``meet_two_misses_one_line``,
       ``mshr_join_before_send``, ``mshr_miss_request_latency``,
       ``unit-mshr`` (``random_vb``)
   * - 76
     - An install waits for a victim in a set whose eight ways take partial
       stores in turn, while loads hold the stores' bank. A refused install
       asked again at a fixed interval of three cycles. With the miss REQ
       one cycle later, every request of the install fell in a cycle in
       which all eight ways were held, and the install waited 20,096 cycles,
       until the stores stopped.
     - medium
     - A refused install asks again after three and four cycles in turn, so
       its requests move through every phase of such a pattern.
     - ``install_held_ways``
   * - 77
     - The set locks of stv_snp were made from the MSHR line locks of the
       same cycle, and stv_mshr gated its victim requests, install updates
       and copy cleans with those set locks in the same cycle, so both units
       had an input-to-output path through the interlock. The plan lookup of
       stv_snp was also chosen from the MSHR locks of its own cycle.
     - low
     - The set locks and both snoop lookups leave flops, and stv_mshr
       registers the set locks. A set lock is raised in the first lookup
       cycle and in the plan lookup cycle, one cycle ahead of the cycles it
       covers. The plan lookup is chosen one cycle ahead, and its answer is
       discarded when an MSHR lock of the line was up in the lookup cycle or
       in the answer cycle.
     - ``unit-snp`` (test_mshr_lock_edges), ``snoop_install_set_edges``
   * - 78
     - A plain store of each thread to one word waited for the same fill,
       and after the install the store pipe performed the store accepted
       later first. The reference model performed pending plain stores in
       the order of acceptance, so it expected the earlier store's value to
       be overwritten and flagged a later load that returned it.
     - none
     - No design change. A store that waits for a fill is performed when
       the pipe takes it after the install (section 4.5 of the interface
       specification). The serial image now keeps the value of the other
       order for two plain stores of different threads that were both
       pending, and a load, a commit or outgoing data that shows that value
       fixes the order.
     - ``inject_errors`` (seeds 12 and 13)
   * - 79
     - The SNP_SHARED of Y arrived in the cycle in which the WB_KEEP_EXCL of
       Y left. The L1 had sent the copy first and answered ACK without
       data, but the test counted the copy as first only when it left in an
       earlier cycle and expected ACK_DATA.
     - none
     - No design change. The snoop input is registered, so the test now
       counts a copy whose REQ leaves in the snoop's arrival cycle as first.
     - ``copy_wait_snoop`` (seed 14)
   * - 80
     - A double-bit injection on data bits 3 and 60 was answered LD_POISON
       with no DATA_UE count, and the injector expected a count. The two
       code columns XOR to 0xFF, the poison syndrome, so the word reads as
       poisoned.
     - none
     - No design change. The code cannot tell these eight column pairs from
       poison (section 1.3 of Silverton-HTM RAS Codes). The injector now
       expects LD_POISON with no count for them.
     - ``inject_errors`` (seeds 18 and 20)
   * - 81
     - A swap-back read is offered until the victim buffer answers it. If
       the owner commits between the lookup and the MSHR's lock, the entry
       turns committed and can drain, and the read of an entry that has left
       would then wait for ever. A load that the core presents behind an
       unanswered TXEND meets that commit. Rule 1 of section 4.7 of the
       specification forbids such a load, and the sweep presents it on
       purpose.
     - none
     - No design change. The drain of such an entry can hand its line over
       no earlier than five cycles after the lookup answer, and only while
       the locks of the cycle before let it, and the lock rises two cycles
       after the answer, so the read always finds the entry (section 3.4 of
       the microarchitecture document). A load moved from 14 cycles before
       the commit point to 3 after it, for the first and the second line
       that the drain takes, never waited. On a scratch copy that holds the
       lock and the read back for three more cycles, the drain hands the
       line over as the lock rises, the drain's lock assertion fails and the
       load is never answered.
     - ``vb_swap_back_drain_sweep``
   * - 82
     - A load whose line is locked by the scrubber only from T+1 reads the
       bank, because the lock of T+1 no longer stops the read. The load
       replays, but its read still logged a DATA_CE and queued a
       corrected-word write-back, so the error that the scrubber then
       reported was counted twice.
     - low
     - The load pipe flags a read of a line locked in T+1 from a flop in
       T+2, and the data unit drops the error event and the write-back of
       that read.
     - ``scrub_writeback_starve``
   * - 83
     - A WB_KEEP_EXCL REQ taken into the holding register of ``stv_fab``
       before a rollback competes from it a cycle later, or longer while it
       waits for its turn, and it left at ``fab_req_o`` one or two cycles
       after the rollback, inside the hold that lets a state-word mark reach
       the copy engine.
     - medium
     - ``stv_fab`` does not grant a held WB_KEEP_EXCL in the rollback cycle
       and the 3 cycles after it, which it counts from a flop (section 6.3
       of the interface specification).
     - ``stress_marked_copies``, ``stress_held_sets`` (seed 11)
   * - 84
     - The SNP_SHARED of Y arrived one cycle before the WB_KEEP_EXCL of Y
       left. The writeback buffer had offered the copy before the snoop
       arrived and the L1 answered ACK without data, but the REQ waited one
       cycle in the holding register of ``stv_fab``.
     - none
     - No design change. A writeback REQ leaves one cycle later than before
       (section 8 of the interface specification), and rule 9 of section 7.5
       keeps its data at the home node, so the test now counts a copy whose
       REQ leaves up to the cycle after the snoop's arrival as first.
     - ``copy_wait_snoop`` (seed 11)
   * - 85
     - After the merge of this round, an install whose retry wait kept it
       from the victim pick still raised the victim request valid, which was
       the OR of every context that wanted a victim. The request then carried
       the set of context 0, which could be a set that a snoop held, and the
       answer went to no context.
     - high
     - The victim request valid is the OR of the contexts that the pick
       grants. The assertion that no victim request names a set held by a
       snoop, added with the registered set locks, found it in the random
       tests.
     - ``random_agents8``, ``random_crowd``, ``stress_held_sets``,
       ``random_agents4_b`` (seed 11)
   * - 86
     - A FAB_TIMEOUT write while a read is outstanding reached the read's
       timer one cycle before the second cycle after the write that the
       register section gives, because the timer compares look one cycle
       ahead of the timers. A read already past the new value was resent
       one cycle early.
     - low
     - The value passes through one more flop in the fabric tracker before
       the limits are formed.
     - ``meet_c_timeout_write``
   * - 87
     - A store data buffer entry that a rollback drops in the cycle in which
       its bank write leaves the buffer is still written, one cycle later
       when the write is posted. An install reusing the way, or a reader of
       the word, within those cycles would have seen the rolled-back data.
     - none
     - No design change. The line is invalid from the next edge, and the way
       is still held for a victim request taken in the rollback cycle, so
       only a later request can choose it. Its answer comes after the write
       has been performed, and the install then writes the whole line
       (section 3.2 of the microarchitecture document).
     - ``lock_rollback_store_write`` (seed 11)
   * - 88
     - An UPGRADE starts without regard to the snoop set locks, and its line
       lock rises one cycle later, so a snoop can be planned in the cycle
       before the lock rises.
     - none
     - No design change. The home node sends no snoop of the line between
       the GRANT_E and the COMP_ACK, and answers the UPGRADE only after the
       L1 has answered every earlier snoop of the line. A snoop of another
       line of the set keeps its plan, because the update changes only the
       exclusive bit of the upgraded way (section 3.4 of the
       microarchitecture document).
     - ``lock_upgrade_snoop_line``, ``lock_upgrade_snoop_set`` (seed 11)
   * - 89
     - A store performed on a clean line between a load's lookup and its
       uncorrectable-error decision was dropped, because the decision took
       the clean policy from the state of the lookup and invalidated the
       line with the store's data in it.
     - high
     - The load pipe records the stores performed on its line in T+1 and
       T+2. After untracked stores the line takes the dirty-line policy and
       ``stv_data`` poisons the word in place. After a tracked store the
       store's thread is aborted with ECC as the owner.
     - ``ue_invalidate_after_store``, ``ue_invalidate_after_store_other_word``,
       ``ue_invalidate_after_store_sweep``,
       ``ue_invalidate_after_tracked_store``, ``unit-core``
   * - 90
     - The signature insert of a line invalidated in the cycle of its
       reader's abort reached the signature after the flash had cleared it.
       The doomed thread got no further flash, so the entry stayed, a store
       of the other thread found it in every pass and its TXSTAT was never
       answered.
     - high
     - ``stv_txs`` and the install's eviction inserts send no insert for a
       thread that is doomed or outside a transaction. ``stv_abt`` shows a
       thread so from the cycle of its flash.
     - ``ue_invalidate_doomed_signature``, ``unit-txs-abt``
       (test_insert_after_flash)
   * - 91
     - A load wake was charged to any miss-table entry of its thread and
       line, so a load counted in the thread's overflow count was charged to
       an entry made after it. The entry never emptied, the overflow count
       never returned to zero and the thread's stores waited for ever.
     - high
     - Each counted load keeps a flag, by thread and load id, of where it
       was counted. A second miss of a new line beside an overflowed one in
       the same cycle is counted in the overflow count too.
     - ``miss_burst_overflow_stores``, ``unit-miss-table``
   * - 92
     - An injected upset of the valid bit on a write that did not invalidate
       the line hid a dirty line from the flush, so no poisoned WB_FULL left
       and a later load returned memory's old data with LD_OK.
     - high
     - The reads, the flush and the next-state logic of ``stv_txs`` take the
       valid bit as written, and the parity check still sees the flip.
     - ``inject_state_valid_bit_tracked_load``,
       ``inject_state_valid_bit_first_store``, ``unit-txs-abt``
       (test_valid_flip)
   * - 93
     - A victim read that failed parity in the snoop tag copy alone was
       treated as a tag lost in every copy. The install overwrote a dirty
       line without a writeback and logged TAG_FATAL.
     - high
     - ``stv_tag`` gives no victim answer for a valid line that fails parity
       in the snoop copy, and the install asks again after the repair. The
       victim answer carries no tag error.
     - ``tag_snoop_copy_victim``, ``tag_upset_stolen_lookup``
   * - 94
     - ``a_hit_one_way`` fired for a lookup whose copy read was taken by a
       repair of another set, and ``a_inject_held_until_done`` for an
       INJ_POS write while an injection was armed. The design was right in
       both cases.
     - low
     - The first assertion leaves stolen lookups out, and a new one checks
       that they answer with a tag error and no hit. The second holds only
       the target, copies and flips, and a new one checks that the
       positions change only on an INJ_POS write.
     - ``tag_upset_stolen_lookup``, ``inject_pos_rewrite_armed``
   * - 95
     - ``stv_fifo`` raised ``push_ready_o`` in reset, so a push offered then
       was lost.
     - low
     - The ready comes from a reset flop and is low in reset and in the
       first cycle after it.
     - ``unit-fifo``
   * - 96
     - The store pipe kept the default 30% input delay on ``lookup_rsp_i``
       and ``txop_ready_i`` when timed alone, while the senders used 60% of
       the period, so the budgets did not compose.
     - low
     - ``syn/budgets.tcl`` gives both inputs the 40% of the load pipe.
     - ``make synth-budget-req_store_pipe``
   * - 97
     - A real upset of the valid flop of a modified line between two writes
       left a dirty line that read as invalid. The lookups missed it, the
       victim read showed it invalid and no writeback followed, so its data
       was lost. The fix of row 92 undid only an injected flip, which comes
       with a write, so no injection test could reach the case.
     - high
     - A word that fails parity is taken as valid when two of its valid,
       dirty and exclusive bits are set, by every read, the flush and the
       next-state logic of ``stv_txs`` and by the lookup replay, and the seal
       clears the dirty and exclusive bits of a word taken as invalid. A
       dirty line is exclusive, so one upset keeps a modified line valid, and
       only a clean line, whose data memory holds, can be dropped. The record
       of row 92 is removed, so an injected flip acts as a real upset
       (section 9.2 of the interface specification).
     - the 17 ``inject_state_vote`` tests, ``race_state_vote_snoop_inv``,
       ``race_state_vote_snoop_shared``, ``race_state_vote_commit``,
       ``race_state_vote_rollback``, ``unit-txs-abt`` (test_valid_upset,
       test_state_parity)
   * - 98
     - The path from the late way choice of ``stv_tag`` to its victim answer
       failed setup in ``make synth-layout``. The fix of row 93 had put the
       entry parity check of the chosen way behind the choice, and the choice
       also drove a select of some 40 answer bits per way through its buffer
       tree into the answer flops.
     - medium
     - A valid line whose snoop-copy entry fails parity is passed over like a
       held way, checked on the state words as read, and the read starts the
       repair. Only a set with no way left, or the state-word flush of that
       line, waits for the repair without an answer. Every way's state and
       tag are registered with the choice and the chosen way selects the
       answer behind the flops, so the choice ends at three way flops and the
       answer valid. The answer at the port is unchanged.
     - ``tag_victim_pass_dirty``, ``tag_victim_pass_clean``,
       ``tag_victim_pass_read_set``, ``tag_victim_pass_held_ways``,
       ``tag_victim_pass_burst``, ``tag_snoop_copy_victim``,
       ``unit-txs-abt`` (test_victim_bad_entry), ``make synth-layout``
   * - 99
     - A load's write flipped the dirty bit of a modified line in the cycle
       in which a victim request for its set was taken. The choice read the
       voted valid bit with the raw dirty bit and no error mark, which was
       set only at the next edge, so the line was evicted as clean with no
       writeback. The install then cleared the mark before the waiting flush
       could start, and a later load would have returned memory's old data
       unpoisoned.
     - high
     - Every read shows a failing word with its error mark from the cycle in
       which the word fails, in ``stv_txs`` and, after an odd injected flip,
       in the lookup replay. The install then takes the poisoned WB_FULL path
       of a marked victim.
     - ``unit-txs-abt`` (test_failing_word), ``race_state_vote_install``
   * - 100
     - An UPGRADE and an invalidate of the snoop port met on one line while a
       lookup of the set was registered. The flops cleared the exclusive bit
       but the lookup replay showed it, and ``a_lookup_word`` stopped the unit
       bench. An UPGRADE that reached a shared line taken as invalid also set
       its exclusive bit, which left a word that a second upset could vote
       valid with the line's stale data.
     - low
     - The exclusive bit of an UPGRADE is set only on a line that stays valid
       after the cycle, and the replay takes the same term, so the UPGRADE
       loses to the invalidate and to the vote alike.
     - ``unit-txs-abt`` (test_failing_word)
   * - 101
     - A valid-bit flip was injected on a write of an exclusive clean line
       in cycle A, and a plain store whose lookup was answered in A wrote the
       line in A+1, the cycle in which the word failed. The vote dropped the
       line, and the store set the dirty bit of the invalid word and put its
       data into the bank of a line that then missed, so the store was lost
       without poison. Setting dirty only on a line that stays valid kept the
       word clean but still lost the store.
     - high
     - A store write keeps its line valid, because the store hit the line
       before the upset. The line keeps its error mark, and the store's data
       leaves with the poisoned WB_FULL. The lookup replay follows.
     - ``unit-txs-abt`` (test_failing_word), ``race_state_vote_store``
   * - 102
     - A swap-back whose owner had committed was installed clean and
       exclusive, and was made dirty by its SET_WRITE one cycle or more
       later. An upset of its valid or exclusive bit in between left one bit
       of the three, so the vote would drop a line whose committed data
       memory lacked. The window was found by reading the RTL.
     - high
     - ``line_update_t`` has a dirty field, and every swap-back is installed
       dirty through it. ``stv_txs`` takes the install's dirty bit instead of
       its W bits.
     - ``unit-mshr`` (every swap-back install is checked dirty)
   * - 103
     - A fill into the set of line A, the oldest way, was released three or
       four cycles before a tracked load of A whose write took a flip of the
       valid, dirty or exclusive bit. The install evicted A as an ordinary
       victim. A modified A left as an unpoisoned WB_FULL with its data, and
       an exclusive clean A with a flipped dirty bit, which the vote takes as
       valid, was dropped. The test expected the poisoned WB_FULL of every
       line taken as valid. Memory kept the right data in every round.
     - none
     - No design change. The victim was chosen before the word failed and
       the upset does not touch the line's data, so the install evicts the
       line as its answer showed it and clears the mark (section 8 of the
       interface specification). The sweep accepts that outcome from the
       fill's last data beat until A leaves, and checks every unpoisoned word
       that leaves against the serial image.
     - ``race_state_vote_install`` (seeds 11 to 13)
   * - 104
     - ``stress_marked_copies`` flipped the parity bit of the state word of a
       shared line, on an SNP_SHARED downgrade at seed 12 and on a shared
       install at seed 13. The line was dropped with nothing written back
       and fetched again, and the test expected every logged line to leave
       poisoned.
     - none
     - No design change. A word with only its valid bit of the three set is
       taken as invalid. The fabric monitor of the test now follows what the
       L1 holds of each line, and a line held shared when its word failed
       must leave neither a WB_FULL nor poisoned snoop data before its next
       fill.
     - ``stress_marked_copies`` (seeds 12, 13 and 16)
   * - 105
     - The unit bench inverted a state flop between edges with both threads
       in a transaction. ``stv_txs`` requested the TXS_PARITY aborts one
       cycle after the flops first held the failing word, because only the
       check of the stored words sees an upset between writes, and
       ``a_parity_reported_at_once`` stopped the run at every seed.
     - low
     - No design change. An abort in the upset cycle would put the parity
       check of every state word in front of the flash outputs of
       ``stv_abt`` (known issue 15 of the project overview). The assertion
       now holds for a word written failing, ``a_parity_aborts_both`` covers
       an upset between writes one cycle later, and the bench expects that.
     - ``unit-txs-abt`` (test_valid_upset)
   * - 106
     - Behind a load whose word needs correction, a load accepted in T+2 on
       the same port with no load in T+1 returned the data of a store
       accepted in its own cycle, of either thread. The held T+1 load runs
       its T+1 one cycle late and took the store buffer answer of the cycle
       after, when that store had been performed. The guard covered only a
       store of the load's own thread, and only when a load sat in T+2
       during the hold.
     - high
     - The late T+1 load keeps the buffer's T+1 answer of its late cycle for
       T+2, which leaves out exactly the store performed in that cycle, and
       its sibling-conflict check does not count that store. Making the
       store give way instead was tried and dropped, because a sibling store
       run again was then missed by loads accepted after it
       (``race_hold_store_sibling``).
     - ``hold_late_t2_own``, ``hold_late_t2_sibling``, ``hold_late_poison``,
       ``hold_late_port1``, ``hold_late_sibling_tx``, ``race_hold_*``
   * - 107
     - Both load ports read an uncorrectable word of one clean line in one
       cycle and held together. The T+1 probe of a holding port is low, so
       neither saw the other, and both sent an invalidate of the line in the
       next cycle. ``a_one_update_per_line`` and ``a_loads_share_reads``
       stopped the run.
     - medium
     - Each load pipe publishes its pending correction and line from flops,
       and port 1 leaves the invalidate to port 0 when port 0 corrects the
       same line. Port 1's load replays, as when another port touches the
       line.
     - ``correction_both_ports_invalidate``
   * - 108
     - ``make synth-budget-txs`` failed at WC after the state-word vote was
       added to the lookup replay of ``stv_txs_lookup``. The vote sat behind
       the registered flash, the wipe and the injected flip on the way to
       ``state_o``, and the single flip register drove every replay.
     - low
     - The valid, dirty and exclusive bits are formed with their flip and
       vote for a kept and for a wiped line, and the wipe only selects. The
       injected flip is registered per way, because one shared flip register
       fed every way of every read port. The module was proved equal to its
       earlier form by a yosys miter with temporal induction, at the default
       and the layout configuration.
     - ``make synth-budget-txs``, ``unit-txs-abt``, ``inject_state_vote_*``
   * - 109
     - ``make synth`` at full size failed at WC from the commit flop of a
       thread through the rollback invalidate of the next-state planes and
       the 1,024-line search for the lowest marked line to the flush
       request of ``stv_txs``.
     - medium
     - A rollback never invalidates a line that keeps its error mark, so the
       search runs on planes without the flash. The one line whose mark can
       depend on it, an injected error bit set in the cycle of a rollback
       that invalidates the line, is weighed against the search result
       after the flash. The new request was proved equal to the old one by a
       combinational SAT proof over every state at the default and the
       layout configuration.
     - ``make synth``, ``copy_wait_flush``, ``meet_a_flush_store``,
       ``inject_state_*``
   * - 110
     - A load pipe timed alone has no time from ``thread_state_i`` to
       ``ld_rsp_o``, because the response of a tracked load was gated by the
       liveness of its transaction in the cycle it leaves.
     - medium
     - ``stv_abt`` flags the cycle in which a transaction aborts or closes,
       one edge before doomed, the notification and ``active`` change. The
       pipes register the liveness a cycle ahead and hold the final status,
       with LD_ABORTED and zero data applied, in the response flops.
     - ``race_note_load_*``, ``perf_abort_latency_*``, ``make pnr-req_load_pipe1``
   * - 111
     - The committed-line search of a miss ran combinationally through
       ``stv_wb`` and ``stv_sig`` and back into the MSHR file in one cycle.
     - medium
     - Both buffers answer from flops in the cycle after the address, which
       the pipes' miss flops give in the miss cycle, so the REQ still leaves
       in T+5. The MSHR file adds the line offered to the writeback buffer,
       a committed victim-buffer insert and the speculative entries whose
       owner commits in the answer cycle. An entry that leaves meanwhile
       still counts, which only makes the miss wait for its poll. No test
       reaches the three additions (README known issue 24).
     - ``mshr_miss_request_latency``, ``race_miss_*``, ``vb_committed_miss``,
       ``unit-mshr``
   * - 112
     - The install's line-state update, eviction and inserts were formed
       combinationally from the flash and the snoop set locks of their own
       cycle.
     - medium
     - They leave flops, chosen one cycle ahead from the set locks that
       cover the cycle they leave in and from the flashes of the choice
       cycle. A flash in the cycle they leave in is applied by ``stv_txs``,
       ``stv_sig`` and the victim buffer as for any update of that cycle. A
       written victim's buffer insert is offered first and its update
       follows once the buffer took it, under the line lock.
     - ``unit-mshr``, ``install_*``, ``race_flash_victim_*``,
       ``random_agents8_inject``
   * - 113
     - The store pipe's query of a pending load in the miss table ran
       combinationally from its S2 line to the answer.
     - low
     - The store pipe asks with its S1 line and the table registers the
       answer from its state after the edge and the load misses sent in the
       S1 cycle.
     - ``unit-miss-table``, ``race_store_miss_*``, ``miss_burst_overflow_stores``
   * - 114
     - The lookup answer of ``stv_tag`` waited for the parity tree of the
       tag entries after the macro read.
     - low
     - Each copy compares the macro word ahead of the read hold and the
       write bypass, and a way matches when its tag and its parity bit equal
       the lookup tag and that tag's registered parity, which is the old
       term. Only the tag error waits for the parity tree.
     - ``inject_tag_parity``, ``tag_*``, ``race_tag_parity_*``
   * - 115
     - ``state_o`` of ``stv_txs`` left the replay of the read cycle's
       updates behind its flops, under the 80/20 split.
     - low
     - The lookup and side reads take their set's words from the next-state
       planes, with the vote, the error mark and the parity result, and
       register them, so ``state_o`` leaves flops. The new form was proved
       equal to the old one by temporal induction at the formal and the
       layout configuration. The proof at the default configuration did not
       finish.
     - ``unit-txs-abt``, ``inject_state_vote_*``, ``race_state_vote_*``
   * - 116
     - A store that entered the store pipe in its acceptance cycle gave way
       to a tracked sibling load accepted in the next cycle, so the load was
       ordered first, returned the old value and aborted its transaction.
     - medium
     - The store carries a flag from S0 that it entered at acceptance, and
       the T+1 probe of each load pipe flags a load accepted from the core in
       the cycle before. Such a store performs in the load's T+1 cycle, and
       the load takes its data and its W bit in T+2. A late or woken load
       still makes the store give way.
     - ``hold_late_tracked``, ``hold_late_tracked_port1``,
       ``order_store_ahead``, ``order_store_then_load``,
       ``race_sibling_store_load``, ``review_order_held_store``
   * - 117
     - A woken tracked load compared its 8-bit transaction sequence number
       with the thread's, which matches again after 256 TXBEGINs, so a load
       of an aborted transaction answered LD_OK and set R in the open one.
     - high
     - Each load pipe keeps a live bit per thread and load id for a taken
       tracked miss, set at the miss acceptance and cleared by the thread's
       end flag, and a woken load takes its liveness from it. The MSHR
       targets keep their tracked flag, which the rollback clears.
     - ``seq_wrap_waiting_load``, ``seq_wrap_waiting_store``,
       ``review_miss_live``
   * - 118
     - A store that entered the pipe at acceptance and runs again because
       the store data buffer is full is ordered behind a sibling load
       accepted in the next cycle.
     - medium
     - Not fixed (README known issue 27). The result stays serializable,
       but the wrong transaction aborts.
     - ``review_order_sdb_full`` (known failure)
   * - 119
     - The error flush search of ``stv_txs`` read the line-state updates of
       its own cycle, which put the MSHR line lock and the store pipe's S2
       outcome in front of a 1,024-line search.
     - medium
     - The search reads the state flops. The registered request takes the
       lower of the line named and the lowest other marked line, and leaves
       out either one that an install, an invalidation, a tag kill or an
       injection reaches in the cycle. A new mark is named one cycle later
       than before.
     - ``unit-txs-abt``, ``copy_wait_flush``, ``meet_a_flush_store``,
       ``stress_marked_copies``, ``inject_state_*``, ``race_state_vote_*``
