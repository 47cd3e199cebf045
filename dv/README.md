# Silverton-HTM top-level harness

## 1 Design

The harness drives `stv_top` from C++ through a thin SystemVerilog top,
`stv_tb`, which flattens every packed struct port into plain signals. The
field layout is taken from `stv_pkg`, and at start-up the harness packs random
field values with its own width table and compares them with the packed
structs of the testbench, so a change in the package that the harness does not
follow stops every test. Verilator builds the model with assertions on and
with every flop and RAM started from a random value.

The parts of the harness are listed in the following table.

| Part | File | Role |
|---|---|---|
| Testbench top | tb/stv_tb.sv | flat ports, reset assertions |
| Model wrapper | harness/dut.* | drives and samples one cycle, layout self-test |
| Core model | harness/core.* | two threads on the load and store ports, obeying the core rules of the specification |
| Home node | harness/home.* | memory and L2, the home-node rules, and checks of every fabric rule the L1 must keep |
| Agents | harness/agent.* | up to seven transaction-level caches with the same TM rules |
| Reference model | harness/ref.* | expected load values and statuses, TX response fields, legal abort causes |
| Serial checker | harness/serial.* | serial image in commit order, speculative-data and outgoing-data monitors |
| Traffic | harness/traffic.* | random programs for both threads |
| Injector | harness/inject.* | error injection through the APB registers, with the outcome of each error |

The core model issues each thread's operations in program order. A load, and a
load issued again after LD_REPLAY, waits for the response of every earlier TX
operation except TXSTAT, so that each access is tracked or untracked without
doubt. TXEND and TXABORT wait until every earlier load has responded, and the
other TX operations are never presented in the same cycle as an earlier load
of their thread. A load answered LD_REPLAY is issued again on its port. A
test can let TXABORT leave ahead of the responses of earlier loads, as the
core rules allow, and the reference model then judges a tracked load
answered after the TXABORT response against the abort note of its own
transaction.

## 2 Running

The make targets and the binary are given in the following table.

| Command | Effect |
|---|---|
| `make vstv` | builds the harness in build/dv and links ./vstv |
| `make test SEED=11` | runs every test of dv/tests/test_list.txt and the unit tests, then prints `N passed, N failed` |
| `./vstv --test NAME --seed N` | runs one test |
| `./vstv --seed 11 --agents 8 --conflict 0.2 --inject 1e-3` | one random run, with one injected error per 1,000 accesses over 200,000 accesses |
| `./vstv --list` | names every test |
| `make vstv-trace` | builds the same harness with FST tracing and links ./vstv-trace |
| `STV_TRACE=run.fst STV_TRACE_FROM=A STV_TRACE_TO=B ./vstv-trace --test NAME` | runs one test and writes every signal from cycle A to cycle B |

`--agents` counts every cache on the fabric, this L1 included. `--verbose`
prints every port event, and `--keep-going` prints every failure of a run
instead of stopping at the first. A test prints `PASS name` or
`FAIL name: reason`, and a test that crashes, hangs or exceeds its cycle
watchdog or wall-clock limit (420 s for a test, 900 s for a unit target,
which builds its own testbenches first) is a failure. A test named in
dv/known_failures.txt still runs and prints `FAIL (known)`, but does not fail
`make test`.

## 3 Checks

Expected values come only from the reference model and the serial checker.
The checks that run in every test are given in the following table.

| Check | Failure reported when |
|---|---|
| Load value | an OK load differs from the thread's own speculative data, or from every value the word held while the load was in flight |
| Load status | LD_ABORTED without an abort, LD_OK in or after the abort note, LD_POISON or LD_ERROR with nothing injected |
| TX response | status, depth, cause, code, conflict address or retry hint differ from the model |
| Abort note | a cause with no event that could raise it, or a second note for one transaction |
| Required abort | a commit after a snoop invalidated a line the transaction had read, an untracked store of its own to its lines, or a 33rd constrained line |
| Serializability | a committed transaction read a value other than the serial image at its commit point |
| Speculative data | WDAT or snoop data carries a value that no committed transaction wrote |
| Fabric rules | credits, ids, generations, resend timing, COMP_ACK, WDAT beat order, one writeback per line, one MSHR request per line, snoop answers, RETRY only with the token and inside the window |
| Reset | a ready, response or PREADY high in reset, fab_reset_o timing, snoop credits in the first four cycles out of reset |
| Token | an escalated L1 transaction runs while the home node records another holder, or two agents hold the token at once |

## 4 Targets

The target measurements are the tests perf_hit_throughput,
perf_abort_latency_1, perf_abort_latency_400, inject_errors and
progress_one_line. In the throughput run the core model fills every free
slot of both load ports and the store port from a random stream of both
threads, each inside one transaction that spans the window, over a set of
lines that slides across lines made dirty beforehand, so clean copies keep
coming at a steady rate. A thread never presents a load after its own store
in one cycle, because the load would be ordered first. The run prints loads,
stores, replays (port-1 bank conflicts apart), idle slots, stalls and clean
copies per store. random_agents8_inject runs the requirements' random
configuration (8 agents, conflict 0.2, one injected error per 1,000 accesses)
for a bounded number of cycles, escalates one thread at intervals, and
checks the pre-transaction image after every abort, token exclusivity and
the RETRY bound besides the checks of section 3.
