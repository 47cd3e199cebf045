# Silverton-HTM

Silverton-HTM is the L1 data cache of one core with two hardware threads and
hardware transactional memory. It holds 64 KiB in 128 sets of 8 ways with
64-byte lines, tracks a read set and a write set per thread on every line,
keeps evicted read-set lines in a 1,024-bit H3 signature per thread and
evicted write-set lines in a 32-line victim buffer, protects data with SECDED
and escalates a constrained transaction that keeps aborting through a
system-wide token.

The interface is specified in `doc/interface.rst`, the microarchitecture in
`doc/microarchitecture.rst`, the SECDED and hash codes in `doc/ras_codes.rst`
and the protocol models in `doc/protocol_model.rst`. The register map for
software is `sw/stv_regs.h`.

## Block diagram

The units of `stv_top` are shown below. The double lines stand for the
connections between the units, which are listed in the table that follows.

```
     load 0, load 1          store, TX ops                TX rsp, abort notes
          ^ |                     |                               ^
          | v                     v                               |
   +------+-+---------------------+---+   TX ops, aborts   +------+-----------+
   |             stv_req              |------------------->|     stv_abt      |
   | 2 load pipes, store pipe, store  |<-------------------| commit, abort,   |
   | queues, store data buffer        |  thread state,     | causes, token    |
   +-----------------+----------------+  flash, TX rsp     +-----+-------+----+
                     |                                           |       |
   ==================+===========================================+===+   |
     |            |             |            |                       |   |
+----+----+  +----+-----+  +----+------+  +--+-------+               |   |
| stv_tag |  | stv_data |  |  stv_sig  |  | stv_txs  |               |   |
| 4 tag   |  | 16 banks,|  | signatures|  | state    |               |   |
| copies, |  | SECDED,  |  | victim    |  | words,   |               |   |
| PLRU    |  | scrubber |  | buffer    |  | R/W bits |               |   |
+----+----+  +----+-----+  +----+------+  +--+-------+               |   |
     |            |             |            |                       |   |
   ==+============+=============+============+=======================+   |
     |                     |                    |                        |
+----+-----------+  +------+---------+  +-------+--------+               |
|    stv_mshr    |  |     stv_wb     |  |    stv_snp     |               |
| 16 MSHRs,      |  | 16 writebacks  |  | snoop queue,   |               |
| install buffer,|  | and clean      |  | conflicts,     |               |
| copy engine    |  | copies         |  | RETRY          |               |
+----+-----------+  +------+---------+  +-------+--------+               |
     | REQ, RSP, RDAT      | REQ, WDAT, COMP    | SNP, SRSP, data        | token
+----+---------------------+--------------------+------------------------+----+
|                                  stv_fab                                    |
|   credits, ids, timeouts and resends, reset handshake, registered ports     |
+-------------------------------------+---------------------------------------+
                                      |
          out: REQ, WDAT, SRSP, snoop credits, fab_reset_o
          in:  RSP, RDAT, SNP, REQ, WDAT and SRSP credits

+--------------+                      +----------------+
|   stv_ras    |<--> APB, irq_o       |  stv_rst_sync  |<-- rst_ni
| registers,   |                      | reset of every |
| error log,   |                      | unit           |
| counters,    |                      +----------------+
| injection    |
+--------------+
```

The connections of each unit to the others are given in the following table.
Line-state updates are sent by `stv_req`, `stv_data`, `stv_mshr` and
`stv_snp`, and every update port is read by `stv_tag`, `stv_txs`, `stv_mshr`
and `stv_wb`. `stv_rst_sync` drives the reset of every unit.

