#!/usr/bin/env python3
# =============================================================================
# report.py : per-unit line and branch coverage of the RTL
# =============================================================================
"""Read a merged Verilator coverage file and print line and branch coverage
of every unit under rtl/, with the exclusions applied, against a target."""

import argparse
import collections
import glob
import os
import re
import sys

POINT = re.compile(r"^C '(.*)' (\d+)\s*$")


def parse_points(path):
    points = []
    with open(path, encoding="latin-1") as handle:
        for number, text in enumerate(handle, start=1):
            if text.startswith("#") or not text.strip():
                continue
            match = POINT.match(text)
            if not match:
                raise SystemExit("coverage: %s line %d cannot be parsed" % (path, number))
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                key, _, value = item.partition("\x02")
                fields[key] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def span(point):
    """Source lines of a point, from its S field or else its own line."""
    lines = set()
    for part in point.get("S", point["l"]).split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_exclusions(path):
    """Rows of: file, first line, last line, kind, reason."""
    rows = []
    if not os.path.exists(path):
        raise SystemExit("coverage: exclusion file %s is missing" % path)
    with open(path) as handle:
        for number, text in enumerate(handle, start=1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            cells = text.split(None, 2)
            if len(cells) < 3 or cells[1] not in ("line", "branch", "all"):
                raise SystemExit("coverage: %s line %d needs a place, a kind "
                                 "(line, branch or all) and a reason" % (path, number))
            place, kind, reason = cells
            file_name, _, lines = place.partition(":")
            if lines:
                first, _, last = lines.partition("-")
                first, last = int(first), int(last or first)
            else:
                first, last = 1, 10 ** 9
            rows.append((file_name, first, last, kind, reason))
    return rows


def excluded(rows, file_name, line, kind):
    for name, first, last, row_kind, _ in rows:
        if name == file_name and first <= line <= last and row_kind in (kind, "all"):
            return True
    return False


def unit_of(file_name):
    parts = file_name.split("/")
    return parts[1] if len(parts) > 2 else "rtl"


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--min-covers", type=int, default=1)
    parser.add_argument("--tests", type=int, default=0)
    parser.add_argument("--runs", default="")
    parser.add_argument("--annotate", default="")
    parser.add_argument("--results", default="",
                        help="folder for one PASS or FAIL line per check")
    args = parser.parse_args()

    exclusions = read_exclusions(args.exclusions)
    every_point = parse_points(args.data)
    points = [point for point in every_point
              if os.path.normpath(point.get("f", "")).startswith("rtl/")]
    if not points:
        print("coverage: no RTL points in %s" % args.data)
        return 1

    # A line is hit when any block over it is hit, in any instance. A branch
    # arm is one point per file, line, column and arm, over all instances.
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    covers = collections.defaultdict(int)
    for point in every_point:
        if point.get("t") == "user":
            covers[(os.path.normpath(point["f"]), int(point["l"]), point.get("o", ""))] += point["count"]
    for point in points:
        file_name = os.path.normpath(point["f"])
        kind = point.get("t", point.get("page", "").split("/")[0][2:])
        if kind == "line":
            for line in span(point):
                lines[(file_name, line)] += point["count"]
        elif kind == "branch":
            key = (file_name, int(point["l"]), point.get("n", ""), point.get("o", ""))
            branches[key] += point["count"]

    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    uncovered = []
    used = set()
    for (file_name, line), count in lines.items():
        if excluded(exclusions, file_name, line, "line"):
            used.add(file_name)
            continue
        row = table[unit_of(file_name)]
        row[1] += 1
        if count:
            row[0] += 1
        else:
            uncovered.append((file_name, line, "line"))
    for (file_name, line, column, arm), count in branches.items():
        if excluded(exclusions, file_name, line, "branch"):
            used.add(file_name)
            continue
        row = table[unit_of(file_name)]
        row[3] += 1
        if count:
            row[2] += 1
        else:
            uncovered.append((file_name, line, "branch " + arm))

    # Results
    print("coverage: %-8s %18s %9s %18s %9s" % ("unit", "lines", "", "branches", ""))
    totals = [0, 0, 0, 0]
    for unit in sorted(table):
        row = table[unit]
        totals = [total + value for total, value in zip(totals, row)]
        print("coverage: %-8s %8d / %-7d %7.1f%% %8d / %-7d %7.1f%%"
              % (unit, row[0], row[1], percent(row[0], row[1]),
                 row[2], row[3], percent(row[2], row[3])))
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    print("coverage: %-8s %8d / %-7d %7.1f%% %8d / %-7d %7.1f%%"
          % ("total", totals[0], totals[1], line_total, totals[2], totals[3], branch_total))

    # Cover properties of the RTL and the testbench
    hit_covers = sum(1 for count in covers.values() if count)
    print("coverage: cover properties hit %d of %d" % (hit_covers, len(covers)))
    covers_ok = hit_covers == len(covers) and len(covers) >= args.min_covers
    if len(covers) < args.min_covers:
        print("coverage: fewer than %d cover properties in the simulated design and testbench"
              % args.min_covers)
    for (file_name, line, name), count in sorted(covers.items()):
        if not count:
            print("coverage: cover property not hit: %s:%d %s" % (file_name, line, name))
    print("coverage: %d exclusions, in %d files" % (len(exclusions), len(used)))

    if args.runs:
        logs = sorted(glob.glob(os.path.join(args.runs, "*.log")))
        failed = []
        for log in logs:
            with open(log, errors="replace") as handle:
                text = handle.read()
            if not re.search(r"^PASS ", text, re.M):
                failed.append(os.path.basename(log)[:-4])
        data = len(glob.glob(os.path.join(args.runs, "*.dat")))
        print("coverage: %d tests, %d data files, %d runs without PASS%s"
              % (args.tests, data, len(failed), (": " + " ".join(failed)) if failed else ""))

    if args.annotate:
        sources = {}
        with open(args.annotate, "w") as handle:
            for file_name, line, kind in sorted(uncovered):
                if file_name not in sources:
                    with open(file_name, errors="replace") as source:
                        sources[file_name] = source.read().split("\n")
                text = sources[file_name][line - 1].strip() if line <= len(sources[file_name]) else ""
                handle.write("%s:%d\t%s\t%s\n" % (file_name, line, kind, text))
        print("coverage: uncovered lines and arms listed in %s" % args.annotate)

    figures_ok = line_total >= args.target and branch_total >= args.target
    print("coverage: lines %.1f%%, branches %.1f%%, target %.0f%%: %s"
          % (line_total, branch_total, args.target, "PASS" if figures_ok else "FAIL"))
    print("coverage: cover properties: %s" % ("PASS" if covers_ok else "FAIL"))

    if args.results:
        checks = {
            "coverage_lines": (line_total >= args.target,
                               "%.1f%% of %d lines, target %.0f%%"
                               % (line_total, totals[1], args.target)),
            "coverage_branches": (branch_total >= args.target,
                                  "%.1f%% of %d branch arms, target %.0f%%"
                                  % (branch_total, totals[3], args.target)),
            "coverage_covers": (covers_ok,
                                "%d of %d cover properties hit" % (hit_covers, len(covers))),
        }
        for name, (ok, text) in checks.items():
            with open(os.path.join(args.results, name + ".result"), "w") as handle:
                handle.write("%s %s: %s\n" % ("PASS" if ok else "FAIL", name, text))
    return 0 if figures_ok and covers_ok else 1


if __name__ == "__main__":
    sys.exit(main())
