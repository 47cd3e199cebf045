# Test failures on the current RTL

Each entry gives the stimulus, the expected result, what was seen, and the
rule of the specification (doc/interface.rst) by section. Reproduce with
`./vstv --test NAME --seed 11`, and add `--verbose --keep-going` for a trace
of every port event and every failure instead of the first.

1. Tracked miss load answered OK after its abort note
   (random_alone, random_agents4, random_agents8_hot, random_backpressure,
   reset_mid_traffic).
   Stimulus: thread 0 TXBEGIN, then a tracked load that misses (cycle 480 in
   random_alone), then a sibling load of a line in thread 0's write set,
   which aborts thread 0 (abort_valid_o[0] at cycle 555, CONFLICT_SIB).
   Expected: the load's response, which leaves at cycle 561, is LD_ABORTED.
   Seen: LD_OK with data.
   Rule: section 5.2 (a tracked load returns LD_ABORTED when its response
   leaves in or after the cycle of the abort note) and section 8 (an abort and
   a tracked fill: the loads of the aborted transaction return LD_ABORTED).

2. DATA_POISON not counted (poison_fill).
   Stimulus: a load miss whose fill arrives on RDAT with every poison bit set.
   Expected: the load returns LD_POISON and CNT_ERR_DATA_POISON (0x10C) counts
   the poisoned words, and ERR_STATUS stays empty.
   Seen: LD_POISON, but CNT_ERR_DATA_POISON reads 0.
   Rule: sections 9.3 and 9.5.

3. PREADY low out of reset when no access is made (regs_pready_idle,
   reset_first_cycle_access).
   Stimulus: reset, then no APB access, and in the second test an access whose
   access phase is the first cycle after reset.
   Expected: PREADY high in every cycle out of reset, including the first
   cycle after reset, with PRDATA of ID (0x5354_0100) for the access.
   Seen: PREADY low in idle cycles, and low with PRDATA zero in the first
   cycle after reset.
   Rule: sections 10.1 and 11.

4. Load overlapping a parked store of its own thread is not replayed
   (load_after_parked_store).
   Stimulus: thread 0 stores to a line that is not in the cache (the store
   parks on its miss) and loads the same word in the next cycle.
   Expected: LD_REPLAY while the store is parked.
   Seen: the load joins the miss and returns LD_OK after the fill, with no
   LD_REPLAY. The data is right. Sections 4.3 and 4.4 both speak to this case,
   so the specification may need to say which one applies.
   Rule: section 4.4, case 4.

5. RTL assertion a_no_bits_on_invalid in stv_txs (progress_one_line).
   Stimulus: both threads and seven agents run constrained read-modify-write
   transactions on one line (0x8000_1000).
   Seen: `stv_txs.sv: Assertion failed in stv_tb.u_dut.u_txs.a_no_bits_on_invalid`
   at simulation time 7560 (cycle 3780).

6. A load issued again after LD_REPLAY misses its own thread's earlier store,
   and the committed store is then lost (progress_one_line, seen with
   --keep-going).
   Stimulus: thread 0 TXBEGIN; in one cycle (14169) a tracked load of
   0x8000_1000 and a tracked store of 0x8c54ee2d9eab4ead to the same word;
   the load returns LD_REPLAY and is accepted again at 14173 while the store
   waits for an UPGRADE.
   Expected: the load accepted at 14173 returns the store's data
   0x8c54ee2d9eab4ead (or LD_REPLAY while the store is parked), and after the
   OK TXEND at 14296 every later load sees the committed store.
   Seen: the load returns 0x5788a7c2bb165329 (the pre-store value), the TXEND
   returns OK, and the next transaction's load at 14301 again returns
   0x5788a7c2bb165329.
   Rule: section 4.2 (a load sees every store of its own thread accepted in an
   earlier cycle) and section 6.1 (commit waits until every earlier store is
   performed and written into its bank).

7. SNP_INV of a line read by a tracked load does not abort the reader
   (progress_one_line).
   Stimulus: thread 0 TXBEGIN, tracked store of 0x264f2abd3ea4e097 to
   0x8000_1000, then a tracked load of that word accepted at 17378 (LD_OK at
   17381 with the store's data), then TXEND accepted at 17382. While the
   TXEND waits for the store, SNP_INV id 61 of line 0x8000_1000 arrives at
   17599 outside any RETRY window and is answered SRSP_ACK_DATA at 17609.
   Expected: thread 0 aborts with CONFLICT_EXT and TXEND returns ABORTED.
   Seen: TXEND returns OK at 17742. The load took its data from the thread's
   own store while that store still waited for its line (entry 4), which may
   be why no R bit was set.
   Rule: section 5.3 (SNP_INV on a read-set line aborts the holder) and
   section 4.4, case 4.

8. A load and a store of one missing line in one cycle send RD_SHARED
   (meet_two_misses_one_line).
   Stimulus: thread 1 loads 0x8008_2040 on port 0 and thread 0 stores to
   0x8008_2048 in the same cycle (109), with the line not in the cache.
   Expected: one MSHR and one RD_UNIQUE.
   Seen: one RD_SHARED. The home node granted the line exclusive, so the
   store then completed without further traffic.
   Rule: section 8, row "Two misses to one line in one cycle".

9. An escalated L1 transaction needs a sixth attempt (progress_one_line, seen
   with --keep-going).
   Stimulus: both threads and seven agents run constrained read-modify-write
   transactions on line 0x8000_1000 for 150,000 cycles.
   Expected: every escalated transaction commits within 5 attempts.
   Seen: 740 escalated L1 commits, the worst after 6 attempts. Entries 6 and 7
   are seen in the same run and may be the cause.
   Rule: section 12, progress target.

10. A state word with bad parity is never reported (inject_state_parity,
    inject_state_parity_abort).
    Stimulus: INJ_POS.POS0 = 8 (the parity bit), INJ_CTRL = ARM, TARGET STATE,
    FLIP 01; then a tracked load of a resident line (sets R), or a tracked
    store to it (sets W). IRQ_STATUS.INJ_DONE rises, so the flip was made.
    Then the outermost TXEND (commit flash), or TXABORT (abort flash), of the
    thread, with the sibling in a transaction.
    Expected: the flash finds the parity error, both threads abort with
    TXS_PARITY (the TXEND returns ABORTED), CNT_ERR_STATE_PARITY counts 1 and
    the line is written back as WB_FULL with every poison bit set.
    Seen: TXEND returns OK, the sibling is not aborted, the counter stays 0
    and no poisoned writeback leaves.
    Rule: sections 8 (row "An upset W bit during a flash"), 9.2 and 9.6.