| Unit | Sends (receiving units) |
|---|---|
| `stv_req` | TX operations and empty store queues (`stv_abt`), lookups of the load and store pipes (`stv_tag`, `stv_sig`), load bank reads, dropped bank reads of interlocked lines and store data buffer reads and writes (`stv_data`), store data buffer slots (`stv_data`, `stv_tag`), misses and clean-copy requests (`stv_mshr`), accesses in flight (`stv_snp`) |
| `stv_abt` | thread state (`stv_req`, `stv_data`, `stv_txs`, `stv_sig`, `stv_mshr`, `stv_snp`), commit and abort flashes (`stv_req`, `stv_data`, `stv_txs`, `stv_sig`, `stv_mshr`, `stv_wb`, `stv_snp`, `stv_fab`), TX responses and store wakes (`stv_req`), token requests (`stv_fab`), transaction events (`stv_ras`) |
| `stv_tag` | lookup results (`stv_req`, `stv_mshr`, `stv_snp`), victim choices (`stv_mshr`), state-word reads, tag kills and located lines (`stv_txs`), answers to the scrubber's tag reads (`stv_data`) |
| `stv_data` | ECC results, corrected words, buffer drains, bank steals and scrub wakes (`stv_req`), the scrubber's set and way (`stv_tag`, `stv_txs`), the scrubber's line lock (`stv_req`, `stv_sig`, `stv_snp`) |
| `stv_txs` | state words (`stv_tag`), TXS_PARITY aborts and the parity error that turns a commit flash into a rollback (`stv_abt`), read-set inserts of invalidated lines (`stv_sig`), state-word error flushes (`stv_mshr`), line locate requests (`stv_tag`), the scrubbed line's state (`stv_data`) |
| `stv_sig` | victim-buffer lookup results (`stv_req`, `stv_mshr`, `stv_snp`), signature hits (`stv_req`, `stv_snp`), victim-buffer reads (`stv_mshr`, `stv_snp`), committed entries of a missing line (`stv_mshr`), victim-buffer drains (`stv_wb`) |
| `stv_mshr` | miss accepts, load and store wakes and installed lines (`stv_req`), victim requests (`stv_tag`), whole-line reads and install writes (`stv_data`), signature and victim-buffer inserts and reads (`stv_sig`), writeback and clean-copy allocations (`stv_wb`), writeback searches (`stv_wb`, `stv_sig`), line locks (`stv_req`, `stv_data`, `stv_sig`, `stv_snp`), REQ (`stv_fab`) |
| `stv_wb` | writeback search hits (`stv_mshr`), lookup hits and entry data (`stv_snp`), writeback REQ and WDAT (`stv_fab`) |
| `stv_snp` | lookups (`stv_tag`, `stv_sig`), whole-line reads (`stv_data`), victim-buffer reads (`stv_sig`), lookups and data reads (`stv_wb`), line locks (`stv_req`, `stv_data`), set locks (`stv_mshr`), store wakes (`stv_req`), SRSP, snoop data and snoop credits (`stv_fab`), RETRY events (`stv_ras`) |
| `stv_fab` | RSP, RDAT, resting ids and fatal timeouts (`stv_mshr`), writeback completions and fatal timeouts (`stv_wb`), SNP (`stv_snp`), token grants and releases (`stv_abt`) |
| `stv_ras` | error injection (`stv_data`, `stv_tag`, `stv_txs`, `stv_sig`), control registers (`stv_data`, `stv_fab`) |

Abort requests reach `stv_abt` from `stv_req`, `stv_data`, `stv_sig`,
`stv_mshr` and `stv_snp`, and error events reach `stv_ras` from `stv_data`,
`stv_tag`, `stv_txs`, `stv_sig`, `stv_mshr`, `stv_wb` and `stv_fab`.
Injection completions reach `stv_ras` from `stv_data`, `stv_tag`, `stv_txs`
and `stv_sig`, whose victim buffer shares the signature unit's handshake.

## Layout

The folders of the repository are listed in the following table.

| Folder | Contents |
|---|---|
| `rtl/` | one folder per unit, `rtl/common` for the package, RAM wrappers, SECDED, H3 hash, FIFO, credit counter and reset synchronizer, and `rtl/stv.f` listing the files |
| `dv/` | the C++ Verilator harness (`dv/harness`), its testbench top (`dv/tb`), test cases and the test list (`dv/tests`), the known failures, unit testbenches (`dv/unit`), the mutant table (`dv/mutants`), coverage scripts (`dv/coverage`) and the gate-level testbench (`dv/gate`) |
| `formal/` | SymbiYosys proofs |
| `model/` | Murphi models of the protocol and of the snoop, commit and abort pipeline |
| `syn/` | OpenROAD flow configuration for ASAP7, constraints, elaboration and timing scripts |
| `sw/` | register header |
| `scripts/` | generator of the H3 hash table and the mutant runner |
| `doc/` | specification, microarchitecture, codes, protocol models, design review, synthesis and sign-off results |

## Running

The test command is `make lint elab test SEED=11`. `.ci/run` runs it on a
clean clone, followed by `make coverage`, `make formal` and `make mutants`,
and ends with one line `N passed, N failed`. The EDA tools (Verilator 5.052,
slang, Yosys with read_slang, SymbiYosys, eqy) are expected on the PATH. One
random run of the harness is
`./vstv --seed 11 --agents 8 --conflict 0.2 --inject 1e-3` after `make vstv`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default and layout builds |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop or a multiply driven net |
| `make test SEED=11` | unit tests and every top-level test, ending with `N passed, N failed` |
| `make coverage` | line, branch and cover-point coverage of the RTL over the top-level tests |
| `make formal` | SymbiYosys proofs: commit atomicity (`formal-abt`) and no two MSHRs for one line (`formal-mshr`) |
| `make mutants` | the 32 one-line deliberate test faults of `dv/mutants/mutants.tsv`, each on a copy of the tree |
| `make model` | the Murphi models in rumur (outside CI; apt package `rumur`) |
| `make synth`, `make synth-layout` | the OpenROAD flow's synthesis on ASAP7 at full size and at the layout configuration (outside CI; `doc/synthesis.rst`) |
| `make synth-budget-NAME` | one unit alone at the default configuration, timed against the inter-unit port budgets (outside CI; `doc/synthesis.rst`) |
| `make pnr`, `make pnr-NAME` | every unit and submodule of `PNR_UNITS` and `PNR_SUBUNITS`, `PNR_JOBS` (2) at a time, or one, at the layout configuration through routing, failing when any layout misses or leaves a figure out (outside CI; `doc/synthesis.rst`) |
| `make pnr-table` | the layout table of every laid-out unit, failing on any missing report |
| `make gate` | the synthesized layout netlist in Icarus, from X through reset and a miss and a hit (outside CI) |
| `make gate-harness` | the C++ harness on the synthesized layout netlist, flattened to Liberty cell functions, running `commit_basic`, `abort_restores_image` and `requirement_example` (outside CI) |

