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

```
              load 0   load 1   store / TX ops          TX rsp   abort note
                |        |          |                       ^        ^
          +-----v--------v----------v-----+            +----+--------+----+
          |            stv_req            |<---------->|     stv_abt      |
          | 2 load pipes, store pipe,     |  TX ops,   | commit / abort,  |
          | store queues, store buffer    |  aborts    | causes, token    |
          +--+---------+----------+-------+            +----+--------+----+
             |         |          |                         |  flash |
      +------v--+  +---v------+  +v----------+        +-----v----+   |
      | stv_tag |  | stv_data |  |  stv_sig  |        | stv_txs  |<--+
      | 4 tag   |  | 16 banks |  | signatures|        | state    |
      | copies, |  | SECDED,  |  | victim    |        | words,   |
      | PLRU    |  | scrubber |  | buffer    |        | R/W bits |
      +----^----+  +----^-----+  +-----^-----+        +-----^----+
           |            |              |                    |
      +----+------------+--------------+--------------------+----+
      |  stv_mshr (16 MSHRs, install)   stv_snp (snoop queue,    |
      |  stv_wb (16 writebacks)         conflicts, RETRY)        |
      +----------------------------+-----------------------------+
                                   |
                             +-----v-----+        +-----------+
                             |  stv_fab  |        |  stv_ras  |<-- APB
                             | REQ WDAT  |        | registers,|
                             | SRSP SNP  |        | error log,|
                             | RSP RDAT  |        | injection |
                             +-----------+        +-----------+
```

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | one folder per unit, `rtl/common` for the package, RAM wrappers, SECDED, H3 hash, FIFO, credit counter and reset synchronizer; `rtl/stv.f` lists the files |
| `dv/` | the C++ Verilator harness (`dv/harness`), its testbench top (`dv/tb`), test cases (`dv/tests`), unit testbenches (`dv/unit`) and the mutant table (`dv/mutants`) |
| `formal/` | SymbiYosys proofs |
| `model/` | Murphi models of the protocol and of the snoop, commit and abort pipeline |
| `syn/` | OpenROAD flow configuration for ASAP7, elaboration script |
| `sw/` | register header |
| `doc/` | specification, microarchitecture, codes, protocol models, design review |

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
| `make mutants` | the 30 one-line deliberate test faults of `dv/mutants/mutants.tsv`, each on a copy of the tree |
| `make model` | the Murphi models in rumur (outside CI; apt package `rumur`) |
| `make synth`, `make synth-layout` | the OpenROAD flow's synthesis on ASAP7 at full size and at the layout configuration (outside CI; `doc/synthesis.rst`) |
| `make pnr`, `make pnr-NAME` | every unit, or one, at the layout configuration through routing (outside CI; `doc/synthesis.rst`) |
| `make pnr-table` | the layout table of every laid-out unit, failing on any missing report |
| `make gate` | the synthesized layout netlist in Icarus, from X through reset and a miss and a hit (outside CI) |
| `make gate-harness` | the C++ harness on the synthesized layout netlist, flattened to Liberty cell functions, running `commit_basic`, `abort_restores_image` and `requirement_example` (outside CI) |

## Features

The following features are built and run at the top level under `make test`:

- two load ports with a 3-cycle hit (4 with a corrected word), bank conflicts and every REPLAY case of the specification, one store port with per-thread store queues, an 8-entry store data buffer with partial-store merge and forwarding;
- transactions with flat nesting to 15, suspend and resume, doomed transactions, explicit abort with a code, TXSTAT with cause, code, conflict address, retry hint and depth;
- requester-wins conflict detection against R and W bits, signatures, the victim buffer and in-flight accesses, for sibling loads and stores, own untracked stores and snoops;
- one-cycle commit and abort flashes, clean copy before speculation, the 32-line constrained limit, escalation through the token with a 2,048-cycle RETRY window;
- 16 MSHRs that send their request from their own flops after the allocation cycle, with coalescing, upgrades (granted only by GRANT_E, and completed without a line change when the line was lost meanwhile), RETRY backoff, the 2-line install buffer with two overlapped installs, and eviction by kind into the writeback buffer, the signatures or the victim buffer;
- a snoop pipe that looks up one snoop per cycle and plans the next action while the previous one answers, and misses that wait for committed victim-buffer entries and writebacks of their line;
- the fabric channels with credits, transaction ids, the single timed-out resend and the reset handshake, registered at the block's ports in both directions, with an id that rests after a resend blocking only itself;
- SECDED with inline correction, poison, the scrubber with its own line lock, whole-line reads bounded by taking load banks, parity on tags, state words and signatures, the error log with the line address of every data and tag error, counters and injection registers behind APB;
- read-set bits of a line invalidated for an uncorrectable error moved into the signatures;
- state-word parity errors logged with their set, way and line address, and error counters stepped from a registered event;
- stores woken by their own line's install, bounded drains of the store data buffer and bounded buffer writes under loads on their banks, and clean-copy requests dropped when a snoop locks their line.

