#!/usr/bin/env python3
"""Summary of `make synth`: reads the reports of syn/wk_sta.tcl in REPORTS_DIR and prints the
timing mode (with or without pre-placement buffering) with the step's wall time and peak memory,
the cell and macro counts in all and per unit, the nets above the fanout limit, the worst and
total negative setup slack per clock, the failing endpoints grouped by the units of their path's
start and end, every endpoint of the crossings' exceptions, the drive-limit violations and the
worst paths with their units and logic depth. A missing report or a line it cannot read fails
it.

  wk_synth_report.py REPORTS_DIR [--paths N]
"""
import argparse
import os
import re
import sys

# Path groups: the three clocks (core, AXI, JTAG), and the crossings' maximum-delay exceptions.
GROUPS = ("clk_core", "clk_axi", "tck", "cdc")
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
# GNU time -v lines
TIME_WALL = re.compile(r"^\s*Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)$")
TIME_RSS = re.compile(r"^\s*Maximum resident set size \(kbytes\): (\d+)$")


def fail(msg):
    print(f"synth report: {msg}")
    sys.exit(1)


def read(path):
    if not os.path.isfile(path):
        fail(f"missing report {path}")
    with open(path) as f:
        return f.read().splitlines()


def endpoint_rows(path):
    """(path group, endpoint, slack) of the endpoint rows of a `-format end` report, every other
    line known."""
    rows = []
    group = None
    for line in read(path):
        line = line.strip()
        m = END_ROW.match(line)
        g = GROUP.match(line)
        if m:
            if group is None:
                fail(f"{path}: an endpoint before its path group")
            rows.append((group, m.group(1), float(m.group(4))))
        elif g:
            group = g.group(1)
        elif not END_SKIP.match(line):
            fail(f"{path}: unparsed line: {line}")
    return rows


def endpoints(path, with_group=False):
    """Slacks (with their path group) of the endpoint rows of a `-format end` report."""
    rows = endpoint_rows(path)
    return [(r[0], r[2]) for r in rows] if with_group else [r[2] for r in rows]


def run_time(path):
    """Wall time and peak memory (GB) of the timing step (GNU time -v)."""
    wall = rss = None
    for line in read(path):
        m = TIME_WALL.match(line)
        if m:
            wall = m.group(1)
        m = TIME_RSS.match(line)
        if m:
            rss = int(m.group(1))
    if wall is None or rss is None:
        fail(f"{path}: no wall time or peak memory")
    return wall, rss / 1024.0 / 1024.0