## Features

The following features are built, and each is shown by the top-level tests
named beside it, which run under `make test`.

| Feature | Top-level tests |
|---|---|
| Two load ports with a 3-cycle hit, 4 with a corrected word | `hit_load_port0`, `hit_load_port1`, `hit_both_ports_same_cycle`, `inject_single_bit` |
| Port-1 bank-conflict replay, and LD_REPLAY for a tag parity error, a load over a parked store, an uncorrectable error in a clean line, a sibling abort, a scrub action and a bank taken for a line read | `bank_conflict`, `inject_tag_parity`, `load_after_parked_store`, `review_upgrade_after_ue_invalidate`, `sibling_load_hits_write_set`, `scrub_invalidate_load_replay`, `line_read_bank_steal` |
| One store port with a store queue per thread, and partial stores merged in the store data buffer | `hit_store`, `meet_full_store_queue`, `ecc_partial_store_uncorrectable` |
| Flat nesting to depth 15, suspend and resume, doomed transactions, explicit abort with a code | `nest_depth_15`, `nest_overflow`, `nest_overflow_suspended`, `suspend_resume`, `doomed_access`, `abort_explicit` |
| TXSTAT with cause, code, conflict address, retry hint and depth | `txstat_fields`, `abort_explicit`, `requirement_example` |
| Requester-wins conflicts on the R and W bits for sibling loads and stores, own untracked stores and snoops | `sibling_store_hits_read_set`, `sibling_load_hits_write_set`, `self_conflict`, `snoop_shared_read_set`, `snoop_shared_write_set`, `snoop_inv_write_set` |
| Conflicts found in the signatures, the victim buffer and accesses in flight | `evict_read_set_snoop_evicted_line`, `review_two_installs_w_victim_snoop`, `review_swap_back_snoop`, `sibling_same_cycle` |
| Commit, and an abort note within 12 cycles of snoop accept at write sets of 1 and 400 lines | `commit_basic`, `perf_abort_latency_1`, `perf_abort_latency_400` |
| A clean copy of a dirty line before its first tracked store | `abort_restores_image`, `meet_store_during_copy` |
| Stores that wait for their line's clean copy in the store data buffer, with W set and the line marked copy-pending | `copy_pending_abort`, `copy_pending_commit`, `copy_pending_merge_older`, `copy_pending_sibling_load`, `copy_pending_full_buffer`, `copy_pending_reset` |
| Stores parked on an interlock or an escalation hold run again when the cause ends, also in their own S1 or S2 cycle | `escalation_sibling_held`, `unit-core` |
| The 32-line limit of constrained transactions | `constrained_33rd_line`, `constrained_32_lines_commit` |
| Escalation through the token, with a 2,048-cycle RETRY window | `escalation_token`, `escalation_retry_window`, `escalation_sibling_held`, `progress_one_line` |
| 16 MSHRs, each request at the port in the earliest cycle that the specification allows | `perf_miss_bandwidth` (known issue 1), `mshr_miss_request_latency` |
| Misses to one line joined in one MSHR | `meet_two_misses_one_line`, `mshr_join_before_send`, `mshr_join_at_hand_over` |
| UPGRADE of a shared line, completed without a line change when the line was lost meanwhile | `meet_upgrade_invalidated`, `upgrade_lost_evicted`, `upgrade_lost_invalidated`, `mshr_upgrade_invalidate_sweep` |
| RETRY backoff | `meet_home_retry` |
| Fills through the install buffer | `perf_install_rate`, `mshr_interleaved_fills` |
| Eviction by kind into the writeback buffer, the signatures or the victim buffer | `eviction_writeback`, `evict_read_set_signature`, `evict_write_set_victim_buffer` |
| Snoops in consecutive cycles on one set, each answered with its own data and conflicts | `review_snoop_train_one_set` |
| Misses that wait for committed victim-buffer entries and writebacks of their line | `vb_committed_miss`, `pipe_committed_victim_drain_load`, `mshr_miss_during_victim_drain` |
| Fabric channels with credits and transaction ids, registered at the ports in both directions | `fabric_credit_from_flop`, `fabric_snoop_credit_in_flight`, `fabric_reset_boundary_flops` |
| One resend of a timed-out request, and an id that rests after a resend | `fabric_timeout_resend`, `fabric_timeout_fatal`, `fabric_resend_id_quarantine`, `model_grant_id_rest_new_miss` |
| The reset handshake | `reset_mid_traffic`, `reset_in_transaction`, `reset_first_cycle_access` |
| SECDED with inline correction and poison, in the data array and the victim buffer | `inject_single_bit`, `inject_double_bit_dirty`, `poison_fill`, `inject_vb_single_bit`, `inject_vb_double_bit`, `inject_errors` |
| The scrubber with its own line lock | `scrub_invalidate_load_replay`, `scrub_invalidate_store_parks`, `review_scrub_invalidate_signature` |
| Parity on tags, state words and signatures | `inject_tag_parity`, `tag_parity_all_copies`, `tag_snoop_copy_victim`, `tag_upset_stolen_lookup`, `inject_state_parity`, `inject_state_parity_abort`, `inject_state_valid_bit_tracked_load`, `inject_state_valid_bit_first_store`, `inject_sig_parity` |
| A state word that fails parity taken as valid by the vote of its valid, dirty and exclusive bits, against snoops, installs, flashes, stores and swap-back installs | `inject_state_vote_modified_dirty`, `inject_state_vote_modified_exclusive`, `inject_state_vote_modified_valid`, `inject_state_vote_modified_r0`, `inject_state_vote_exclusive_valid`, `inject_state_vote_exclusive_exclusive`, `inject_state_vote_exclusive_dirty`, `inject_state_vote_exclusive_r0`, `inject_state_vote_exclusive_parity`, `inject_state_vote_shared_parity`, `inject_state_vote_shared_valid`, `inject_state_vote_shared_dirty`, `inject_state_vote_snoop_inv_modified`, `inject_state_vote_snoop_inv_modified_dirty`, `inject_state_vote_snoop_inv_exclusive`, `inject_state_vote_snoop_shared_modified`, `inject_state_vote_ue_invalidate`, `race_state_vote_snoop_inv`, `race_state_vote_snoop_shared`, `race_state_vote_install`, `race_state_vote_commit`, `race_state_vote_rollback`, `race_state_vote_store`, `stress_marked_copies`, `inject_state_swap_back_committed_valid`, `inject_state_swap_back_committed_exclusive`, `inject_state_swap_back_speculative_valid`, `inject_state_swap_back_store_race` |
| The error log with the address of data and tag errors, and the set and line address of state-word errors | `ecc_partial_store_uncorrectable`, `ecc_line_read_single_bit`, `tag_parity_all_copies`, `inject_state_parity` |
| Counters, interrupt and injection registers behind APB | `regs_reset_values`, `regs_access_rules`, `regs_commit_counters`, `regs_pready_idle`, `irq_corrected_error`, `inject_pos_rewrite_armed` |
| Read-set bits of a line invalidated for an uncorrectable error moved into the signatures of live transactions only | `txs_invalidate`, `review_scrub_invalidate_signature`, `ue_invalidate_doomed_signature` |
| A load's uncorrectable word judged by the line state at its correction stage, so that a store performed after the lookup is kept | `ue_invalidate_after_store`, `ue_invalidate_after_store_other_word`, `ue_invalidate_after_store_sweep`, `ue_invalidate_after_tracked_store` |
| Stores parked on misses, all performed while every MSHR is busy, also after loads that found the miss table full | `store_parked_many_misses`, `miss_burst_overflow_stores` |
| Bounded store data buffer drains and writes, installs, corrected-word write-backs and scrub reads under loads on their banks | `store_drain_busy_banks`, `install_load_starve`, `correction_load_starve`, `meet_a_scrub_read_bound` |
| Parked stores woken by the end of their own line's install or lost UPGRADE | `store_wake_lineless`, `store_parked_many_misses` |
| A victim choice that passes over the lines held by clean copies and the lines that fail parity in the snoop tag copy | `copy_blocks_install`, `tag_victim_pass_dirty`, `tag_victim_pass_clean`, `tag_victim_pass_read_set`, `tag_victim_pass_held_ways`, `tag_victim_pass_burst` |
| An answer to a resent request taken only by its own request, within the bound the specification sets for the home node | `fabric_late_repeat_read`, `fabric_late_repeat_writeback`, `fabric_late_repeat_token` |
| Clean-copy requests dropped when a snoop locks their line or a state-word error flushes it | `copy_wait_snoop`, `copy_wait_flush` |
| A queued store of the thread forwarded to a later load that it covers in full | `store_queue_forward`, `perf_hit_throughput` |
| A sibling store that enters the store pipe in its acceptance cycle ordered ahead of every load accepted after it, which sees its data or its W bit | `order_store_ahead`, `order_store_then_load`, `race_sibling_store_load`, `hold_late_tracked`, `hold_late_tracked_port1`, `review_order_held_store` |
| A tracked load of an aborted transaction answered LD_ABORTED after any number of later transactions of its thread | `seq_wrap_waiting_load`, `seq_wrap_waiting_store`, `review_miss_live` |

