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
| ecc_partial_store_uncorrectable, ecc_line_read_single_bit | the first-error log kept no address for a data error, ADDR_VALID low (section 9.5) |
| tag_parity_all_copies | the ECC abort for a tag error in every copy had conflict_valid low, and the log kept no address (sections 5.8, 9.2 and 9.5) |
| pipe_superseded_copy_snoop | an SNP_INV of a shared clean line whose superseded clean copy was still in flight was answered SRSP_ACK without data (section 7.4) |
| evict_write_set_victim_buffer | a load of a line draining from the victim buffer was not answered within 20,000 cycles (seen once, not reproduced since) |
