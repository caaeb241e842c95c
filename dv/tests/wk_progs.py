#!/usr/bin/env python3
"""Helpers of the top-level test flow.

  wk_progs.py spike --spike BIN [spike options] ELF...
      Runs each ELF on standalone Spike; each must end with tohost = 1.
  wk_progs.py run --expect pass|fail [--grep TEXT] -- COMMAND...
      Runs COMMAND; checks its exit status and, with --grep, that its output has TEXT.
  wk_progs.py top --cfg CFG -- COMMAND...
      Runs a top-level test COMMAND and judges the PERF lines the program prints (see
      judge_perf); the test passes if COMMAND passes and every judged figure meets its target.
  wk_progs.py xcheck --spike BIN [spike options] [--mutate] ELF RETIRE_LOG
      Runs ELF on standalone Spike with --log-commits and compares its commit trace with the
      retire log of the testbench up to the store to tohost. --mutate corrupts one record of
      the retire log first: the comparison must then fail.
"""
import argparse
import re
import subprocess
import sys

SPIKE_LINE = re.compile(r"^core\s+\d+:\s+(\d)\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)(.*)$")
RETIRE_LINE = re.compile(r"^\s*(\d+)\s+(\d)\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)(.*)$")
BOOT_PC = 0x80000000

# "PERF <name> <figure> <unit> target <relation> <target>" on the testbench console
# (wk_report and wk_report_max of the programs' library), or printed by a testbench monitor
# ("[tb] PERF", the wake-latency monitor); "target none" is printed only, and a
# bare "target <N>" reads as ">= N".
PERF_LINE = re.compile(
    r"^\[(?:console|tb)\] PERF (\S+) (\d+) (\S+) target (?:(none)|(>=|<=)? ?(\d+))$")
# The requirements' acceptance figures are on edge-application; the specification sets no
# sensor-gateway targets, so that configuration's figures are printed only.
JUDGED_CFGS = ("edge",)
# Figures that a program's run must print (in every configuration): a run without them has not
# measured what it is for and fails. The WFI program's wakes are measured by the wake monitor.
REQUIRED_FIGURES = {"pm_wfi_wake": ("wfi_wake_latency",)}


def spike_cmd(args, elf, commits):
    cmd = [args.spike, f"--isa={args.isa}", f"--priv={args.priv}",
           f"--pmpregions={args.pmpregions}", args.mem]
    if commits:
        cmd.append("--log-commits")
    return cmd + [elf]


def parse_spike(text, tohost):
    """Records of a --log-commits trace from the boot address to the store to tohost."""
    recs = []
    started = False
    for line in text.splitlines():
        m = SPIKE_LINE.match(line)
        if not m:
            continue
        priv, pc, insn, rest = int(m.group(1)), int(m.group(2), 16), int(m.group(3), 16), m.group(4)
        if not started:
            if pc != BOOT_PC:
                continue
            started = True
        tok = rest.split()
        rec = {"priv": priv, "pc": pc, "insn": insn, "rd": None, "load": None, "store": None}
        i = 0
        while i < len(tok):
            t = tok[i]
            if re.fullmatch(r"x\d+", t):
                if int(t[1:]) != 0:
                    rec["rd"] = (int(t[1:]), int(tok[i + 1], 16))
                i += 2
            elif t == "mem":
                addr = int(tok[i + 1], 16)
                if i + 2 < len(tok) and tok[i + 2].startswith("0x"):
                    rec["store"] = (addr, int(tok[i + 2], 16))
                    i += 3
                else:
                    rec["load"] = addr
                    i += 2
            else:
                i += 2 if i + 1 < len(tok) and tok[i + 1].startswith("0x") else 1
        recs.append(rec)
        if rec["store"] and rec["store"][0] == tohost:
            break
    return recs


def parse_retire(lines, tohost):
    """Retired (non-trap) records of a retire log up to the store to tohost."""
    recs = []
    for line in lines:
        m = RETIRE_LINE.match(line)
        if not m:
            continue
        priv, pc, insn, rest = int(m.group(2)), int(m.group(3), 16), int(m.group(4), 16), m.group(5)
        tok = rest.split()
        if "trap" in tok or "interrupt" in tok or "mismatch" in tok:
            continue
        rec = {"priv": priv, "pc": pc, "insn": insn, "rd": None, "load": None, "store": None,
               "nd": "nd" in tok}
        i = 0
        while i < len(tok):
            t = tok[i]
            if re.fullmatch(r"x\d+", t):
                rec["rd"] = (int(t[1:]), int(tok[i + 1], 16))
                i += 2
            elif t == "load":
                rec["load"] = int(tok[i + 1], 16)
                i += 3
            elif t == "store":
                size = int(tok[i + 2])
                mask = (1 << (8 * size)) - 1
                rec["store"] = (int(tok[i + 1], 16), int(tok[i + 3], 16) & mask, size)
                i += 4
            else:
                i += 1
        recs.append(rec)
        if rec["store"] and rec["store"][0] == tohost:
            break
    return recs