## Measured results

The figures below come from one run of each make target on the current main,
except where the row says otherwise.

| Target | Requirement | Measured | Make target (test) |
|---|---|---|---|
| Hit throughput, random hits in transactions, 20,000 cycles, a load on both ports and a store offered in every cycle | at least 1.9 loads and 1 store per cycle | 1.918 loads, 1.000 stores per cycle with no idle slot (160 clean copies, 0.008 per store); 1,632 load replays, 1,240 of them port-1 bank conflicts | `make test` (`perf_hit_throughput`) |
| Abort latency, snoop accept to abort note | 12 cycles or fewer at write sets of 1 and 400 lines | 5 and 5 cycles | `make test` (`perf_abort_latency_1`, `perf_abort_latency_400`) |
| Error injection, one per 1,000 accesses over 200,000 accesses | no silent corruption, every single-bit error corrected | 200 injected, 200 handled as specified, none missed | `make test` (`inject_errors`) |
| Progress, 8 agents on one line | every escalated constrained transaction commits within 5 attempts | worst 5 attempts (564 escalated L1 commits) | `make test` (`progress_one_line`) |
| Random run with 8 agents, conflicts and injection, with token and RETRY checks | serializable, pre-transaction image after every abort, exclusive token, bounded RETRY | passes: 1,049 and 1,077 L1 commits and 539 and 527 aborts of the two threads, 23 errors injected and handled, longest RETRY window 2,025 cycles, 3 late token answers and 4 TOKEN_REL resends | `make test` (`random_agents8_inject`) |
| Miss bandwidth, 16 MSHRs at a 128-cycle fabric latency | 8 B per cycle | 7.392 B per cycle (138.48 cycles per MSHR use, 9.15 of them in the L1); misses (known issue 1) | `make test` (`perf_miss_bandwidth`) |
| Install rate at a 32-cycle fabric latency | not stated | 9.968 B per cycle (6.42 cycles per line) | `make test` (`perf_install_rate`) |
| Line and branch coverage of `rtl/` | 90% | 98.6% of 3,147 lines, 97.0% of 1,918 branch arms, no exclusions | `make coverage` |
| Test-plan cover points | all hit | 13 of 13 | `make coverage` |
| Mutants, 30 one-line faults across the units | every one killed, proved equivalent or waived (at most two) | of the 30 drawn rows 29 killed and 1 proved equivalent by eqy, and the 2 rows written for the held loads killed, none waived (section 2.2 of `doc/signoff.rst`) | `make mutants` |
| Commit atomicity, 2 sets and 2 ways | proved | proved unbounded (abc pdr) | `make formal` (`formal-abt`) |
| No two MSHRs for one line, 2 sets and 2 ways | proved | proved unbounded (k-induction, depth 4) | `make formal` (`formal-mshr`) |
| Protocol models | escalation and RETRY checked at three caches by two lines | every run of `make model` ends as expected; at three caches by two lines the escalation model runs without the token holder's clean copies and dirty evictions (`retry_without_writebacks`, 383,590 states), which `retry_one_line` checks at three caches by one line (known issue 5) | `make model` |
| Each unit alone at the default configuration, against the inter-unit port budgets | no negative setup slack at WC and BC | `stv_abt`, `stv_ras`, `stv_tag`, `stv_txs`, `stv_data`, `stv_fab`, `stv_snp`, `stv_wb`, `stv_mshr` and the store data buffer pass. `stv_req`, `stv_req_store_pipe` and `stv_sig` miss, with the figures and RTL of known issue 2 (Synthesis Results, section 7) | `make synth-budget-NAME` |
| Synthesis at full size, ASAP7 at 425 MHz (2.353 ns) | synthesized and timed, no negative slack | misses by 0.8 ps: `make synth` on a4ca727 ends at 821,277 cells with -0.8 ps at WC and +513.0 ps at BC after buffering, with the paths of known issue 2 (Synthesis Results, section 6) | `make synth` |
| Layout, unit by unit at the layout configuration | every net routed, no DRC violation, no negative setup or hold slack at both corners | every finished run routes every net with no DRC violation. On the current RTL or identical sources, 14 of the 23 units and submodules pass setup and hold at both corners, 5 miss, and 4 were not laid out to the end on the current RTL, with the figures and RTL of known issue 3 (Synthesis Results, section 4.1) | `make pnr`, `make pnr-NAME`, `make pnr-table` |
| Synthesis of the whole block at the layout configuration, ASAP7 at 425 MHz | no negative setup slack | 336,910 cells and 86 macros on a4ca727, with a setup slack after pre-placement buffering of +119.2 ps at WC and +519.0 ps at BC (Synthesis Results, section 3.1) | `make synth-layout` |
| Gate-level check | the netlist leaves reset from X with every control output known, and passes one top-level test | the layout netlist of a4ca727 leaves reset with every control output known and serves a miss in 21 cycles and a hit in 3 (Icarus), and passes `commit_basic`, `abort_restores_image` and `requirement_example` in the C++ harness, flattened to Liberty cell functions (known issue 4, Synthesis Results, section 5). `make gate-rtl` was last run on da3ee41 | `make gate`, `make gate-rtl`, `make gate-harness` |