## Measured results

The figures below come from one run of each make target on the current main,
except where the row says otherwise.

| Target | Requirement | Measured | Make target (test) |
|---|---|---|---|
| Hit throughput, random hits in transactions, 20,000 cycles, a load on both ports and a store offered in every cycle | at least 1.9 loads and 1 store per cycle | 1.888 loads, 0.980 stores per cycle (0.008 clean copies per store); misses (known issue 1) | `make test` (`perf_hit_throughput`) |
| Abort latency, snoop accept to abort note | 12 cycles or fewer at write sets of 1 and 400 lines | 5 and 5 cycles | `make test` (`perf_abort_latency_1`, `perf_abort_latency_400`) |
| Error injection, one per 1,000 accesses over 200,000 accesses | no silent corruption, every single-bit error corrected | 200 injected, 200 handled as specified, none missed | `make test` (`inject_errors`) |
| Progress, 8 agents on one line | every escalated constrained transaction commits within 5 attempts | worst 5 attempts (395 escalated L1 commits) | `make test` (`progress_one_line`) |
| Random run with 8 agents, conflicts and injection, with token and RETRY checks | serializable, pre-transaction image after every abort, exclusive token, bounded RETRY | passes: 2,297 L1 commits, 939 aborts, 24 errors injected and handled, longest RETRY window 2,014 cycles, 3 token answers lost and 5 TOKEN_REL resends | `make test` (`random_agents8_inject`) |
| Miss bandwidth, 16 MSHRs at a 128-cycle fabric latency | 8 B per cycle | 7.672 B per cycle (133.5 cycles per MSHR use, 4.17 of them in the L1); misses (known issue 2) | `make test` (`perf_miss_bandwidth`) |
| Install rate at a 32-cycle fabric latency | not stated | 11.704 B per cycle (5.47 cycles per line) | `make test` (`perf_install_rate`) |
| Line and branch coverage of `rtl/` | 90% | 97.6% of 2,542 lines, 95.1% of 1,492 branch arms, no exclusions | `make coverage` |
| Test-plan cover points | all hit | 13 of 13 | `make coverage` |
| Mutants, 30 one-line faults across the units | every one killed, proved equivalent or waived (at most two) | 28 killed, 2 proved equivalent by eqy (rows 13 and 27), none waived. The rows whose text moved were pointed at its new line | `make mutants` |
| Commit atomicity, 2 sets and 2 ways | proved | proved unbounded (abc pdr) | `make formal` (`formal-abt`) |
| No two MSHRs for one line, 2 sets and 2 ways | proved | proved unbounded (k-induction, depth 4) | `make formal` (`formal-mshr`) |
| Protocol models | escalation and RETRY checked at three caches by two lines | every run of `make model` ends as expected; at three caches by two lines the escalation model runs without the token holder's clean copies and dirty evictions (`retry_without_writebacks`, 383,590 states), which `retry_one_line` checks at three caches by one line (known issue 6) | `make model` |
| Synthesis at full size, ASAP7 at 425 MHz (2.353 ns) | synthesized and timed, no negative slack | finishes at 693,012 cells, 106 macros; setup slack after pre-placement buffering -1,606.3 ps at WC and +388.2 ps at BC, against -2,929.3 ps and -355.0 ps for the RTL at the start of this round with the same script (known issue 3). Measured before the `stv_txs` lookup read moved into its own module, which changed no logic | `make synth` |
| Layout, unit by unit at the layout configuration | every net routed, no DRC violation, no negative setup or hold slack at both corners | `stv_abt` and `stv_ras` pass (`stv_ras` +5.2 ps setup at WC); `stv_fab` and `stv_tag` had not finished routing when this was written, and the other units have not been laid out on the current RTL (known issue 4) | `make pnr-abt`, `make pnr-ras` |
| Gate-level check | the netlist leaves reset from X with every control output known, and passes one top-level test | the layout netlist leaves reset with every control output known and serves a miss and a hit (Icarus); `commit_basic`, `abort_restores_image` and `requirement_example` pass on the netlist flattened to Liberty cell functions (known issue 5). Measured on the RTL before this session's timing changes | `make gate`, `make gate-harness` |

## Known issues

Each line is a failing test, a missed target or a feature not yet built, with its reason.

