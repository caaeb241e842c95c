#!/usr/bin/env python3
"""Summary of `make pnr`: for each unit laid out by the OpenROAD flow under PNR_WORK/<unit>, reads
the flow's reports and prints routed and unrouted nets, the router's DRC count, the worst setup
and hold slack at each corner, the logic cell count, area and utilization, and the wall time and
peak memory of the run. Fails on an unrouted net, a DRC violation, a negative slack, a port
without a minimum delay beside its maximum (so that hold is checked at every port), and on a
report or a section of one that is missing or cannot be parsed.

  wk_pnr_report.py [--cfg sensor] PNR_WORK UNIT...
"""
import argparse
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
FINAL_CELLS = re.compile(r"^cells (\d+) area (\d+\.\d+) core_area (\d+\.\d+) "
                         r"utilization (\d+\.\d+) macros (\d+)$")
FINAL_NETS = re.compile(r"^nets (\d+) routed (\d+) unrouted (\d+)$")
FINAL_SLACK = re.compile(r"^(setup|hold) (\S+) (-?\d+\.\d+|none) (\d+)$")
FINAL_PORTS = re.compile(r"^ports_without_min (\d+)$")
# GNU time -v lines
TIME_WALL = re.compile(r"^\s*Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)$")
TIME_RSS = re.compile(r"^\s*Maximum resident set size \(kbytes\): (\d+)$")


class ReportError(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path) as f:
        return f.read().splitlines()


def final_report(path):
    """The unit summary written by syn/wk_pnr_final.tcl; every line must parse."""
    cells = nets = no_min = None
    slack = {}
    for line in read(path):
        m = FINAL_CELLS.match(line)
        if m:
            cells = dict(cells=int(m.group(1)), area=float(m.group(2)),
                         core_area=float(m.group(3)), util=float(m.group(4)),
                         macros=int(m.group(5)))
            continue
        m = FINAL_NETS.match(line)
        if m:
            nets = dict(nets=int(m.group(1)), routed=int(m.group(2)),
                        unrouted=int(m.group(3)))
            continue
        m = FINAL_SLACK.match(line)
        if m:
            ws = None if m.group(3) == "none" else float(m.group(3))
            slack[(m.group(1), m.group(2))] = (ws, int(m.group(4)))
            continue
        m = FINAL_PORTS.match(line)
        if m:
            no_min = int(m.group(1))
            continue
        raise ReportError(f"{path}: unparsed line: {line}")
    if cells is None or nets is None or no_min is None:
        raise ReportError(f"{path}: cell, net or port-delay section missing")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (check, corner) not in slack:
                raise ReportError(f"{path}: no {check} slack at {corner}")
    return cells, nets, slack, no_min


def drc_count(logs, reports):
    """Violations left by the detailed router: its metric, checked against its DRC report
    (one 'violation type' entry per violation; an empty report for none)."""
    path = os.path.join(logs, "5_2_route.json")
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path) as f:
        try:
            metrics = json.load(f)
        except json.JSONDecodeError as e:
            raise ReportError(f"{path}: {e}")
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    count = int(metrics[key])
    rpt = os.path.join(reports, "5_route_drc.rpt")
    if os.path.isfile(rpt):
        listed = sum(1 for line in read(rpt) if line.startswith("violation type"))
        if listed != count:
            raise ReportError(f"{rpt}: {listed} violations listed, the metric says {count}")
    elif count != 0:
        raise ReportError(f"missing report {rpt} with {count} violations")
    return count


def run_time(path):
    """Wall time and peak memory of the whole flow run (GNU time -v of make pnr)."""
    wall = rss = None
    for line in read(path):
        m = TIME_WALL.match(line)
        if m:
            wall = m.group(1)
        m = TIME_RSS.match(line)
        if m:
            rss = int(m.group(1))
    if wall is None or rss is None:
        raise ReportError(f"{path}: no wall time or peak memory")
    return wall, rss / 1024.0 / 1024.0


def unit_summary(work, unit, cfg):
    base = f"asap7/{unit}_{cfg}/base"
    unit_dir = os.path.join(work, unit)
    reports = os.path.join(unit_dir, "reports", base)
    logs = os.path.join(unit_dir, "logs", base)
    cells, nets, slack, no_min = final_report(os.path.join(reports, "wk_pnr_final.rpt"))
    drc = drc_count(logs, reports)
    wall, gb = run_time(os.path.join(unit_dir, "time.txt"))
    problems = []
    if nets["unrouted"]:
        problems.append(f"{nets['unrouted']} unrouted nets")
    if drc:
        problems.append(f"{drc} DRC violations")
    if no_min:
        problems.append(f"{no_min} ports without a minimum delay (wk_port_min.rpt)")
    for (check, corner), (ws, n) in sorted(slack.items()):
        if ws is not None and ws < 0:
            problems.append(f"{check} at {corner}: {ws:.1f} ps, {n} endpoints")
    if all(slack[("setup", c)][0] is None for c in CORNERS):
        problems.append("no constrained setup path")
    return dict(cells=cells, nets=nets, slack=slack, drc=drc, wall=wall, gb=gb,
                problems=problems)


def fmt_slack(v):
    ws, n = v
    return "none" if ws is None else f"{ws:.1f}" + (f" ({n})" if ws < 0 else "")


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--cfg", default="sensor")
    ap.add_argument("work")
    ap.add_argument("units", nargs="+")
    args = ap.parse_args()

    failed = []
    head = (f"{'unit':14s} {'cells':>8s} {'macros':>6s} {'area um2':>10s} {'util':>6s} "
            f"{'nets':>8s} {'unrouted':>8s} {'DRC':>5s} "
            + " ".join(f"{c + ' ' + k:>10s}" for c in CORNERS for k in ("setup", "hold"))
            + f" {'wall':>9s} {'peak GB':>7s}")
    print("layout of each unit (slack in ps at each corner, violating endpoints in brackets)")
    print(head)
    for unit in args.units:
        try:
            s = unit_summary(args.work, unit, args.cfg)
        except ReportError as e:
            print(f"{unit:14s} FAILED: {e}")
            failed.append(unit)
            continue
        c, n = s["cells"], s["nets"]
        slacks = " ".join(f"{fmt_slack(s['slack'][(k, corner)]):>10s}"
                          for corner in CORNERS for k in ("setup", "hold"))
        print(f"{unit:14s} {c['cells']:8d} {c['macros']:6d} {c['area']:10.1f} "
              f"{c['util']:6.3f} {n['nets']:8d} {n['unrouted']:8d} {s['drc']:5d} {slacks} "
              f"{s['wall']:>9s} {s['gb']:7.2f}")
        if s["problems"]:
            print(f"{'':14s} FAILED: {'; '.join(s['problems'])}")
            failed.append(unit)
    print(f"pnr: {len(args.units) - len(failed)} units passed, {len(failed)} failed"
          + (f" ({' '.join(failed)})" if failed else ""))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