## Known issues

Each line is a failing test, a missed target or a feature not yet built, with its reason.

1. `perf_miss_bandwidth` misses: 7.392 B per cycle against 8 at a 128-cycle fabric latency. 8 B per cycle needs every MSHR turned over in 128 cycles, which leaves nothing for the second beat or the L1 itself. A use takes 138.48 cycles, 129.33 from the REQ to the last RDAT beat and 9.15 in the L1 (the registered placement of the miss, the send from the MSHR's REQ register, the registered REQ and RDAT ports, and the wait for the install's victim way, which stv_tag now answers from flops two cycles after the request). The best figure was 7.672 B per cycle, before the MSHR was kept until its install had a victim way. Asking for the victim way while the data beats arrive would win most of the L1 cycles back and was not built. The same victim answer slowed installs of one set, so `perf_install_rate` fell from 11.707 to 9.968 B per cycle.
2. Full-size timing and the unit budgets (Synthesis Results, sections 6 and 7). `make synth` at full size on a4ca727 ends at 821,277 cells and -0.8 ps at WC and +513.0 ps at BC after buffering, so the block as a whole misses 425 MHz by 0.8 ps. Its worst endpoints are the registered lookup words of `stv_txs`, reached from the MSHR file's registered swap-back placement through the MSHR line lock and the store pipe's S2 SET_WRITE update into the next-state planes. Every other instance has positive slack at both corners. The error flush search of `stv_txs`, which ended the worst paths at -548.9 ps on d6e0345, reads the state flops and no input of its cycle. `stv_abt`, `stv_ras`, `stv_tag`, `stv_txs`, `stv_data`, `stv_fab`, `stv_snp`, `stv_wb`, `stv_mshr` and the store data buffer meet their inter-unit budgets at WC and BC (`make synth-budget-NAME`). Three runs miss, after buffering at WC and BC, with the commit of their RTL: `stv_req` by 463.0 and 250.2 ps on a4ca727 (`snp_lock_i` to the store pipe's `update_valid_o`), `stv_req_store_pipe` by 465.0 and 250.8 ps on a4ca727, and `stv_sig` by 1.2 ps at WC on beb904e (`txs_insert_i` to `sig_st_hit_o` under the 90/10 split of the insert). The store pipe's S2 outcome is written as flat terms in which the locks, the load probes, the thread state and the buffer ready of the cycle meet candidates taken from flops at the last gates, so each failing path is the compare of a lock or load address that arrives at 30% of the period with the S2 line, and a few gates. Such a path has no time between the default port budgets. Closing it needs the lock sources to raise their locks one cycle ahead, or a registered S3 update that every reader checks, and neither was built. The `stv_sig` miss, and the 90/10 outputs of `stv_txs` in known issue 3, need the insert to be taken one cycle later and checked in its register.
3. Layout, unit by unit at the layout configuration, misses in part of the units (Synthesis Results, section 4, `make pnr`), so `make pnr` fails. `stv_data`, `stv_req` and `stv_mshr` are above 40,000 cells at the layout configuration and are laid out by submodule (`PNR_SUBUNITS`), the other units whole, and the logic of the unit tops is not laid out (known issue 25). Every finished run routes every net with no DRC or antenna violation. On the current RTL, or on sources that are the same in it, `stv_abt` (+71.9 ps WC setup), `stv_ras` (+16.9), `stv_snp` (+79.7) and `stv_fab` (+126.3), and the submodules `data_bank`, `data_fix`, `data_line_rd`, `data_line_wr`, `data_scrub`, `req_load_pipe0` (+4.6), `req_load_pipe1` (+4.3), `req_miss_table` (+396.0), `req_sdb` (+31.1) and `mshr_copy` (+212.0) pass setup and hold at both corners. Five miss on the current sources: `stv_tag` by 55.2 ps at WC setup (the registered tag read to `lookup_rsp_o` under its 60/40 split) and `stv_wb` by 97.1 ps (the buffer read to `snp_read_rsp_o` under its 45/55 split), each a flop-to-output path that pays the clock tree's insertion delay in a layout of the unit alone, `stv_txs` by 158.5 ps at WC (+5.0 at BC) at the flop of `sig_insert_o` under its 90/10 split, which leaves 185.3 ps against a larger insertion delay, so no RTL inside `stv_txs` can meet it, `req_store_pipe` by 508.0 ps at WC and 271.3 ps at BC (`mshr_lock_i` to `sdb_push_valid_o`, the S2 outcome of known issue 2), and `mshr_fill` meets setup but misses hold by 0.9 ps at BC (a tile's write-enable flop to its macro's `wen_in`). Four were not laid out to the end on the current RTL. `stv_sig` failed clock tree synthesis at 40% utilization (no legal site for a hold buffer), and its run at 30% was killed for memory in detailed routing beside the full-size synthesis. `data_sched` was stopped in detailed routing to free memory, and its last finished layout, on ceab94f, missed by 0.6 ps. `mshr_install` (d7367f7) stopped in global routing with congestion at 20% utilization, at -614.6 ps WC after clock tree synthesis, and `mshr_file` was not started (its last layout, on 4912aeb, missed by 668.2 ps).
4. The harness runs on the synthesized layout netlist only with its cells replaced by their Liberty functions (`make gate-harness`), because Verilator did not finish building the netlist with the ASAP7 Verilog cell models in 35 minutes. That run is two-state, so unknown values at the outputs are checked only by `make gate` in Icarus. The harness has the default geometry built in, so only tests valid at the layout configuration run on the netlist. Its build time and peak memory are given in section 5.2 of the Synthesis Results.
5. The escalation and RETRY model with every part enabled does not fit the 300 s limit at three caches by two lines (21,555,720 states, explored in about 2,875 s in one run outside `make model`, liveness not finished). `make model` checks that size without the token holder's clean copies and dirty evictions (`retry_without_writebacks`, 383,590 states). Those writebacks are checked at three caches by one line (`retry_one_line`), and lost and repeated RETRY answers at two caches by one line (`retry_lost`). The `pipeline` run took 237 s on a loaded machine, close to the limit.
6. A poisoned word with one more flipped bit decodes as corrected on 16 of its 72 bit positions, a limit of the code (see the SECDED section of `doc/ras_codes.rst`).
7. Snoop data reads are not overlapped with each other, because the snoop unit has one line buffer. Planning overlaps answering, so the pipe sustains one snoop every two cycles without data.
8. The line-state array decodes only the update kinds that each update port is specified to send. A kind outside that table is caught by an assertion in simulation and ignored in silicon.
9. The registered lookup copies of the state words and their correction flops carry no parity, so an upset of the state planes during S1 is seen one cycle later, through the both-thread TXS_PARITY abort of the next flash.
10. A state-word parity error waits for a read of the snoop tag copy before it is logged, so its log entry and counter can wait while snoop lookups keep that copy busy, and more than 7 such errors waiting at once saturate the queue (an assertion in simulation). The abort is not delayed. The error counters lag the error log by one cycle, as the specification states.
11. A store whose miss was refused is run again by every MSHR store wake, which is the event that can free an MSHR for it, and its next pass may find every MSHR busy again. A store parked on an interlock or an escalation hold is run again only when that cause ends, and a store on its own taken miss only by its line's wake. `store_parked_many_misses` does not count store pipe passes, which are not visible at the ports, so the cost of the refused-miss wakes was not measured.
12. The L1 relies on the home node for late answers to resent requests. Rule 12 of section 7.5 of the specification makes it an obligation of the home node that every answer to a resent request arrives within FAB_TIMEOUT cycles of the resend or never, and within that bound no answer is taken by a request it does not answer (`fabric_late_repeat_read`, `fabric_late_repeat_writeback`, `fabric_late_repeat_token`). A repeat delivered past the bound is taken by the next request on its id once that request has itself been resent, because both carry the same id and generation, and the load of the next request's line then returns the earlier line's data. `fabric_beyond_bound_resent_next` reaches this case with a home node that breaks the rule, and is a known failure. A repeat that arrives while the next request's resend still waits for a credit is dropped (`fabric_beyond_bound_before_resend`).
13. An install that waits for a writeback entry while it holds the single victim read-out buffer, next to an install of another set that waits for that buffer, takes both install entries, so a fill of a third set waits until a writeback is answered. The wait is bounded by the home node's answers and FAB_TIMEOUT (section 4.3 of the specification). Victim-buffer swap-back installs never give their entry back. `install_swap_back_wait` and `install_swap_back_lost` put swap-backs in both entries beside a fill of a third set and reach no hang.
14. Model case PM4 (a resent TOKEN_REL acted on twice by the home node) cannot be reached at the ports, because the L1 has one token id that rests after a resend. Its test fails only with that rest also removed (section 10.1 of `doc/protocol_model.rst`). Every other model case has a test that fails on a copy without its rule, or, for PP2, PP5 and PP7, without the rule and the logic that also covers it.
15. A state word is checked for a flash as it is written at the edge that starts the flash's cycle. An upset that strikes a state flop during the cycle of a commit flash, which a real upset can do and an injection cannot, marks its line, which is then flushed poisoned, but the commit goes ahead, and only a transaction still open aborts with TXS_PARITY, one cycle later. Closing that window would put the parity check of every state word in front of the flash outputs of `stv_abt` in the same cycle. No test reaches it, because the harness can flip state bits only through the injection registers.
16. A tracked load that the core presents behind an outermost TXEND, before the TXEND response, and that is answered after the commit returns LD_ABORTED, although its transaction committed, because the load pipe answers ABORTED whenever the load's transaction is no longer live at its response. Rule 1 of section 4.7 of the specification now requires the core to wait for the response of a TXEND or TXABORT, as of a TXBEGIN, before it presents the loads that follow, so the L1 relies on the core for this case. `vb_swap_back_drain_tracked` presents such loads on purpose and is a known failure.
17. A refused install asks again for a victim after three and four cycles in turn, which `install_held_ways` needs, because a fixed three-cycle retry stayed in step with a stream of partial stores to the set. That the alternating retry breaks every such lock-step is shown only by that test, not proved. A victim request that meets a snoop lookup in `stv_tag` gets no answer and costs the install one such retry. Its share of the miss figures of known issue 1 was not measured on its own.
18. A state word that fails parity is taken as valid when at least two of its valid, dirty and exclusive bits are set (section 9.2 of the specification), so one upset leaves a modified line valid and drops only a clean line, whose data memory holds. Three readers still take the raw dirty bit of a marked line: the scrubber's decision for an uncorrectable word, the load pipe's choice of the dirty-line policy and the class that the tag repair logs for a line lost in every copy. A modified line whose dirty bit flipped is taken as valid, but these readers see it clean, so an uncorrectable data word found in it before its flush invalidates it without the poisoned WB_FULL, and a tag lost in every copy is logged as TAG_PARITY instead of TAG_FATAL. Each case needs a second fault. An upset that strikes a state flop between writes is seen by the registered reads and reported to `stv_abt` one cycle after the flops hold it (known issues 9 and 15). `race_state_vote_install` cannot see the cycle of the victim answer, so it would also pass a design that ignored the error mark at the victim choice for 4 to 5 cycles around the fill. A second odd flip injected into a line that is already marked and valid, leaving fewer than two of the three bits, makes the flush name a line that the vote shows invalid, and `a_flush_marked` fires, although the MSHR flush drops that answer and nothing wrong leaves the ports. This case is not tested.
19. A valid line whose entry fails parity in the snoop tag copy is passed over in the victim choice like a held way, and the read starts a repair. A set with no other way left, or the state-word flush of that line, still gets no victim answer until the repair has rewritten or killed the entry. A repair that is busy, dropped by an install in its check cycle or taken over by a lookup of another set costs the install more requests, and no bound on them is proved. The flush case cannot be made at the ports and is tested only in `unit-txs-abt`. The scrubber and the locate reads of `stv_txs` use the snoop tag copy alone, so when only that copy fails the scrubber skips the word without a repair, and a STATE_PARITY entry is logged without its address although a good copy exists.
20. A load whose uncorrectable word meets a store performed on its line in the correction cycle itself replays without a decision and logs DATA_UE again on the replay. A line that was dirty at the lookup and took a tracked store before the decision is poisoned in place from the dirty bit of the lookup, while its writer is aborted with ECC.
21. While a thread's overflow count in the miss table holds loads, every store of the thread is held. Under the miss bursts of `miss_burst_overflow_stores` stores were refused for up to about 190 cycles. The per-load record of the count relies on a thread never reusing a load id while that load is outstanding (section 4.3 of the specification).
22. Section 9.5 of the specification logs a state-word error found while an earlier one waits for its tag read after that one. In `stv_txs_locate` the second event, which carries no address, can reach the log first.
23. Harness limits: the serial checker orders the plain stores of the two threads to one word by acceptance, which is stricter than the specification, so `miss_burst_overflow_stores` stores to alternate words. The reference model does not tell LD_POISON from LD_REPLAY, does not know that a line whose state word failed parity and was taken as valid is poisoned afterwards, and accepts the old value for a load accepted in the cycle of the TX response that shows a store performed, so the tests of these cases check the outcome themselves. In tests with tag injection every LD_REPLAY of a sibling load is exempt from the sibling-conflict check.
24. The registered miss search of `stv_wb` and `stv_sig` answers in the cycle after the miss, and `stv_mshr_file` adds what changes in that cycle (the line offered to the writeback buffer, a committed victim-buffer insert, and the speculative entries whose owner commits in that cycle). No test reaches these cases: a copy of the design without the three additions passes `unit-mshr` and every top-level test that was run on it. The `race_miss_*` sweeps check the REQ against the writeback's RSP_COMP, but do not place an eviction or a commit in the answer cycle of a miss to the same line.
25. The logic in the unit tops of `stv_data` and `stv_mshr` (about 10,600 and 8,500 cells at the default configuration) and the glue of `stv_req` and `stv_top` are not laid out, because `make pnr` lays those units out by submodule. It is timed only by `make synth`, `make synth-layout` and the unit budget runs (Synthesis Results, section 4.2). Paths from one submodule into another are timed against the port delays at each end and never as a whole.
26. The retimed RTL has weak spots that no test reaches. The miss table's registered answer also counts a woken load that misses again. `unit-miss-table` checks only that a waiting load is found, so a spurious hit would pass it. A swap-back SET_WRITE whose owner's W flag was already cleared keeps its line when a rollback of that thread lands in its cycle. The new form of `stv_txs_lookup` (the lookup words read from the next-state planes) was proved equal to the old one by temporal induction at the formal and the layout configuration, but the proof at the default configuration did not finish.
27. A store that enters the store pipe in its acceptance cycle and is run again instead of performed in S2, because the store data buffer is full, is ordered behind a load of the sibling thread accepted in the next cycle, where section 4.2 of the specification orders the store first. The load returns the old value and sets R, and the store then meets that R bit and aborts the loader with CONFLICT_SIB, or, for a tracked store, the loader aborts instead of the writer. The result is serializable and no data is lost, but the wrong transaction aborts. `review_order_sdb_full` fails on it (dv/FAILURES.md, case 4). A store run again after a tag error in S2 is expected to behave the same way and is not tested. Mending it needs either a replay of such a load, decided from registered flags so that it stays off the T+1 paths, and a new case in section 4.4, or a rule in section 4.5 that orders such a store when it performs. Neither was built.
28. Weak spots found by review and not reached by a test. An untracked load accepted one cycle before a queued sibling store is performed, when the store performs in the load's T+1 cycle, takes the store's data, and if the store is tracked the load aborts its writer, where section 4.2 lets that load be ordered first. The ports cannot tell this order from the other, so only the spurious abort is visible. The error flush request of `stv_txs` is searched on the state flops and names a new mark from the cycle after the flops first show it. A commit turned into a rollback in the cycle after an injected flip of an error bit is therefore not seen by the clean-copy engine as a rollback while a line is marked, which was argued from the RTL and not tested. When two lines are newly marked and one of them is cleared in the same cycle, the request can name the lowest remaining marked line one cycle late.
