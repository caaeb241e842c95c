#!/usr/bin/env python3
"""Summary of `make synth`: reads the reports of syn/wk_sta.tcl in REPORTS_DIR and prints the
cell and macro counts in all and per unit, the worst and total negative setup slack per clock,
the failing endpoints grouped by the units of their path's start and end, and the worst paths
with their units and logic depth. A missing report or a line it cannot read fails it.

  wk_synth_report.py REPORTS_DIR [--paths N]
"""
import argparse
import os
import re
import sys

# Path groups: the two clocks, and the crossings' maximum-delay exceptions.
GROUPS = ("clk_core", "clk_axi", "cdc")
# An endpoint row of `report_checks -format end`: pin (cell), required, arrival, slack.
END_ROW = re.compile(r"^(\S+)(?: \(\S+\))?\s+(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+)"
                     r"(?: \((?:VIOLATED|MET)\))?$")
GROUP = re.compile(r"^max_delay/setup group (.+)$")
END_SKIP = re.compile(r"^(|Required\s+Actual|Endpoint\s+Delay\s+Delay\s+Slack|-+|No paths found\.)$")
# A row of `report_checks -format summary`: start pin (cell), end pin (cell), slack.
SUMMARY_ROW = re.compile(r"^(\S+) \(\S+\)\s+(\S+) \(\S+\)\s+(-?\d+\.\d+)$")
SUMMARY_SKIP = re.compile(r"^(|Startpoint\s+Endpoint\s+Slack|-+|No paths found\.)$")
# A data-path row of `report_checks -format full`: delay, time, edge, pin (cell or port).
PATH_ROW = re.compile(r"^\s*-?\d+\.\d+\s+-?\d+\.\d+\s+[\^v]\s+(\S+) \((\S+)\)$")
ARRIVAL = re.compile(r"^\s*-?\d+\.\d+\s+data arrival time$")
START = re.compile(r"^Startpoint: (\S+)")
END = re.compile(r"^Endpoint: (\S+)")
SLACK = re.compile(r"^\s*(-?\d+\.\d+)\s+slack \((?:VIOLATED|MET)\)$")


def fail(msg):
    print(f"synth report: {msg}")
    sys.exit(1)


def read(path):
    if not os.path.isfile(path):
        fail(f"missing report {path}")
    with open(path) as f:
        return f.read().splitlines()


def endpoints(path, with_group=False):
    """Slacks (with their path group) of the endpoint rows of a `-format end` report, every
    other line known."""
    rows = []
    group = None
    for line in read(path):
        line = line.strip()
        m = END_ROW.match(line)
        g = GROUP.match(line)
        if m:
            if group is None:
                fail(f"{path}: an endpoint before its path group")
            rows.append((group, float(m.group(4))))
        elif g:
            group = g.group(1)
        elif not END_SKIP.match(line):
            fail(f"{path}: unparsed line: {line}")
    return rows if with_group else [r[1] for r in rows]


def summary(path):
    """(start, end, slack) of the rows of a `-format summary` report, every other line known."""
    rows = []
    for line in read(path):
        line = line.strip()
        m = SUMMARY_ROW.match(line)
        if m:
            rows.append((m.group(1), m.group(2), float(m.group(3))))
        elif not SUMMARY_SKIP.match(line):
            fail(f"{path}: unparsed line: {line}")
    return rows


def unit(name):
    """The unit of a pin or port: the first level under wk_core of the hierarchical name (a
    level kept as a module is followed by "/", one flattened into its parent by ".")."""
    name = name.lstrip("\\")
    if "." not in name and "/" not in name:
        return "port"
    first = re.split(r"[./]", name, maxsplit=1)[0]
    return first[2:] if first.startswith("u_") else first


