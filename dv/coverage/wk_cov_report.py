#!/usr/bin/env python3
"""Lists the covergroup bins of a Verilator coverage data file (merged with
verilator_coverage --write) with their counts, per covergroup, and the bins never hit.
Usage: wk_cov_report.py COVERAGE_DAT. Exit status 1 if the file has no covergroup bin."""
import collections
import re
import sys

LINE = re.compile(r"^C '(.*)' (\d+)$")


def points(path):
    with open(path, encoding="latin-1") as f:
        for line in f:
            m = LINE.match(line.rstrip("\n"))
            if not m:
                continue
            fields = dict(kv.split("\x02", 1) for kv in m.group(1).split("\x01")[1:])
            if fields.get("t") == "covergroup":
                yield fields.get("h", "?"), int(m.group(2))


def main():
    groups = collections.OrderedDict()
    for name, count in points(sys.argv[1]):
        group = name.split(".")[0]
        groups.setdefault(group, collections.OrderedDict())
        groups[group][name] = groups[group].get(name, 0) + count
    if not groups:
        print("no covergroup bins in %s" % sys.argv[1])
        return 1
    total = hit = 0
    for group, bins in groups.items():
        n_hit = sum(1 for c in bins.values() if c)
        total += len(bins)
        hit += n_hit
        print("%s: %d of %d bins hit" % (group, n_hit, len(bins)))
        for name, count in bins.items():
            print("  %-48s %10d%s" % (name, count, "" if count else "  (never hit)"))
    print("covergroup bins: %d of %d hit" % (hit, total))
    return 0


if __name__ == "__main__":
    sys.exit(main())
