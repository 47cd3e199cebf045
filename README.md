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
| Hit throughput, random hits in transactions, 20,000 cycles | at least 1.9 loads and 1 store per cycle | 1.926 loads, 0.963 stores per cycle (0.008 clean copies per store); misses the store half (known issue 1) | `make test` (`perf_hit_throughput`) |
| Abort latency, snoop accept to abort note | 12 cycles or fewer at write sets of 1 and 400 lines | 4 and 4 cycles | `make test` (`perf_abort_latency_1`, `perf_abort_latency_400`) |
| Error injection, one per 1,000 accesses over 200,000 accesses | no silent corruption, every single-bit error corrected | 200 injected, 200 handled as specified, none missed | `make test` (`inject_errors`) |
| Progress, 8 agents on one line | every escalated constrained transaction commits within 5 attempts | worst 5 attempts (423 escalated L1 commits) | `make test` (`progress_one_line`) |
| Miss bandwidth, 16 MSHRs at a 128-cycle fabric latency | 8 B per cycle | 7.787 B per cycle, 131.5 cycles per MSHR use (129.35 from REQ to the last RDAT beat, 2.15 in the L1); misses (known issue 2) | `make test` (`perf_miss_bandwidth`) |
| Install rate at a 32-cycle fabric latency | not stated | 11.704 B per cycle (5.47 cycles per line) | `make test` (`perf_install_rate`) |
| Line and branch coverage of `rtl/` | 90% | 97.4% of lines, 94.7% of branches, no exclusions | `make coverage` |
| Test-plan cover points | all hit | 13 of 13 | `make coverage` |
| Mutants, 30 one-line faults across the units | every one killed, proved equivalent or waived (at most two) | 28 killed, 2 proved equivalent by eqy, none waived. In the clean-clone run 27 were killed and row 34 survived; the unit-mshr check `wb_poll` was added after it, and `make mutants` on rows 17, 18, 19 and 34 then killed all four. Rows 10, 11, 20 and 26 left the table because their lines were rewritten and were replaced by rows 31 to 34 from the same unit and kind | `make mutants` |
| Commit atomicity, 2 sets and 2 ways | proved | proved unbounded (abc pdr) | `make formal` (`formal-abt`) |
| No two MSHRs for one line, 2 sets and 2 ways | proved | proved unbounded (k-induction, depth 4) | `make formal` (`formal-mshr`) |
| Protocol models | escalation and RETRY checked at three caches by two lines | every run of `make model` ends as expected except `retry`: the escalation model at three caches by two lines with every part enabled stops at the 300 s limit (4.44 million states). It passes at three caches by two lines without the holder's evictions and clean copies (`retry_without_evictions`, 667,738 states) and at three caches by one line with every part (`retry_one_line`); lost and repeated RETRY answers pass at two caches by one line (`retry_lost`) (known issue 6) | `make model` |
| Synthesis at full size, ASAP7 at 425 MHz (2.353 ns) | synthesized and timed, no negative slack | finishes at 656,285 cells, 106 macros; setup slack -2,065.3 ps (WC) and -168.1 ps (BC) after sizing (known issue 3). Measured on the new `stv_txs` with the other units as they were before this round's changes | `make synth` |
| Layout, unit by unit at the layout configuration | every net routed, no DRC violation, no negative setup or hold slack at both corners | `stv_abt` and `stv_snp` pass; `stv_tag` routed with 0 DRC violations but -1.5 ps setup at WC; the other units not run (known issue 4). Measured on the units as they were before this round's changes (`stv_snp` without its plan stage) | `make pnr-abt`, `make pnr-snp`, `make pnr-tag` |
| Gate-level check | the netlist leaves reset from X with every control output known, and passes one top-level test | the layout netlist leaves reset with every control output known and serves a miss and a hit; no harness test was run on it | `make gate` |

## Known issues

Each line is a failing test, a missed target or a feature not yet built, with its reason.