def full_paths(path):
    """(slack, start, end, depth, units) of each path of a `-format full` report. The depth
    counts the cells of the data path between its start and end point (buffers included); the
    units are those of the start, of each such cell and of the end, repeats merged."""
    paths = []
    start = end = None
    cells = None
    for line in read(path):
        m = START.match(line)
        if m:
            start, end, cells = m.group(1), None, []
            continue
        m = END.match(line)
        if m:
            end = m.group(1)
            continue
        m = PATH_ROW.match(line)
        if m and isinstance(cells, list):
            pin, cell = m.groups()
            if cell not in ("in", "out", "input", "output") and "/" in pin:
                inst = pin.rsplit("/", 1)[0]
                if inst not in (start, end) and inst not in cells:
                    cells.append(inst)
            continue
        if ARRIVAL.match(line) and isinstance(cells, list):
            cells = tuple(cells)
            continue
        m = SLACK.match(line)
        if m:
            if start is None or end is None or not isinstance(cells, tuple):
                fail(f"{path}: a slack without its start point, end point and data path")
            units = [unit(start)]
            for u in [unit(c) for c in cells] + [unit(end)]:
                if u != units[-1]:
                    units.append(u)
            paths.append((float(m.group(1)), start, end, len(cells), units))
            start = end = cells = None
    if not paths:
        fail(f"{path}: no path")
    return paths


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("reports")
    ap.add_argument("--paths", type=int, default=20)
    args = ap.parse_args()
    rpt = lambda n: os.path.join(args.reports, n)

    if read(rpt("wk_sta_done.rpt")) != ["wk_sta done"]:
        fail("the timing step did not finish")
    counts = {}
    for line in read(rpt("wk_sta_cells.rpt")):
        m = re.fullmatch(r"(cells|macros|cells_buffered) (\d+)", line)
        if not m:
            fail(f"wk_sta_cells.rpt: unparsed line: {line}")
        counts[m.group(1)] = int(m.group(2))
    if set(counts) != {"cells", "macros", "cells_buffered"}:
        fail("wk_sta_cells.rpt: counts missing")
    print(f"cells {counts['cells']} (after pre-placement buffering {counts['cells_buffered']}), "
          f"macros {counts['macros']}")

    units = []
    for line in read(rpt("wk_sta_units.rpt")):
        m = re.fullmatch(r"(\S+) (\d+) (\d+)", line)
        if not m:
            fail(f"wk_sta_units.rpt: unparsed line: {line}")
        units.append((m.group(1), int(m.group(2)), int(m.group(3))))
    if sum(u[1] for u in units) != counts["cells"] or sum(u[2] for u in units) != counts["macros"]:
        fail("wk_sta_units.rpt: the units' counts do not add up to the totals")
    print("cells and macros per unit (before buffering):")
    for name, ncells, nmacros in sorted(units, key=lambda u: -u[1]):
        print(f"  {unit(name + '/') if name != 'wk_core' else name:16s} {ncells:8d} {nmacros:4d}")

    for name in GROUPS:
        worst = endpoints(rpt(f"wk_sta_{name}_wns.rpt"))
        if len(worst) != 1:
            fail(f"wk_sta_{name}_wns.rpt: no worst path for {name}")
        failing = endpoints(rpt(f"wk_sta_{name}_tns.rpt"))
        if any(s >= 0 for s in failing):
            fail(f"wk_sta_{name}_tns.rpt: a non-negative slack among the failing endpoints")
        what = "crossings (max-delay exceptions)" if name == "cdc" else name
        print(f"{what}: WNS {min(worst[0], 0):.1f} ps (worst slack {worst[0]:.1f} ps), "
              f"TNS {sum(failing):.1f} ps, {len(failing)} failing endpoints")
        # The worst path of each failing endpoint, grouped by the units of its start and end.
        rows = summary(rpt(f"wk_sta_{name}_fail.rpt"))
        if len(rows) != len(failing) or abs(sum(r[2] for r in rows) - sum(failing)) > 1.0:
            fail(f"wk_sta_{name}_fail.rpt: its paths differ from the failing endpoints")
        by_units = {}
        for start, end, slack in rows:
            key = (unit(start), unit(end))
            n, wns, tns = by_units.get(key, (0, 0.0, 0.0))
            by_units[key] = (n + 1, min(wns, slack), tns + slack)
        if by_units:
            print("  failing endpoints by start unit -> end unit (count, worst ps, total ps):")
        for (su, eu), (n, wns, tns) in sorted(by_units.items(), key=lambda i: i[1][1]):
            print(f"    {su} -> {eu}: {n}, {wns:.1f}, {tns:.1f}")

    # Paths between the clocks outside the exceptions' group are timed as synchronous ones.
    cdc = endpoints(rpt("wk_sta_cdc.rpt"), with_group=True)
    loose = [r for r in cdc if r[0] != "path delay"]
    print(f"paths between the clocks: {len(cdc)} listed, {len(loose)} without an exception")

    paths = sorted(full_paths(rpt("wk_sta_paths.rpt")), key=lambda p: p[0])
    print(f"worst {min(args.paths, len(paths))} paths (slack ps, logic depth in cells, units "
          f"from start to end, start -> end):")
    for slack, start, end, depth, path_units in paths[:args.paths]:
        print(f"  {slack:8.1f} {depth:3d}  {' > '.join(path_units)}  {start} -> {end}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
