#!/usr/bin/env python3
# =============================================================================
# summary.py : results table of a synthesis or layout run
# =============================================================================
"""Print the results of an OpenROAD flow run and fail on a missed target.

synth: cell count, area, macros and the setup slack of each corner, as
written by synth_timing.tcl, before and after buffering. The buffered slack
decides the result. The reset net is shown apart and does not fail the run.
pnr: routing and antenna violations, unrouted nets, cells, area and the
worst setup and hold slack of each corner of the finished layout, as written
by pnr_timing.tcl.
"""

import argparse
import glob
import json
import pathlib
import re
import sys


def one_dir(work, kind):
    found = sorted(glob.glob(f"{work}/{kind}/*/*/*"))
    if len(found) != 1:
        sys.exit(f"FAIL summary: expected one {kind} folder under {work}, found {len(found)}")
    return pathlib.Path(found[0])


def metrics(logs):
    merged = {}
    for path in sorted(logs.glob("*.json")):
        try:
            merged.update(json.loads(path.read_text()))
        except ValueError:
            continue
    return merged


def read(path):
    if not path.is_file():
        sys.exit(f"FAIL summary: {path.name} was not written")
    return path.read_text()


def synth(work):
    reports = one_dir(work, "reports")
    stat = read(reports / "synth_stat.txt")
    timing = read(reports / "synth_timing.rpt")
    # A hierarchical netlist ends with totals over the whole design
    stat = stat.split("=== design hierarchy ===")[-1]
    cells = re.search(r"^\s+(\d+)\s+\S+\s+cells$", stat, re.M)
    area = re.search(r"Chip area for (?:top )?module '\\?(\S+)': ([0-9.]+)", stat)
    macros = re.findall(r"^\s+(\d+)\s+\S+\s+(fake\w+)$", stat, re.M)
    corners = re.findall(r"^corner (\w+) worst setup slack (-?[0-9.]+)$", timing, re.M)
    if not corners:
        sys.exit("FAIL summary: no corner in synth_timing.rpt")
    rows = [
        ("design", area.group(1) if area else "?"),
        ("cells", cells.group(1) if cells else "?"),
        ("area (um2)", area.group(2) if area else "?"),
        ("macros", ", ".join(f"{count} {name}" for count, name in macros) or "none"),
    ]
    resets = re.findall(r"^corner (\w+) reset network setup slack (-?[0-9.]+)$", timing, re.M)
    rows += [(f"setup slack {corner} (ps)", slack) for corner, slack in corners]
    rows += [(f"reset net slack {corner} (ps)", slack) for corner, slack in resets]
    buffered = re.findall(r"^corner (\w+) buffered setup slack (-?[0-9.]+)$", timing, re.M)
    rows += [(f"buffered slack {corner} (ps)", slack) for corner, slack in buffered]
    judged = buffered or corners
    return rows, all(float(slack) >= 0 for _, slack in judged)


def pnr(work):
    data = metrics(one_dir(work, "logs"))
    timing = read(one_dir(work, "reports") / "pnr_timing.rpt")
    keys = [
        ("routing violations", "detailedroute__route__drc_errors"),
        ("antenna violating nets", "detailedroute__antenna__violating__nets"),
        ("cells", "finish__design__instance__count__stdcell"),
        ("area (um2)", "finish__design__instance__area"),
        ("macros", "finish__design__instance__count__macros"),
    ]
    missing = [key for _, key in keys if key not in data]
    if missing:
        sys.exit(f"FAIL summary: metrics missing: {', '.join(missing)}")
    rows = [(label, data[key]) for label, key in keys]
    slacks = re.findall(r"^corner (\w+) (setup|hold) slack (-?[0-9.]+) from (\S+) to (\S+)$", timing, re.M)
    if not slacks:
        sys.exit("FAIL summary: no corner in pnr_timing.rpt")
    unrouted = re.search(r"^unrouted nets (\d+)$", timing, re.M)
    if not unrouted:
        sys.exit("FAIL summary: no unrouted net count in pnr_timing.rpt")
    rows += [(f"{check} slack {corner} (ps)", slack) for corner, check, slack, _, _ in slacks]
    rows += [("unrouted nets", unrouted.group(1))]
    rows += [
        (f"worst {check} {corner}", f"{start} -> {end}")
        for corner, check, slack, start, end in slacks
        if float(slack) < 0
    ]
    wall = pathlib.Path(work) / "wall_seconds"
    if wall.is_file():
        seconds = int(wall.read_text())
        rows += [("wall time", f"{seconds // 60} min {seconds % 60} s")]
    clean = (
        data["detailedroute__route__drc_errors"] == 0
        and data["detailedroute__antenna__violating__nets"] == 0
        and int(unrouted.group(1)) == 0
        and all(float(slack) >= 0 for _, _, slack, _, _ in slacks)
    )
    return rows, clean


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("work")
    parser.add_argument("stage", choices=["synth", "pnr"])
    args = parser.parse_args()
    rows, clean = synth(args.work) if args.stage == "synth" else pnr(args.work)
    for label, value in rows:
        print(f"{args.stage}: {label:<24} {value}")
    print(f"{'PASS' if clean else 'FAIL'} {args.stage}")
    return 0 if clean else 1


if __name__ == "__main__":
    sys.exit(main())
