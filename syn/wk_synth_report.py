#!/usr/bin/env python3
"""Summary of `make synth`: reads the reports of syn/wk_sta.tcl in REPORTS_DIR and prints the
cell and macro counts, the worst and total negative setup slack per clock and the worst paths
with the unit of their start and end. A missing report or a line it cannot read fails it.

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


def unit(name):
    """The unit of a pin or port: the top-level instance of the flattened name."""
    name = name.lstrip("\\")
    if "." not in name and "/" not in name:
        return "port"
    first = re.split(r"[./]", name, maxsplit=1)[0]
    return first[2:] if first.startswith("u_") else first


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

    # Paths between the clocks outside the exceptions' group are timed as synchronous ones.
    cdc = endpoints(rpt("wk_sta_cdc.rpt"), with_group=True)
    loose = [r for r in cdc if r[0] != "path delay"]
    print(f"paths between the clocks: {len(cdc)} listed, {len(loose)} without an exception")

    paths = []
    start = end = None
    for line in read(rpt("wk_sta_paths.rpt")):
        m = START.match(line)
        if m:
            start, end = m.group(1), None
            continue
        m = END.match(line)
        if m:
            end = m.group(1)
            continue
        m = SLACK.match(line)
        if m:
            if start is None or end is None:
                fail("wk_sta_paths.rpt: a slack without its start and end points")
            paths.append((float(m.group(1)), start, end))
            start = end = None
    if not paths:
        fail("wk_sta_paths.rpt: no path")
    paths.sort(key=lambda p: p[0])
    print(f"worst {min(args.paths, len(paths))} paths (slack ps, start unit -> end unit, "
          f"start -> end):")
    for slack, s, e in paths[:args.paths]:
        print(f"  {slack:8.1f}  {unit(s)} -> {unit(e)}  {s} -> {e}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
