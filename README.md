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
| `make gate` | the synthesized layout netlist in Icarus, from X through reset and a miss and a hit (outside CI) |

## Features

The following features are built and run at the top level under `make test`:

- two load ports with a 3-cycle hit (4 with a corrected word), bank conflicts and every REPLAY case of the specification, one store port with per-thread store queues, an 8-entry store data buffer with partial-store merge and forwarding;
- transactions with flat nesting to 15, suspend and resume, doomed transactions, explicit abort with a code, TXSTAT with cause, code, conflict address, retry hint and depth;
- requester-wins conflict detection against R and W bits, signatures, the victim buffer and in-flight accesses, for sibling loads and stores, own untracked stores and snoops;
- one-cycle commit and abort flashes, clean copy before speculation, the 32-line constrained limit, escalation through the token with a 2,048-cycle RETRY window;
- 16 MSHRs with coalescing, upgrades, RETRY backoff, the 2-line install buffer and eviction by kind into the writeback buffer, the signatures or the victim buffer;
- the fabric channels with credits, transaction ids, the single timed-out resend and the reset handshake;
- SECDED with inline correction, poison, the scrubber, parity on tags, state words and signatures, the error log, counters and injection registers behind APB.

## Measured results

The figures below come from one run of each make target on the current main.

| Target | Requirement | Measured | Make target (test) |
|---|---|---|---|
| Hit throughput, random hits in transactions, 20,000 cycles | at least 1.9 loads and 1 store per cycle | 1.919 loads, 0.959 stores per cycle (0.008 clean copies per store) | `make test` (`perf_hit_throughput`) |
| Abort latency, snoop accept to abort note | 12 cycles or fewer at write sets of 1 and 400 lines | 4 and 4 cycles | `make test` (`perf_abort_latency_1`, `perf_abort_latency_400`) |
| Error injection, one per 1,000 accesses over 200,000 accesses | no silent corruption, every single-bit error corrected | 200 injected, 200 handled as specified, none missed | `make test` (`inject_errors`) |
| Progress, 8 agents on one line | every escalated constrained transaction commits within 5 attempts | worst 5 attempts | `make test` (`progress_one_line`) |
| Line and branch coverage of `rtl/` | 90% | 96.7% of lines, 92.7% of branches | `make coverage` |
| Test-plan cover points | all hit | 12 of 13 (`c_poison_out` not hit) | `make coverage` |
| Mutants, 30 one-line faults across the units | every one killed, proved equivalent or waived (at most two) | 21 killed, 2 proved equivalent by eqy, 7 survive (known issue) | `make mutants` |
| Commit atomicity, 2 sets and 2 ways | proved | proved unbounded (abc pdr) | `make formal` (`formal-abt`) |
| No two MSHRs for one line, 2 sets and 2 ways | proved | proved unbounded (k-induction, depth 4) | `make formal` (`formal-mshr`) |
| Protocol models | checked at three caches by two lines | every run of `make model` passes; the largest sizes reached are three caches by one line and two caches by two lines | `make model` |
| Synthesis, ASAP7 at 425 MHz (2.353 ns) | full size synthesized and timed | the full size does not finish (the flow's ABC step on `stv_txs` ran past 26 minutes); the layout configuration synthesizes to 598,500 cells with -1,574.8 ps of setup slack at the slow corner | `make synth`, `make synth-layout` |

## Known issues

Each line is a failing test, a missed target or a feature not yet built, with its reason.

1. `perf_hit_throughput` fails its store half: 0.959 stores per cycle against the target of 1, lost to clean-copy parks and full store queues. The load half (1.919 per cycle) meets its target.
2. `ecc_partial_store_uncorrectable`, `ecc_line_read_single_bit` and `tag_parity_all_copies` fail: data and tag errors are logged without their address, and the ECC abort for a tag error in every copy carries no conflict address.
3. Seven of the 30 mutants survive (rows 1, 3, 6, 10, 15, 22 and 25 of `dv/mutants/mutants.tsv`). Each row names the test it still needs; three of those tests exist and fail for item 3, and rows 3 and 22 need a fairness rule in the specification first.
4. Full-size synthesis does not finish, and the layout configuration misses timing by 1.57 ns. The per-line update logic of `stv_txs` (six chained 1,024-wide write stages per bit plane, and parity over every line in every cycle) is 68% of the generic gates and most of the critical path. `make pnr` has not been run, and neither has the gate-level check in Icarus.
5. Arrays in the layout configuration are all under 4,096 bits, so they stay flops (319,483 of the 598,500 cells). The RAM wrappers do not yet map small arrays to the 32-deep macros.
6. The test-plan cover point `c_poison_out` (poisoned data leaving on the fabric) is not hit by any test, so `make coverage` fails its cover-point check, and coverage is not part of CI.
7. A clean line invalidated for an uncorrectable error loses its R bits instead of moving them into the signatures, so a later snoop of that line can miss a conflict with the reading transaction.
8. Scrubber invalidates and ECC aborts are not interlocked with accesses in flight, and a whole-line read waits for loads to leave its bank free, so its 16-cycle bound holds only when they do.
9. The install sequencer takes one line at a time, 12 to 17 cycles per line, about half the rate that 16 MSHRs at 8 bytes per cycle need. Miss bandwidth is not measured by any test.
10. A swap-back of a committed victim-buffer entry can race that entry's drain, because the victim buffer does not see the install lock.
11. Snoop actions run one at a time, 3 to 4 cycles each. Lookups are one per cycle.
12. The specification and the protocol model differ on three points: the generation bit of the next request after a resend, GRANT_E or COMP as the dataless answer to a sharer's UPGRADE, and whether a shared line with an UPGRADE outstanding may be evicted.
13. The protocol model does not reach three caches by two lines, and no run covers a lost or repeated RETRY answer.
14. A poisoned word with one more flipped bit decodes as corrected on 16 of its 72 bit positions, a limit of the code (see the SECDED section of `doc/ras_codes.rst`).
15. Scrubber, store-merge and fill-poison error events carry no address.
16. `./vstv --seed 11 --agents 8 --conflict 0.2 --inject 1e-3` makes few injections (7 in its default 100,000 cycles), because the random run makes few accesses. The injection target is measured by `inject_errors`.
