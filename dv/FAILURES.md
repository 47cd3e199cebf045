# Test failures on the current RTL

Each entry gives the stimulus, the expected result, what was seen, and the
rule of the specification (doc/interface.rst) by section. Reproduce with
`./vstv --test NAME --seed 11`, and add `--verbose --keep-going` for a trace
of every port event and every failure instead of the first.

1. A state word with bad parity is not written back poisoned
   (inject_state_parity, inject_state_parity_abort).
   Stimulus: INJ_POS.POS0 = 8 (the parity bit of the state word), INJ_CTRL =
   ARM, TARGET STATE, FLIP 01; then a tracked load of a resident clean line
   (sets R), or in the second test a tracked store to it (sets W), with the
   sibling thread in a transaction. IRQ_STATUS.INJ_DONE rises.
   Expected: both threads abort with TXS_PARITY, CNT_ERR_STATE_PARITY counts
   1, and the line is written back as WB_FULL with every poison bit set and
   then invalidated.
   Seen: both threads abort with TXS_PARITY and the counter counts, but no
   WB_FULL (and no WDAT beat) leaves for the line.
   Rule: section 9.2 (state word parity row) and section 8 (row "An upset W
   bit during a flash").

2. The first-error log keeps no address for data and tag errors
   (ecc_partial_store_uncorrectable, ecc_line_read_single_bit,
   tag_parity_all_copies).
   Stimulus: ERR_STATUS is cleared by writing 1 to VALID. Then one of three
   errors is raised. In the first test a double-bit DATA injection (POS0 = 5,
   POS1 = 66, FLIP 11) lands in a tracked full store to word 0x8006_0008 of a
   resident line, and a tracked 1-byte store merges into that word. In the
   second a single-bit DATA injection (POS0 = 17) lands in a store to word
   0x8006_1010 of a dirty line, which is then evicted by loads of 16 other
   lines of its set. In the third a TAG injection of the parity bit (POS0 =
   31, COPIES 1111) lands in the fill of line 0x8006_2000 read by a
   transaction.
   Expected: ERR_STATUS.VALID and ADDR_VALID set with CLASS DATA_UE, DATA_CE
   or TAG_PARITY, and ERR_ADDR holding the word address 0x8006_0008 or
   0x8006_1010 for the data errors and the line address 0x8006_2000 for the
   tag error.
   Seen: CLASS and UNIT are right (ERR_STATUS 0x0011_0221, 0x0032_0211 and
   0x0000_0141), but ADDR_VALID is low and ERR_ADDR_LO and ERR_ADDR_HI read 0.
   Every other check of the first two tests passes: the owner aborts with ECC
   and its conflict address, DATA_UE or DATA_CE counts exactly 1, the
   written-back word is corrected and the pre-transaction word is read back
   after the abort.
   Rule: section 9.5 (the address is the word address for data errors and the
   line address otherwise, and ADDR_VALID is low only for a state-word error
   found by a flash, a signature error or a token request).

3. An ECC abort raised by a tag error in every copy carries no conflict
   address (tag_parity_all_copies).
   Stimulus: as in entry 2 for the third test. The reissued fill load of the
   tracked reader finds the bad tag, returns LD_REPLAY and then LD_ABORTED,
   and the abort note gives cause ECC.
   Expected: the TXEND after the abort returns TX_ABORTED, cause ECC,
   conflict_valid high and conflict_addr 0x8006_2000. CNT_ERR_TAG_PARITY
   counts 1 and CNT_ERR_TAG_FATAL does not move, because the line is clean.
   Seen: status, cause and both counters are as expected, but conflict_valid
   is low.
   Rule: section 9.2 (tag parity in every copy) and section 5.8
   (conflict_valid is high for ECC, with the address of the line with the
   error).

## Seen on earlier RTL, passing now

The cases below failed on the RTL of earlier in the day and pass on the
current RTL. Their tests stay in the suite.

| Test | Case |
|---|---|
| random_alone and the other random runs | a tracked miss load answered LD_OK in or after the cycle of its abort note (section 5.2) |
| poison_fill | CNT_ERR_DATA_POISON stayed 0 for poisoned fill words (section 9.3) |
| regs_pready_idle, reset_first_cycle_access | PREADY low out of reset without an access (section 10.1) |
| load_after_parked_store | a load overlapping a parked store of its thread returned without LD_REPLAY (section 4.4, case 4) |
| progress_one_line | assertion a_no_bits_on_invalid in stv_txs; a load issued again after LD_REPLAY missed its thread's earlier store, and that committed store was lost (sections 4.2, 6.1); an SNP_INV of a read line did not abort (section 5.3) |
| meet_two_misses_one_line | a load and a store to one missing line in one cycle sent RD_SHARED (section 8) |
| evict_write_set_victim_buffer | a load of a line draining from the victim buffer was not answered within 20,000 cycles (seen once, not reproduced since) |