def fmt(r):
    return f"priv {r['priv']} pc {r['pc']:#x} insn {r['insn']:#x} rd {r['rd']} " \
           f"load {r['load']} store {r['store']}"


def compare(spike, core):
    for n, (s, c) in enumerate(zip(spike, core)):
        why = []
        if s["pc"] != c["pc"]:
            why.append("pc")
        if s["insn"] != c["insn"]:
            why.append("insn")
        if s["priv"] != c["priv"]:
            why.append("priv")
        if (s["rd"] is None) != (c["rd"] is None):
            why.append("rd written")
        elif s["rd"] and (s["rd"][0] != c["rd"][0] or (not c["nd"] and s["rd"][1] != c["rd"][1])):
            why.append("rd")
        # An AMO reads and writes: the retire record carries it as a store only. A failed SC
        # accesses memory in the record but leaves no trace in Spike's log.
        failed_sc = (c["insn"] & 0x7F) == 0x2F and (c["insn"] >> 27) == 3 and not s["store"]
        if s["load"] != c["load"] and not (s["store"] and c["store"]) and not failed_sc:
            why.append("load address")
        if (s["store"] is None) != (c["store"] is None):
            why.append("store")
        elif s["store"]:
            mask = (1 << (8 * c["store"][2])) - 1
            if s["store"][0] != c["store"][0] or (s["store"][1] & mask) != c["store"][1]:
                why.append("store address/data")
        if why:
            print(f"xcheck: record {n} differs ({', '.join(why)})")
            print(f"  spike : {fmt(s)}")
            print(f"  retire: {fmt(c)}")
            return False
    if len(spike) != len(core):
        print(f"xcheck: spike retired {len(spike)} records, the retire log {len(core)}")
        return False
    if not spike or not spike[-1]["store"]:
        print("xcheck: the trace never reached the store to tohost")
        return False
    return True


def judge_perf(lines, judged, required=()):
    """Judges the PERF lines of a test's output; returns the number of failures. A console line
    that starts a PERF line but does not parse is a failure (a figure that can't be read is
    never a pass), and so is each required figure that no line gives."""
    bad = 0
    seen = set()
    for line in lines:
        if not (line.startswith("[console] PERF") or line.startswith("[tb] PERF")):
            continue
        m = PERF_LINE.match(line.rstrip("\n"))
        if not m:
            print(f"perf: unparsed line: {line.rstrip()}")
            bad += 1
            continue
        name, fig, unit, none, rel, target = m.groups()
        seen.add(name)
        fig = int(fig)
        if none or int(target) == 0 and rel != "<=":
            print(f"perf: {name} {fig} {unit}: printed only (no target)")
            continue
        rel = rel or ">="
        target = int(target)
        what = f"perf: {name} {fig} {unit}, target {rel} {target}"
        if not judged:
            print(f"{what}: printed only (no target for this configuration)")
        elif fig >= target if rel == ">=" else fig <= target:
            print(f"{what}: met")
        else:
            print(f"{what}: MISSED")
            bad += 1
    for name in required:
        if name not in seen:
            print(f"perf: {name}: not measured (no PERF line)")
            bad += 1
    return bad


def tohost_of(elf):
    out = subprocess.run(["riscv64-unknown-elf-nm", elf], capture_output=True, text=True,
                         check=True).stdout
    for line in out.splitlines():
        parts = line.split()
        if len(parts) == 3 and parts[2] == "tohost":
            return int(parts[0], 16)
    raise SystemExit(f"{elf}: no tohost symbol")


