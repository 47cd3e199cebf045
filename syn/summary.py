#!/usr/bin/env python3
# =============================================================================
# summary.py : results table of a synthesis or layout run
# =============================================================================
import argparse
import glob
import json
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class Missing(Exception):
    pass


# -----------------------------------------------------------------------------
# Reading
# -----------------------------------------------------------------------------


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
            raise Missing(f"readable {path.name}")
    return merged


def read(path):
    if not path.is_file():
        sys.exit(f"FAIL summary: {path.name} was not written")
    return path.read_text()


def need(found, what):
    if found is None:
        raise Missing(what)
    return found


def count(data, key):
    value = need(data.get(key), f"metric {key}")
    if not isinstance(value, int) or value < 0:
        raise Missing(f"metric {key} reads {value!r}")
    return value


# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

def synth(work):
    reports = one_dir(work, "reports")
    stat = read(reports / "synth_stat.txt")
    timing = read(reports / "synth_timing.rpt")
    # A hierarchical netlist ends with totals over the whole design
    stat = stat.split("=== design hierarchy ===")[-1]
    cells = re.search(r"^\s+(\d+)\s+\S+\s+cells$", stat, re.M)
    area = re.search(r"Chip area for (?:top )?module '\\?(\S+)': ([0-9.]+)", stat)
    macros = re.findall(r"^\s+(\d+)\s+\S+\s+(fake\w+)$", stat, re.M)
    if not cells or not area:
        sys.exit("FAIL summary: no cell count or area in synth_stat.txt")
    rows = [
        ("design", area.group(1)),
        ("cells", cells.group(1)),
        ("area (um2)", area.group(2)),
        ("macros", ", ".join(f"{number} {name}" for number, name in macros) or "none"),
    ]
    slack = {}
    for kind in ("worst", "buffered"):
        for corner in CORNERS:
            line = re.search(rf"^corner {corner} {kind} setup slack (-?[0-9.]+)$", timing, re.M)
            if not line:
                sys.exit(f"FAIL summary: no {kind} setup slack of corner {corner} in synth_timing.rpt")
            slack[(kind, corner)] = float(line.group(1))
    rows += [(f"setup slack {corner} (ps)", slack[("worst", corner)]) for corner in CORNERS]
    rows += [(f"buffered slack {corner} (ps)", slack[("buffered", corner)]) for corner in CORNERS]
    resets = re.findall(r"^corner (\w+) reset network setup slack (-?[0-9.]+)$", timing, re.M)
    rows += [(f"reset net slack {corner} (ps)", value) for corner, value in resets]
    return rows, all(slack[("buffered", corner)] >= 0 for corner in CORNERS)


# -----------------------------------------------------------------------------
# Layout of one unit
# -----------------------------------------------------------------------------

def layout(work):
    """Figures of one laid-out unit, or Missing naming the first one absent."""
    work = pathlib.Path(work)
    found = sorted(work.glob("logs/*/*/*"))
    if len(found) != 1:
        raise Missing(f"one logs folder, found {len(found)}")
    data = metrics(found[0])
    found = sorted(work.glob("reports/*/*/*"))
    if len(found) != 1:
        raise Missing(f"one reports folder, found {len(found)}")
    report = found[0] / "pnr_timing.rpt"
    if not report.is_file():
        raise Missing("pnr_timing.rpt")
    timing = report.read_text()

    figures = {
        "drc": count(data, "detailedroute__route__drc_errors"),
        "antenna": count(data, "detailedroute__antenna__violating__nets"),
        "cells": count(data, "finish__design__instance__count__stdcell"),
        "macros": count(data, "finish__design__instance__count__macros"),
        "area": need(data.get("finish__design__instance__area"), "metric finish__design__instance__area"),
    }
    for label in ("routed", "unrouted"):
        line = re.search(rf"^{label} nets (\d+)$", timing, re.M)
        figures[label] = int(need(line, f"{label} net count in pnr_timing.rpt").group(1))

    # A corner without a path prints "slack none", which is a failure here
    for corner in CORNERS:
        for check in CHECKS:
            line = re.search(
                rf"^corner {corner} {check} slack (-?[0-9.]+) from (\S+) to (\S+)$", timing, re.M
            )
            line = need(line, f"{check} slack of corner {corner} in pnr_timing.rpt")
            figures[(check, corner)] = (float(line.group(1)), line.group(2), line.group(3))

    wall = work / "wall_seconds"
    if not wall.is_file():
        raise Missing("wall_seconds")
    figures["seconds"] = int(wall.read_text())

    figures["clean"] = (
        figures["drc"] == 0
        and figures["antenna"] == 0
        and figures["unrouted"] == 0
        and all(figures[(check, corner)][0] >= 0 for corner in CORNERS for check in CHECKS)
    )
    return figures


