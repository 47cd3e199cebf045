# Test failures on the current RTL

Each entry gives the stimulus, the expected result, what was seen, and the
rule of the specification (doc/interface.rst) by section. Reproduce with
`./vstv --test NAME --seed 11`, and add `--verbose --keep-going` for a trace
of every port event and every failure instead of the first.

1. The hit-throughput target is missed (perf_hit_throughput).
   Stimulus: both threads inside one long transaction each, a load offered on
   both load ports and a store on the store port in every cycle, all hits,
   over a 20,000-cycle window.
   Expected: at least 1.9 loads and 1 store per cycle (the targets of the
   requirements).
   Seen: 1.891 loads and 0.981 stores per cycle, with 1,306 port-1
   bank-conflict replays (section 4.4, case 1) and 386 cycles in which
   neither thread had a store ready because both store queues waited behind
   clean copies (section 6.3).

2. The miss bandwidth is below 8 B per cycle (perf_miss_bandwidth).
   Stimulus: a stream of load misses with 16 MSHRs busy at a 128-cycle
   fabric latency.
   Expected: 8 B per cycle.
   Seen: 7.672 B per cycle. Each MSHR use takes 133.5 cycles, 129.35 of them
   from the REQ to the last RDAT beat (section 7.1) and 4.17 in the L1.

3. A line marked while its clean copy is under way still leaves unpoisoned
   (copy_marked_line).
   Stimulus: thread 1 reads dirty line Y and then stores to it, so the store
   needs a clean copy. A flipped parity bit goes into Y's state word, and a
   swept number of cycles after the store thread 1 is aborted by TXABORT or
   by a snoop of a line Z that it has read, so the abort flash finds the
   upset and marks Y.
   Expected: once Y is marked it leaves only as a WB_FULL with every word
   poisoned, and a copy already under way sends no WB_KEEP_EXCL (sections
   6.3 and 9.2, and the section 8 row on a state-word flush and a clean
   copy).
   Seen: with the snoop abort 5 cycles after the store, Y was marked in
   cycle 16,065 and its unpoisoned WB_KEEP_EXCL left in cycle 16,066, ahead
   of the poisoned WB_FULL in cycle 16,117 (seed 11).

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
| store_drain_busy_banks | a whole-line read, and then an eviction, waited over 3,000 cycles for a store data buffer entry whose bank both load ports read in every cycle (section 8) |
| fabric_resend_after_rest, fabric_token_release_late_resend | a resend still waiting for a credit when its request took its answer left after the id had rested, and the repeated answer was taken by the next request on the id (section 7.6) |
| mshr_upgrade_invalidate_sweep | an UPGRADE allocated in the cycle its shared line was invalidated, or the cycle after, was not marked lost, and its GRANT_E made the line that took the way exclusive (section 8) |
| model_grant_id_rest_new_miss | a miss of another line waited up to FAB_TIMEOUT cycles behind an id resting after a resend (section 7.6) |
| copy_wait_snoop | a clean-copy request waiting for the copy engine sent WB_KEEP_EXCL after a snoop had invalidated or downgraded its line (section 6.3) |
| copy_wait_flush | a clean-copy request waiting for the copy engine still sent WB_KEEP_EXCL after its thread aborted on a state-word parity error of its line, ahead of the poisoned WB_FULL (sections 6.2, 6.3 and 9.2) |
| inject_state_parity | the test read the counters before the flush's poisoned writeback had left the L1 (a test fault, fixed in the test) |
| evict_write_set_victim_buffer | a load of a line draining from the victim buffer was not answered within 20,000 cycles (seen once, not reproduced since) |
| copy_data_error | a double-bit error found by a clean copy in a dirty line left poisoned on WDAT but stayed unpoisoned in the bank, so the next load of the word logged DATA_UE a second time (sections 9.2 and 9.3) |

4. Two installs waiting in one held set stop fills into other sets
   (install_held_ways).
   Stimulus: every line of a set is dirty. 16 clean copies fill the
   writeback buffer and their RSP_COMP is held. A copy of L6 is under way
   and one of L7 waits, and stores hold L0 to L5. A miss into the set is
   filled and waits. 200 cycles later a second miss goes into the same set,
   then a miss into an empty set, which needs no victim and no writeback
   entry.
   Expected: the fill of the empty set is installed while the held set
   waits (section 4.3, a held line delays only installs into its own set,
   and section 8, a full writeback buffer delays only the work that needs
   an entry).
   Seen: it is answered 395 to 397 cycles after its fill, once the
   writebacks are released. With the second miss sent to another set
   instead, it is answered in 34 cycles.
