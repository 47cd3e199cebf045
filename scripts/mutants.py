#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL mutants
# =============================================================================
"""Draw one-line RTL faults into dv/mutants/mutants.tsv, or run them.

The mutants are deliberate test bugs. Each one is applied to a copy of the
repository and never to rtl/ itself.
"""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join("dv", "mutants", "mutants.tsv")
UNITS = ["req", "data", "tag", "txs", "abt", "sig", "mshr", "wb", "fab", "snp", "ras"]
FIELDS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test", "status"]
TABLE_NOTE = ("# Deliberate one-line test faults, applied by scripts/mutants.py to a "
              "copy of the tree. None of them is ever part of the design.\n")

# =============================================================================
# Operators
# =============================================================================
# Tried in this order, starting from the row number, and the first that
# applies to the line is used.
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("true-to-false", r"1'b1", "1'b0"),
    ("false-to-true", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)\s*(?=[A-Za-z_(])", ""),
    ("drop-invert", r"~\s*(?=[A-Za-z_(])", ""),
    ("bitand-to-bitor", r" & ", " | "),
    ("bitor-to-bitand", r" \| ", " & "),
    ("xor-to-or", r" \^ ", " | "),
    ("plus-to-minus", r" \+ ", " - "),
    ("minus-to-plus", r" - ", " + "),
    ("lt-to-le", r" < ", " <= "),
    ("ge-to-gt", r" >= ", " > "),
    ("gt-to-ge", r" > ", " >= "),
    ("zeros-to-ones", r"'0\b", "'1"),
]

# Control lines steer the flow: conditions, case items, handshakes and state
CONTROL = re.compile(
    r"^\s*(if|else|unique|priority|case)\b|"
    r"\b\w*(valid|ready|state|busy|grant|full|empty|stall|hold|abort|commit|"
    r"doomed|rollback|pending|accept|credit|retry|wake|done|enable|kill|"
    r"flash|replay|select|sel|req|ack|hit|miss|match|conflict)\w*\b"
)

# Declarations, structure and assertion lines carry no fault
SKIP = re.compile(
    r"^\s*(//|assert|assume|cover|logic|input|output|inout|typedef|localparam|"
    r"parameter|import|module|endmodule|function|endfunction|task|endtask|for\b|"
    r"genvar|always|initial|final|begin|end\b|`|\$|[a-z_]+\s*:\s*(assert|cover|assume))"
)
ASSERTIONS = re.compile(r"^\s*//\s*Assertions\b")
RESET = re.compile(r"^(\s*)if \(!rst_ni\)")
ENDMODULE = re.compile(r"^\s*endmodule\b")
SIMULATION = re.compile(r"^\s*`ifndef\s+SYNTHESIS\b")
IFDEF = re.compile(r"^\s*`if(n?)def\b")
ENDIF = re.compile(r"^\s*`endif\b")


# =============================================================================
# Table
# =============================================================================

def read_table(root=ROOT):
    path = os.path.join(root, TABLE)
    if not os.path.exists(path):
        return []
    rows = []
    with open(path) as handle:
        lines = [line.rstrip("\n") for line in handle if not line.startswith("#")]
    if not lines:
        return rows
    header = lines[0].split("\t")
    if header != FIELDS:
        sys.exit("mutants: %s has an unexpected header" % TABLE)
    for number, line in enumerate(lines[1:], start=2):
        if not line.strip():
            continue
        cells = line.split("\t")
        if len(cells) != len(FIELDS):
            sys.exit("mutants: %s line %d has %d cells, not %d"
                     % (TABLE, number, len(cells), len(FIELDS)))
        rows.append(dict(zip(FIELDS, cells)))
    return rows


def write_table(rows, root=ROOT):
    path = os.path.join(root, TABLE)
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w") as handle:
        handle.write(TABLE_NOTE)
        handle.write("\t".join(FIELDS) + "\n")
        for row in rows:
            handle.write("\t".join(row[field] for field in FIELDS) + "\n")


# =============================================================================
# Draw
# =============================================================================