def main():
    ap = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawTextHelpFormatter)
    sub = ap.add_subparsers(dest="cmd", required=True)
    for name in ("spike", "xcheck"):
        p = sub.add_parser(name)
        p.add_argument("--spike", required=True)
        p.add_argument("--isa", default="rv64imafdc_zicsr_zifencei_zicntr_zihpm_svadu")
        p.add_argument("--priv", default="MSU")
        p.add_argument("--pmpregions", default="8")
        p.add_argument("--mem", required=True)
        p.add_argument("--timeout", type=int, default=120)
    sub.choices["spike"].add_argument("elfs", nargs="+")
    sub.choices["xcheck"].add_argument("--mutate", action="store_true")
    sub.choices["xcheck"].add_argument("elf")
    sub.choices["xcheck"].add_argument("retire_log")
    p = sub.add_parser("top")
    p.add_argument("--cfg", required=True)
    p.add_argument("command", nargs=argparse.REMAINDER)
    p = sub.add_parser("run")
    p.add_argument("--expect", choices=("pass", "fail"), required=True)
    p.add_argument("--grep")
    p.add_argument("command", nargs=argparse.REMAINDER)
    args = ap.parse_args()

    if args.cmd == "spike":
        bad = 0
        for elf in args.elfs:
            r = subprocess.run(spike_cmd(args, elf, False), capture_output=True, text=True,
                               timeout=args.timeout)
            ok = r.returncode == 0
            print(f"{'PASS' if ok else 'FAIL'} spike {elf} (exit {r.returncode})"
                  f"{'' if ok else ': ' + (r.stdout + r.stderr).strip()[-200:]}")
            bad += not ok
        return 1 if bad else 0

    if args.cmd == "run":
        cmd = args.command[1:] if args.command and args.command[0] == "--" else args.command
        r = subprocess.run(cmd, capture_output=True, text=True)
        out = r.stdout + r.stderr
        sys.stdout.write(out)
        passed = r.returncode == 0
        if passed != (args.expect == "pass"):
            print(f"run: expected {args.expect}, exit status {r.returncode}")
            return 1
        if args.grep and args.grep not in out:
            print(f"run: output lacks '{args.grep}'")
            return 1
        print(f"run: {args.expect} as expected")
        return 0

    if args.cmd == "top":
        cmd = args.command[1:] if args.command and args.command[0] == "--" else args.command
        # The output is passed through as it comes, so that a run killed by its time limit
        # still leaves its log.
        lines = []
        with subprocess.Popen(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, errors="replace") as proc:
            for line in proc.stdout:
                sys.stdout.write(line)
                sys.stdout.flush()
                lines.append(line)
        elf = next((a[len("+elf="):] for a in cmd if a.startswith("+elf=")), "")
        prog = elf.rsplit("/", 1)[-1].removesuffix(".elf")
        bad = judge_perf(lines, args.cfg in JUDGED_CFGS, REQUIRED_FIGURES.get(prog, ()))
        if proc.returncode != 0:
            print(f"top: test exit status {proc.returncode}")
            return 1
        if bad:
            print(f"top: {bad} figure(s) missed or unparsed")
            return 1
        return 0

    tohost = tohost_of(args.elf)
    r = subprocess.run(spike_cmd(args, args.elf, True), capture_output=True, text=True,
                       timeout=args.timeout)
    if r.returncode != 0:
        print(f"xcheck: spike failed on {args.elf} (exit {r.returncode})")
        return 1
    spike = parse_spike(r.stderr + r.stdout, tohost)
    try:
        with open(args.retire_log) as f:
            lines = f.readlines()
    except OSError as e:
        print(f"xcheck: no retire log for {args.elf}: {e}")
        return 1
    if args.mutate:
        # Corrupt the destination value (or else the PC) of a record in the middle.
        idx = [i for i, l in enumerate(lines) if RETIRE_LINE.match(l)]
        if not idx:
            print("xcheck: empty retire log")
            return 1
        i = idx[len(idx) // 2]
        new = re.sub(r" x(\d+) 0x([0-9a-f]+)",
                     lambda m: f" x{m.group(1)} 0x{int(m.group(2), 16) ^ 1:016x}",
                     lines[i], count=1)
        if new == lines[i]:
            new = re.sub(r"0x([0-9a-f]{16})", lambda m: f"0x{int(m.group(1), 16) + 4:016x}",
                         lines[i], count=1)
        lines[i] = new
    core = parse_retire(lines, tohost)
    ok = compare(spike, core)
    print(f"xcheck: {args.elf}: {len(spike)} spike records, {len(core)} retired: "
          f"{'match' if ok else 'MISMATCH'}")
    if args.mutate:
        return 0 if not ok else 1
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