1. `perf_hit_throughput` misses both halves of its target with a load offered on both load ports and a store on the store port in every cycle: 1.888 loads and 0.980 stores per cycle against 1.9 and 1. Port-1 bank-conflict replays, which the specification requires, cost 1,341 load slots, and in 402 cycles neither thread has a store ready because both store queues wait behind clean copies. Letting a store wait in the store data buffer while its clean copy runs would remove the second loss; it needs a copy-pending mark in the line state, the thread in the copy request and snoop holds on the waiting line, and was not built. With the earlier load, load, store stream the figures were 1.926 and 0.963. This target has had three rounds of work.
2. `perf_miss_bandwidth` misses: 7.672 B per cycle against 8 at a 128-cycle fabric latency. 8 B per cycle needs every MSHR turned over in 128 cycles, which leaves nothing for the second beat or the L1 itself. A use takes 133.5 cycles, 129.35 from the REQ to the last RDAT beat and 4.17 in the L1 (allocation, the send from the MSHR flops, and the registered REQ and RDAT ports). The install path is not the limit (`perf_install_rate`).
3. finishes at 693,012 cells, 106 macros; setup slack after pre-placement buffering -1,606.3 ps at WC and +388.2 ps at BC, against -2,929.3 ps and -355.0 ps for the RTL at the start of this round with the same script (known issue 3). Measured before the `stv_txs` lookup read moved into its own module, which changed no logic
4. Layout, unit by unit at the layout configuration: `stv_abt` and `stv_ras` pass on the current RTL; `stv_fab` and `stv_tag` were started on the current RTL but had not finished routing when this was written, so they have no figure; `stv_snp`, `stv_wb`, `stv_mshr`, `stv_sig` and `stv_txs` have not been laid out on the current RTL, and `stv_data` and `stv_req` (over 40,000 cells) have not been laid out by submodule.
5. The harness runs on the synthesized layout netlist only with its cells replaced by their Liberty functions (`make gate-harness`), because Verilator did not finish building the netlist with the ASAP7 Verilog cell models in 35 minutes. That run is two-state, so unknown values at the outputs are checked only by `make gate` in Icarus. The harness has the default geometry built in, so only tests valid at the layout configuration run on the netlist.
6. The escalation and RETRY model with every part enabled does not fit the 300 s limit at three caches by two lines (21,555,720 states, explored in about 2,875 s in one run outside `make model`, liveness not finished). `make model` checks that size without the token holder's clean copies and dirty evictions (`retry_without_writebacks`, 383,590 states). Those writebacks are checked at three caches by one line (`retry_one_line`), and lost and repeated RETRY answers at two caches by one line (`retry_lost`). The `pipeline` run took 237 s on a loaded machine, close to the limit.
7. A poisoned word with one more flipped bit decodes as corrected on 16 of its 72 bit positions, a limit of the code (see the SECDED section of `doc/ras_codes.rst`).
8. Snoop data reads are not overlapped with each other, because the snoop unit has one line buffer. Planning overlaps answering, so the pipe sustains one snoop every two cycles without data.
9. The line-state array decodes only the update kinds that each update port is specified to send. A kind outside that table is caught by an assertion in simulation and ignored in silicon.
10. The registered lookup copies of the state words and their correction flops carry no parity, so an upset of the state planes during S1 is seen one cycle later, through the both-thread TXS_PARITY abort of the next flash.
11. A state-word parity error waits for a read of the snoop tag copy before it is logged, so its log entry and counter can wait while snoop lookups keep that copy busy, and more than 7 such errors waiting at once saturate the queue (an assertion in simulation). The abort is not delayed. The error counters lag the error log by one cycle, as the specification states.
12. A clean copy already taken by the copy engine continues after its thread aborts, and a line marked in error while the engine reads it leaves as WB_KEEP_EXCL before its poisoned WB_FULL. Both were found by reading the RTL and have no test. The data of such a copy is committed data, not speculative.
13. A store parked on a miss is also woken by MSHR wakes that carry no line (retries, scrub wakes, skipped copies), which costs store pipe passes, and a lost UPGRADE whose wake falls within a cycle of an unrelated line update waits for the 64-cycle time-out.
14. If the repeated answer to a resent request is lost, or arrives more than FAB_TIMEOUT cycles after the first, the id's rest ends and a still later repeat could be taken by the next request on the id. The specification gives the home node no bound on a late answer.
15. `copy_wait_flush` does not reach an eviction of a line, or a TXABORT of its thread, while the line's clean-copy request waits, so those two orders are covered only by reading the RTL.
16. The directed tests of the protocol and pipeline model cases were run once each on a copy with the case's rule removed (section 10.1 of `doc/protocol_model.rst`). Those of PM1, PM2, PM5, PM7, PM8, PP6, PP8 and PP9 fail as they must. Those of PM3, PP1, PP2, PP3, PP5 and PP7 still pass without their rule, so they do not yet show the case, and PM6 and PP4 have no single fix to remove. PM4 cannot be reached at the ports, because the L1 has one token id that rests after a resend.
