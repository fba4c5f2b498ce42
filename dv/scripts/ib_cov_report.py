#!/usr/bin/env python3
"""Summarizes the covergroups of the top-level tests from Verilator coverage data files.

Usage: ib_cov_report.py [--check] CONFIG FILE.dat...

Adds the bin counts of every file (one per test) and prints, per covergroup and coverpoint or
cross, the bins hit out of the bins defined, then the bins never hit. Bins declared illegal or
ignored (bin_type in the data file) are listed apart and not counted. Only covergroup points
(type "covergroup") are read; line and toggle coverage are not part of this report.

A missing file (a test that did not end normally writes none) is listed; its bins count as not
hit. With --check the exit status is 1 when a bin was not hit or when no covergroup data was
found; the last line then lists the bins not hit.
"""
import collections
import os
import re
import sys


def parse(path, counts, excluded):
    with open(path, errors="replace") as f:
        for line in f:
            m = re.match(r"C '(.*)' (\d+)\s*$", line)
            if not m:
                continue
            fields = dict(kv.split("\x02", 1) for kv in m.group(1).split("\x01")[1:]
                          if "\x02" in kv)
            if fields.get("t") != "covergroup":
                continue
            name = fields.get("h", "?")
            if fields.get("bin_type") in ("illegal", "ignore"):
                excluded[name] = fields["bin_type"]
                continue
            counts[name] += int(m.group(2))


def main():
    args = sys.argv[1:]
    check = bool(args) and args[0] == "--check"
    if check:
        args = args[1:]
    if not args:
        print(__doc__)
        return 2
    cfg, files = args[0], args[1:]
    counts = collections.Counter()
    excluded = {}
    missing_files = [p for p in files if not os.path.isfile(p)]
    for p in files:
        if os.path.isfile(p):
            parse(p, counts, excluded)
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
    not_hit = []
    print(f"coverage ({cfg}, {len(files) - len(missing_files)} runs)")
    for (group, point), bins in sorted(groups.items()):
        hit = sum(1 for _, n in bins if n > 0)
        total_bins += len(bins)
        total_hit += hit
        print(f"  {group}.{point}: {hit}/{len(bins)} bins")
        missing = sorted(b for b, n in bins if n == 0)
        if missing:
            print("    not hit: " + ", ".join(missing))
            not_hit += [f"{group}.{point}.{b}" for b in missing]
    for name, kind in sorted(excluded.items()):
        print(f"  excluded ({kind}): {name.replace('__vlAnonCG_', '')}")
    print(f"  total: {total_hit}/{total_bins} bins ({100.0 * total_hit / total_bins:.1f}%)")
    for p in missing_files:
        print(f"  missing data file (the test did not end normally): {p}")
    if check and not_hit:
        print(f"{cfg}: cover points not hit: " + ", ".join(not_hit))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