def pnr(work):
    try:
        figures = layout(work)
    except Missing as missing:
        sys.exit(f"FAIL summary: {work}: no {missing}")
    rows = [
        ("routing violations", figures["drc"]),
        ("antenna violating nets", figures["antenna"]),
        ("cells", figures["cells"]),
        ("area (um2)", figures["area"]),
        ("macros", figures["macros"]),
        ("routed nets", figures["routed"]),
        ("unrouted nets", figures["unrouted"]),
    ]
    rows += [
        (f"{check} slack {corner} (ps)", figures[(check, corner)][0])
        for corner in CORNERS
        for check in CHECKS
    ]
    rows += [
        (f"worst {check} {corner}", f"{start} -> {end}")
        for corner in CORNERS
        for check in CHECKS
        for slack, start, end in [figures[(check, corner)]]
        if slack < 0
    ]
    seconds = figures["seconds"]
    rows += [("wall time", f"{seconds // 60} min {seconds % 60} s")]
    return rows, figures["clean"]


# -----------------------------------------------------------------------------
# Layout table of the synthesis document
# -----------------------------------------------------------------------------

TABLE_HEAD = [
    "Target", "Cells", "Routed nets", "Unrouted nets", "DRC", "Antenna",
    "Setup WC", "Hold WC", "Setup BC", "Hold BC", "Wall time", "Result",
]
TABLE_WIDTHS = "10 9 9 9 6 8 8 8 8 8 9 8"


def slack_text(value):
    return f"{value:+,.1f}".replace("-", "\u2212")


def table_row(name, figures):
    return [
        f"``pnr-{name}``",
        f"{figures['cells']:,}",
        f"{figures['routed']:,}",
        f"{figures['unrouted']:,}",
        f"{figures['drc']:,}",
        f"{figures['antenna']:,}",
        slack_text(figures[("setup", "WC")][0]),
        slack_text(figures[("hold", "WC")][0]),
        slack_text(figures[("setup", "BC")][0]),
        slack_text(figures[("hold", "BC")][0]),
        f"{round(figures['seconds'] / 60)} min",
        "pass" if figures["clean"] else "fail",
    ]


def list_row(cells):
    return [f"   {'*' if column == 0 else ' '} - {cell}" for column, cell in enumerate(cells)]


def table(root, names=None):
    """Print the table; with names, fail unless each of them was laid out and passes."""
    if names:
        units = [pathlib.Path(root) / name for name in names]
    else:
        units = sorted(path for path in pathlib.Path(root).iterdir() if path.is_dir())
    if not units:
        sys.exit(f"FAIL summary: no unit folder under {root}")
    lines = [
        ".. list-table::",
        "   :header-rows: 1",
        f"   :widths: {TABLE_WIDTHS}",
        "",
    ]
    lines += list_row(TABLE_HEAD)
    failed = []
    for unit in units:
        try:
            figures = layout(unit)
        except Missing as missing:
            failed.append(f"FAIL summary: {unit}: no {missing}")
            continue
        lines += list_row(table_row(unit.name, figures))
        if names and not figures["clean"]:
            failed.append(f"FAIL summary: pnr-{unit.name} misses the layout requirements")
    print("\n".join(lines))
    for line in failed:
        print(line, file=sys.stderr)
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description="Results of an OpenROAD flow run")
    parser.add_argument("work", help="work folder of one run, or build/syn/pnr for table and check")
    parser.add_argument("stage", choices=["synth", "pnr", "table", "check"])
    parser.add_argument("names", nargs="*", help="units that check requires")
    args = parser.parse_args()
    if args.stage == "table":
        return table(args.work)
    if args.stage == "check":
        if not args.names:
            sys.exit("FAIL summary: check needs the unit names")
        return table(args.work, args.names)
    rows, clean = synth(args.work) if args.stage == "synth" else pnr(args.work)
    for label, value in rows:
        print(f"{args.stage}: {label:<24} {value}")
    print(f"{'PASS' if clean else 'FAIL'} {args.stage}")
    return 0 if clean else 1


if __name__ == "__main__":
    sys.exit(main())