def candidate_lines(unit):
    """Return (control, data) candidate rows of one unit as file:line keys."""
    control, data = [], []
    folder = os.path.join(ROOT, "rtl", unit)
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".sv") or name.endswith("_pkg.sv"):
            continue
        path = os.path.join("rtl", unit, name)
        in_assertions = False
        reset_indent = None
        simulation_depth = 0
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, start=1):
                if ASSERTIONS.match(text):
                    in_assertions = True
                if ENDMODULE.match(text):
                    in_assertions = False

                # Simulation-only blocks hold checkers, not logic
                if SIMULATION.match(text):
                    simulation_depth = 1
                    continue
                if simulation_depth:
                    if IFDEF.match(text):
                        simulation_depth += 1
                    elif ENDIF.match(text):
                        simulation_depth -= 1
                    continue

                # Reset branches hold only reset values, which the reset
                # tests check, and most of them feed registers that are
                # written before they are read
                reset = RESET.match(text)
                if reset:
                    reset_indent = reset.group(1)
                    continue
                if reset_indent is not None:
                    if text.startswith(reset_indent + "end"):
                        reset_indent = None
                    continue

                if in_assertions or SKIP.match(text) or "\t" in text:
                    continue
                code = text.split("//")[0]
                if not any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                    continue
                key = "%s:%d" % (path, number)
                (control if CONTROL.search(code) else data).append(key)
    return control, data