def drive_violations(path):
    """Violator counts of `report_check_types -max_slew -max_capacitance -max_fanout
    -violators`: per check, the rows under its header (pin or net, limit, value, slack)."""
    counts = {"slew": 0, "capacitance": 0, "fanout": 0}
    check = None
    for line in read(path):
        t = line.strip()
        h = re.match(r"^max (slew|capacitance|fanout)$", t)
        if h:
            check = h.group(1)
            continue
        if re.match(r"^(|-+|Pin\s+Limit\s+\S+\s+Slack|Net\s+Limit\s+\S+\s+Slack|"
                    r"Pin\s+Limit\s+Fanout\s+Slack|Scene: \S+|Corner: \S+)$", t):
            continue
        # OpenSTA leaves the slack column of a fanout row empty at a slack of -1.
        if re.match(r"^\S+(?: \(\S+\))?\s+-?\d+(\.\d+)?\s+-?\d+(\.\d+)?(\s+-?\d+(\.\d+)?)? +"
                    r"\((?:VIOLATED|MET)\)$", t):
            if check is None:
                fail(f"{path}: a violator before its check")
            counts[check] += 1
            continue
        fail(f"{path}: unparsed line: {line}")
    return counts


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
    mode = {}
    for line in read(rpt("wk_sta_mode.rpt")):
        m = re.fullmatch(r"(buffering) (on|off)|(fanout_limit) (\d+)", line)
        if not m:
            fail(f"wk_sta_mode.rpt: unparsed line: {line}")
        if m.group(1):
            mode["buffering"] = m.group(2)
        else:
            mode["fanout_limit"] = int(m.group(4))
    if set(mode) != {"buffering", "fanout_limit"}:
        fail("wk_sta_mode.rpt: mode missing")
    wall, gb = run_time(rpt("wk_sta_time.txt"))
    print(f"timing step: slow corner, pre-placement buffering {mode['buffering']}, "
          f"wall time {wall}, peak memory {gb:.2f} GB")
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

    lines = read(rpt("wk_sta_fanout.rpt"))
    m = re.fullmatch(r"nets_over_limit (\d+)", lines[0] if lines else "")
    if not m:
        fail("wk_sta_fanout.rpt: no net count")
    hfn = []
    for line in lines[1:]:
        r = re.fullmatch(r"(\d+) (\S+) (\S+) (constant|clock|reset|data)", line)
        if not r:
            fail(f"wk_sta_fanout.rpt: unparsed line: {line}")
        hfn.append((int(r.group(1)), r.group(2), r.group(3), r.group(4)))
    if len(hfn) != int(m.group(1)):
        fail("wk_sta_fanout.rpt: the net count differs from the rows")
    arrays = []
    for line in read(rpt("wk_sta_arrays.rpt")):
        m = re.fullmatch(r"(\S+) (\d+)", line)
        if not m:
            fail(f"wk_sta_arrays.rpt: unparsed line: {line}")
        arrays.append((int(m.group(2)), m.group(1)))
    print(f"flop arrays above 4,096 bits: {len(arrays)}")
    for bits, name in sorted(arrays, reverse=True):
        print(f"  {bits:7d}  {name}")

    kinds = {k: sum(1 for h in hfn if h[3] == k) for k in ("constant", "clock", "reset", "data")}
    print(f"nets above {mode['fanout_limit']} loads before buffering: {len(hfn)} "
          f"({kinds['constant']} constant, {kinds['clock']} clock, {kinds['reset']} reset, "
          f"{kinds['data']} data)"
          + ("" if mode["buffering"] == "on" else
             "; unbuffered in this timing: each has its driver's delay with the whole load"))
    print(f"  the {min(args.paths, kinds['data'])} largest data nets (loads, net, driver, unit):")
    for loads, net, driver, _ in [h for h in hfn if h[3] == "data"][:args.paths]:
        print(f"  {loads:7d}  {net}  driven by {driver} ({unit(driver)})")

    for name in GROUPS:
        worst = endpoints(rpt(f"wk_sta_{name}_wns.rpt"))
        if len(worst) != 1:
            fail(f"wk_sta_{name}_wns.rpt: no worst path for {name}")
        # The report lists every endpoint of slack 0 or less: a latch that borrows time to its
        # limit has slack 0 (met), which is listed but does not fail.
        failing = endpoints(rpt(f"wk_sta_{name}_tns.rpt"))
        if any(s > 0 for s in failing):
            fail(f"wk_sta_{name}_tns.rpt: a positive slack among the failing endpoints")
        failing = [s for s in failing if s < 0]
        what = "crossings (max-delay exceptions)" if name == "cdc" else name
        print(f"{what}: WNS {min(worst[0], 0):.1f} ps (worst slack {worst[0]:.1f} ps), "
              f"TNS {sum(failing):.1f} ps, {len(failing)} failing endpoints")
        # The worst path of each failing endpoint, grouped by the units of its start and end.
        rows = [r for r in summary(rpt(f"wk_sta_{name}_fail.rpt")) if r[2] < 0]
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

    # Paths between the core clock and the AXI or JTAG clock outside the exceptions' group are
    # timed as synchronous ones.
    cdc = endpoints(rpt("wk_sta_cdc.rpt"), with_group=True)
    loose = [r for r in cdc if r[0] != "path delay"]
    print(f"paths between the clocks: {len(cdc)} listed, {len(loose)} without an exception")

    # Every endpoint of the crossings' exceptions.
    cdc_all = endpoint_rows(rpt("wk_sta_cdc_all.rpt"))
    if not cdc_all or any(r[0] != "path delay" for r in cdc_all):
        fail("wk_sta_cdc_all.rpt: no crossing endpoint, or one outside the exceptions' group")
    print(f"crossing endpoints (max-delay exceptions): {len(cdc_all)}, worst slack "
          f"{min(r[2] for r in cdc_all):.1f} ps")
    for _, pin, slack in sorted(cdc_all, key=lambda r: r[2]):
        print(f"  {slack:8.1f}  {pin}")

    drv = drive_violations(rpt("wk_sta_drv.rpt"))
    print(f"drive-limit violators (first 200 per check): slew {drv['slew']}, capacitance "
          f"{drv['capacitance']}, fanout {drv['fanout']}")

    paths = sorted(full_paths(rpt("wk_sta_paths.rpt")), key=lambda p: p[0])
    print(f"worst {min(args.paths, len(paths))} paths (slack ps, logic depth in cells, units "
          f"from start to end, start -> end):")
    for slack, start, end, depth, path_units in paths[:args.paths]:
        print(f"  {slack:8.1f} {depth:3d}  {' > '.join(path_units)}  {start} -> {end}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