1. `perf_hit_throughput` misses its store half: 0.963 stores per cycle against the target of 1. The test's stream presents one store after every two loads of a thread, so stores cannot run faster than half the load rate, and the specification's port-1 bank-conflict replays keep loads near 1.93 per cycle. Each clean copy also costs the parked store one more pipe pass, which the copy interlock requires. The store half has now had two rounds of work; the remaining step is to let a store wait in the store data buffer while its clean copy runs, which touches the data array, the MSHR unit and the snoop unit.
2. `perf_miss_bandwidth` misses: 7.787 B per cycle against 8 at a 128-cycle fabric latency. 8 B per cycle needs every MSHR turned over in 128 cycles, which leaves nothing for the second beat or the L1 itself. A use takes 131.5 cycles, 129.35 from the REQ to the last RDAT beat and 2.15 in the L1, of which 2 are the minimum (allocation, then the REQ from the MSHR flops). The figure was 7.843 before the REQ moved off the allocation cycle. Registering the fabric boundary will add its own cycles per use. The install path is not the limit (`perf_install_rate`).
3. Full-size synthesis misses setup by 2.07 ns at the slow corner after sizing. The worst paths were the unbuffered fill-buffer enable net in `stv_mshr` (from `fab_rdat_i`) and a same-cycle path from the `stv_txs` state read through the tag lookup, the pipes, MSHR allocation and the writeback match to `fab_req_o`. Both are now cut in `stv_mshr` (the fill buffer is written from flops, and an MSHR sends from its flops after the allocation cycle), but synthesis has not been run again. `stv_txs` alone is 230,807 cells.
4. Layout: `stv_tag` misses setup by 1.5 ps at WC (`sdb_slot_i` through the victim choice to `victim_rsp_o` in one cycle), `stv_ras` did not finish routing (-18.8 ps after global routing, the 32-bit saturating counter add), and wb, fab, mshr, sig and txs have not been laid out. `stv_data` and `stv_req` are over 40,000 cells and must be laid out by submodule. `make synth-layout` and `make gate` were last run before the new `stv_txs`.
5. No harness test has been run on a synthesized netlist.
6. The escalation and RETRY model does not finish at three caches by two lines with every part enabled (`retry`, 4.44 million states at the 300 s limit, with symmetry reduction), so `make model` fails. The holder's evictions and clean copies are what keep the state space growing; without them the same size passes (`retry_without_evictions`). Lost and repeated RETRY answers are checked only at two caches by one line. `doc/protocol_model.rst` lists every cut.
7. A poisoned word with one more flipped bit decodes as corrected on 16 of its 72 bit positions, a limit of the code (see the SECDED section of `doc/ras_codes.rst`).
8. The drain of a line's store data buffer entries before a whole-line read has no bound while loads keep the banks of those entries busy. The bank steal bounds only the read itself.
9. A state-word parity error found outside a flash is logged without its address.
10. `upgrade_lost_evicted` does not reach the eviction of a shared line with an UPGRADE outstanding, because the parked store's store data buffer slot keeps that way from being chosen. The eviction path of a lost UPGRADE is covered at the unit level only (`unit-mshr` case `upgrade_lost`).
11. A store parked on a miss is retried on every MSHR wake, also those of other lines, which costs store pipe passes under many misses.
12. Snoop data reads are not overlapped with each other, because the snoop unit has one line buffer. Planning overlaps answering, so the pipe sustains one snoop every two cycles without data.
13. The line-state array decodes only the update kinds that each update port is specified to send. A kind outside that table is caught by an assertion in simulation and ignored in silicon.
14. Nine of the 17 cases that the protocol and pipeline models found (PM1, PM3, PM4, PM7, PP1, PP2, PP3, PP7 and PP9 in section 10 of `doc/protocol_model.rst`) have no directed test yet, and five more are covered only in part. The harness never holds a token answer back, so a resent TOKEN_REL is not exercised.
15. The synthesis and layout figures were measured before this round's changes to the other units, so the new paths have not been timed: the store pipe's hold of a younger store (S2 conflict check to the S0 thread pick), the MSHR's miss search over the writeback buffer and the committed victim-buffer entries, the overlapped installs, the snoop plan stage and the scrubber's tag read and lock.
