#!/usr/bin/env python3
"""Summarizes the covergroups of the top-level tests from Verilator coverage data files.

Usage: ib_cov_report.py CONFIG FILE.dat...

Adds the bin counts of every file (one per test) and prints, per covergroup and coverpoint or
cross, the bins hit out of the bins defined, then the bins never hit. Only covergroup points
(type "covergroup") are read; line and toggle coverage are not part of this report.
"""
import collections
import re
import sys


def parse(path, counts):
    with open(path, errors="replace") as f:
        for line in f:
            m = re.match(r"C '(.*)' (\d+)\s*$", line)
            if not m:
                continue
            fields = dict(kv.split("\x02", 1) for kv in m.group(1).split("\x01")[1:]
                          if "\x02" in kv)
            if fields.get("t") != "covergroup":
                continue
            counts[fields.get("h", "?")] += int(m.group(2))


def main():
    cfg, files = sys.argv[1], sys.argv[2:]
    counts = collections.Counter()
    for p in files:
        parse(p, counts)
    if not counts:
        print(f"{cfg}: no covergroup data in {len(files)} files")
        return 1
    groups = collections.defaultdict(list)
    for name, n in counts.items():
        # __vlAnonCG_cg_pair.x_pair.c[1]_x_c[2] -> group cg_pair, point x_pair
        parts = name.split(".")
        group = parts[0].replace("__vlAnonCG_", "")
        point = parts[1] if len(parts) > 2 else "?"
        groups[(group, point)].append((".".join(parts[2:]), n))
    total_bins = total_hit = 0
    print(f"coverage ({cfg}, {len(files)} runs)")
    for (group, point), bins in sorted(groups.items()):
        hit = sum(1 for _, n in bins if n > 0)
        total_bins += len(bins)
        total_hit += hit
        print(f"  {group}.{point}: {hit}/{len(bins)} bins")
        missing = sorted(b for b, n in bins if n == 0)
        if missing:
            print("    not hit: " + ", ".join(missing[:40]) + (" ..." if len(missing) > 40 else ""))
    print(f"  total: {total_hit}/{total_bins} bins ({100.0 * total_hit / total_bins:.1f}%)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