def shuffle(keys, count, seed):
    """Pick count keys with shuf, seeded so that the draw can be repeated."""
    if count <= 0 or not keys:
        return []
    command = "shuf -n %d --random-source=<(yes %s)" % (count, seed)
    result = subprocess.run(["bash", "-c", command], input="\n".join(keys) + "\n",
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def quotas(pools, count):
    """Split count over the units, two each and the rest by candidate lines."""
    sizes = {unit: len(pools[unit][0]) + len(pools[unit][1]) for unit in UNITS}
    share = {unit: 2 for unit in UNITS}
    rest = count - sum(share.values())
    total = sum(sizes.values())
    exact = {unit: rest * sizes[unit] / total for unit in UNITS}
    for unit in UNITS:
        share[unit] += int(exact[unit])
    left = count - sum(share.values())
    for unit in sorted(UNITS, key=lambda name: exact[name] - int(exact[name]), reverse=True)[:left]:
        share[unit] += 1
    return share


def mutate(code, start):
    for offset in range(len(OPERATORS)):
        name, pattern, replacement = OPERATORS[(start + offset) % len(OPERATORS)]
        if re.search(pattern, code):
            return name, re.sub(pattern, replacement, code, count=1)
    return None, None


def default_test(unit):
    return {
        "tag": "unit-txs-abt", "txs": "unit-txs-abt", "abt": "unit-txs-abt",
        "mshr": "unit-mshr", "wb": "unit-mshr", "fab": "unit-mshr",
        "sig": "unit-snp", "snp": "unit-snp", "ras": "unit-snp",
        "req": "unit-core", "data": "unit-core",
    }[unit]


def make_row(next_id, unit, kind, key):
    path, number = key.rsplit(":", 1)
    with open(os.path.join(ROOT, path)) as handle:
        old = handle.read().split("\n")[int(number) - 1]
    code, comment = (old.split("//", 1) + [None])[:2]
    operator, new_code = mutate(code, next_id)
    if operator is None:
        return None
    new = new_code if comment is None else new_code + "//" + comment
    return {"id": str(next_id), "unit": unit, "kind": kind, "file": path,
            "line": number, "operator": operator, "old": old.strip(),
            "new": new.strip(), "test": default_test(unit), "status": "drawn"}


def draw(args):
    rows = read_table()
    taken = {"%s:%s" % (row["file"], row["line"]) for row in rows}
    pools = {}
    for unit in UNITS:
        control, data = candidate_lines(unit)
        pools[unit] = ([key for key in control if key not in taken],
                       [key for key in data if key not in taken])

    # One new row for each row that left, from the same unit and kind
    if args.replace:
        next_id = max([int(row["id"]) for row in rows], default=0) + 1
        for spec in args.replace:
            unit, kind = spec.split(":")
            pool = pools[unit][0 if kind == "control" else 1]
            keys = shuffle(pool, len(pool), "%s-%s-%s-replace" % (args.seed, unit, kind))
            for key in keys:
                row = make_row(next_id, unit, kind, key)
                if row is not None:
                    rows.append(row)
                    pool.remove(key)
                    next_id += 1
                    break
        write_table(rows)
        print("mutants: %d rows in %s" % (len(rows), TABLE))
        return 0

    share = quotas(pools, args.count)

    # Half control and half data, alternating which kind gets an odd share
    picks = []
    extra = args.count // 2 - sum(share[unit] // 2 for unit in UNITS)
    odd_units = [unit for unit in UNITS if share[unit] % 2]
    for unit in UNITS:
        control_count = share[unit] // 2
        if unit in odd_units and extra > 0 and odd_units.index(unit) % 2 == 0:
            control_count += 1
            extra -= 1
        picks += [(unit, "control", key) for key in
                  shuffle(pools[unit][0], control_count, "%s-%s-control" % (args.seed, unit))]
        picks += [(unit, "data", key) for key in
                  shuffle(pools[unit][1], share[unit] - control_count, "%s-%s-data" % (args.seed, unit))]

    next_id = max([int(row["id"]) for row in rows], default=0) + 1
    for unit, kind, key in picks:
        row = make_row(next_id, unit, kind, key)
        if row is None:
            continue
        rows.append(row)
        next_id += 1
    write_table(rows)
    print("mutants: %d rows in %s" % (len(rows), TABLE))
    return 0


def prune(args):
    """Drop the named rows, each only if its old text is gone from its file."""
    rows = read_table()
    kept = []
    for row in rows:
        if row["id"] in args.ids:
            with open(os.path.join(ROOT, row["file"])) as handle:
                present = any(text.strip() == row["old"] for text in handle)
            if not present:
                print("mutants: row %s leaves, its line is gone from %s" % (row["id"], row["file"]))
                continue
            print("mutants: row %s stays, its line is still in %s" % (row["id"], row["file"]))
        kept.append(row)
    write_table(kept)
    return 0


# =============================================================================
# Trees
# =============================================================================

def copy_tree(tree):
    shutil.rmtree(tree, ignore_errors=True)
    shutil.copytree(ROOT, tree, symlinks=True,
                    ignore=shutil.ignore_patterns("build", ".git", "vstv", "__pycache__"))


def anchor(row, lines):
    """Find the row's old text in its file: at its line, else nearest match."""
    index = int(row["line"]) - 1
    if 0 <= index < len(lines) and lines[index].strip() == row["old"]:
        return index
    matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None
    return min(matches, key=lambda number: abs(number - index))


def apply_row(row, tree):
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = anchor(row, lines)
    if index is None:
        return None
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return index + 1


# =============================================================================
# Tests
# =============================================================================
# A unit test is a make target in its own fragment, built first so that a
# build error is told apart from a failing test. Anything else in the test
# column is a top-level test of the harness.
UNIT_TARGETS = {
    "unit-txs-abt": ("dv/unit/txs_abt/txs_abt.mk", ["build/unit/txs_abt/tb_txs_abt"]),
    "unit-mshr": ("dv/unit/mshr/mshr.mk", ["build/miss/unit/test_mshr"]),
    "unit-snp": ("dv/unit/snp/snp.mk", ["build/snoop/unit/test_snp",
                                         "build/snoop/unit-small/test_snp",
                                         "build/snoop/unit-ras/test_ras"]),
    "unit-core": ("dv/unit/core/core.mk", ["build/core/obj/tb_core"]),
}
HARNESS = "build/dv/vstv"


def call(command, tree, log, timeout):
    """Run a command in a tree, appending to log; return its status or None."""
    with open(log, "a") as handle:
        handle.write("$ %s\n" % " ".join(command))
        handle.flush()
        try:
            return subprocess.run(command, cwd=tree, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            handle.write("wall-clock limit of %d s reached\n" % timeout)
            return None


def build(tests, tree, log, args):
    """Build what the tests need; return an error text or None."""
    for test in tests:
        if test in UNIT_TARGETS:
            makefile, binaries = UNIT_TARGETS[test]
            if not os.path.exists(os.path.join(tree, makefile)):
                return "%s is missing" % makefile
            status = call(["make", "--no-print-directory", "-f", makefile] + binaries,
                          tree, log, args.build_timeout)
        else:
            status = call(["make", "--no-print-directory", HARNESS,
                           "DV_JOBS=%d" % args.build_jobs], tree, log, args.build_timeout)
        if status != 0:
            return "%s did not build" % test
    return None


def run_test(test, tree, log, args):
    """Return 'pass', 'fail' or 'timeout' for one test in a built tree."""
    if test in UNIT_TARGETS:
        command = ["make", "--no-print-directory", "-f", UNIT_TARGETS[test][0], test,
                   "SEED=%d" % args.seed]
    else:
        command = [HARNESS, "--test", test, "--seed", str(args.seed)]
    start = os.path.getsize(log)
    status = call(command, tree, log, args.test_timeout)
    if status is None:
        return "timeout"
    with open(log) as handle:
        handle.seek(start)
        output = handle.read()
    if test not in UNIT_TARGETS and not re.search(r"^PASS %s\b" % re.escape(test), output, re.M):
        return "fail"
    if "%Error" in output:
        return "fail"
    return "pass" if status == 0 else "fail"


def check_tree(tests, tree, args, stop_on_fail=True):
    """Build and test one tree; return (verdict, text, seconds, verdicts)."""
    os.makedirs(tree, exist_ok=True)
    log = os.path.join(tree, "mutant.log")
    open(log, "w").close()
    started = time.time()
    error = build(tests, tree, log, args)
    if error:
        return "nobuild", error, time.time() - started, {}
    verdicts = {}
    for test in tests:
        verdicts[test] = run_test(test, tree, log, args)
        if verdicts[test] == "fail" and stop_on_fail:
            break
    elapsed = time.time() - started
    failed = [test for test, verdict in verdicts.items() if verdict == "fail"]
    timed_out = [test for test, verdict in verdicts.items() if verdict == "timeout"]
    if failed:
        return "fail", " ".join(failed), elapsed, verdicts
    if timed_out:
        return "timeout", " ".join(timed_out), elapsed, verdicts
    return "pass", " ".join(tests), elapsed, verdicts


# =============================================================================
# Run
# =============================================================================

def baseline(tests, args, pool):
    """Every test must pass on the unchanged tree before it can kill."""
    groups = [[test] for test in sorted(tests) if test in UNIT_TARGETS]
    harness = sorted(test for test in tests if test not in UNIT_TARGETS)
    if harness:
        groups.append(harness)

    def check_group(group):
        tree = os.path.join(args.work, "baseline-%s" % group[0])
        copy_tree(tree)
        verdict, text, elapsed, verdicts = check_tree(group, tree, args, stop_on_fail=False)
        if verdict == "nobuild":
            verdicts = {test: "nobuild" for test in group}
        return group, elapsed, verdicts

    results = {}
    for group, elapsed, verdicts in pool.map(check_group, groups):
        for test in group:
            results[test] = verdicts.get(test, "nobuild")
            print("%s baseline %s: %s" % ("PASS" if results[test] == "pass" else "FAIL",
                                          test, results[test]), flush=True)
        print("baseline: %s took %.0f s" % (" ".join(group), elapsed), flush=True)
    return results


# =============================================================================
# Equivalence
# =============================================================================
# A row whose status is "equivalent MODULE [SIGNAL ...]" is proved equal to
# the unchanged module by eqy instead of being tested. The signals named are
# left unmatched, because the mutated net itself differs where it is unused.
EQY_CONFIG = """[gold]
read_slang {gold} --top {top} --ignore-assertions
prep -top {top}
memory_map

[gate]
read_slang {gate} --top {top} --ignore-assertions
prep -top {top}
memory_map

[strategy sat]
use sat
depth 10
"""


def design_files(root):
    with open(os.path.join(root, "rtl", "stv.f")) as handle:
        names = [line.split("//")[0].strip() for line in handle]
    return [os.path.join(root, name) for name in names if name and name[0] not in "+-"]


def prove_row(row, tree, args):
    top, signals = row["status"].split()[1], row["status"].split()[2:]
    config = os.path.join(tree, "mutant.eqy")
    with open(config, "w") as handle:
        handle.write(EQY_CONFIG.format(top=top, gold=" ".join(design_files(ROOT)),
                                       gate=" ".join(design_files(tree))))
        if signals:
            handle.write("\n[match %s]\n" % top)
            for signal in signals:
                handle.write("gold-nomatch %s\ngate-nomatch %s\n" % (signal, signal))
    log = os.path.join(tree, "mutant.log")
    open(log, "w").close()
    started = time.time()
    status = call(["eqy", "-f", "-d", "eqy", config], tree, log, args.test_timeout)
    with open(log) as handle:
        proved = "Successfully proved designs equivalent" in handle.read()
    return status == 0 and proved, time.time() - started


def run_row(row, args):
    tree = os.path.join(args.work, "m%s" % row["id"])
    copy_tree(tree)
    line = apply_row(row, tree)
    if line is None:
        return "FAIL mutant-%s: its line is gone from %s" % (row["id"], row["file"])
    if row["status"].startswith("equivalent"):
        proved, elapsed = prove_row(row, tree, args)
        where = "%s:%d" % (row["file"], line)
        if proved:
            return "PASS mutant-%s: proved equivalent by eqy (%s, %.0f s)" % (row["id"], where, elapsed)
        return "FAIL mutant-%s: eqy did not prove it equivalent (%s)" % (row["id"], where)
    verdict, text, elapsed, _ = check_tree(row["test"].split(), tree, args)
    where = "%s:%d" % (row["file"], line)
    if verdict == "fail":
        result = "PASS mutant-%s: killed by %s (%s, %.0f s)" % (row["id"], text, where, elapsed)
    elif verdict == "nobuild":
        result = "FAIL mutant-%s: does not build, %s (%s)" % (row["id"], text, where)
    elif verdict == "timeout":
        result = "FAIL mutant-%s: wall-clock limit in %s (%s)" % (row["id"], text, where)
    else:
        result = "FAIL mutant-%s: survived %s (%s, %.0f s)" % (row["id"], text, where, elapsed)
    if not args.keep and verdict == "fail":
        shutil.rmtree(tree, ignore_errors=True)
    return result


def run(args):
    rows = read_table()
    if not rows:
        print("FAIL mutants: %s has no rows" % TABLE)
        print("0 passed, 1 failed")
        return 1
    units = args.units.replace(",", " ").split()
    for unit in units:
        if unit not in UNITS:
            print("FAIL mutants: unknown unit %s" % unit)
            print("0 passed, 1 failed")
            return 1
    rows = [row for row in rows if row["unit"] in units]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    os.makedirs(args.work, exist_ok=True)

    # Waived rows are listed, not run
    waived = [row for row in rows if row["status"].startswith("waived")]
    rows = [row for row in rows if not row["status"].startswith("waived")]
    for row in waived:
        print("WAIVED mutant-%s: %s" % (row["id"], row["status"]))

    passed = failed = known = 0
    started = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        tested = [row for row in rows if not row["status"].startswith("equivalent")]
        verdicts = baseline({test for row in tested for test in row["test"].split()}, args, pool)
        runnable = [row for row in rows if row["status"].startswith("equivalent")]
        for row in tested:
            broken = [test for test in row["test"].split() if verdicts[test] != "pass"]
            if broken:
                print("FAIL mutant-%s: %s fails without the mutant" % (row["id"], " ".join(broken)))
                failed += 1
            else:
                runnable.append(row)
        for row, result in zip(runnable, pool.map(lambda row: run_row(row, args), runnable)):
            # A survivor whose missing test is recorded in the table is a known
            # failure: it is printed and listed, and it does not fail the run
            if row["status"].startswith("survivor") and "survived" in result:
                print(result.replace("FAIL", "FAIL (known)", 1) + " needs: " + row["status"], flush=True)
                known += 1
                continue
            print(result, flush=True)
            if result.startswith("PASS"):
                passed += 1
            else:
                failed += 1
    print("mutants: %d rows in %.0f s with %d jobs" % (len(rows), time.time() - started, args.jobs))
    if known:
        print("%d known survivors, listed in %s" % (known, TABLE))
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="2026")
    draw_parser.add_argument("--replace", action="append", metavar="UNIT:KIND",
                             help="draw one row of this unit and kind (control or data)")
    prune_parser = sub.add_parser("prune")
    prune_parser.add_argument("ids", nargs="+")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("ids", nargs="*")
    run_parser.add_argument("--units", default=" ".join(UNITS))
    run_parser.add_argument("--work", default=os.path.join(ROOT, "build", "signoff", "mutants"))
    run_parser.add_argument("--jobs", type=int, default=2)
    run_parser.add_argument("--build-jobs", type=int, default=1)
    run_parser.add_argument("--seed", type=int, default=11)
    run_parser.add_argument("--build-timeout", type=int, default=1200)
    run_parser.add_argument("--test-timeout", type=int, default=600)
    run_parser.add_argument("--keep", action="store_true")
    args = parser.parse_args()
    if args.command == "draw":
        return draw(args)
    if args.command == "prune":
        return prune(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
