#!/usr/bin/env python3
"""Line and branch coverage of the RTL over the top-level tests of both configurations.

Usage: ib_line_cov.py [--min PCT] EXCLUSIONS INFO

INFO is the lcov file that verilator_coverage --write-info makes from the tests' coverage data
files (Verilator --coverage-line: a DA record per line, a BRDA record per branch arm). Only files
under rtl/ count; the union over every test and both configurations is taken (a line or branch
is hit when any test hit it).

EXCLUSIONS lists ranges that do not count, one per line: "path first-last reason". The reason is
required; a range that matches no instrumented line is an error, so that a stale exclusion
cannot hide anything.

Prints per unit (rtl/<unit>) and in total the lines and branches hit out of those instrumented,
then every line and branch arm not hit. The exit status is 1 when either total is below PCT
(default 90), when no RTL line was found, or when the exclusions cannot be read.
"""
import collections
import sys


def read_info(path):
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    cur = None
    with open(path) as f:
        for raw in f:
            rec = raw.strip()
            if rec.startswith("SF:"):
                cur = rec[3:]
            elif rec.startswith("DA:") and cur:
                num, count = rec[3:].split(",")[:2]
                n = int(num)
                lines[cur][n] = max(lines[cur].get(n, 0), int(count))
            elif rec.startswith("BRDA:") and cur:
                num, block, arm, count = rec[5:].split(",", 3)
                key = (int(num), block, arm)
                hits = 0 if count == "-" else int(count)
                branches[cur][key] = max(branches[cur].get(key, 0), hits)
    return lines, branches


def read_exclusions(path):
    excl = []
    with open(path) as f:
        for num, raw in enumerate(f, 1):
            rec = raw.strip()
            if not rec or rec.startswith("#"):
                continue
            parts = rec.split(None, 2)
            if len(parts) < 3:
                raise ValueError(f"{path}:{num}: want 'path first-last reason'")
            first, _, last = parts[1].partition("-")
            excl.append((parts[0], int(first), int(last or first), parts[2], num))
    return excl


def main():
    args = sys.argv[1:]
    minimum = 90.0
    if len(args) >= 2 and args[0] == "--min":
        minimum = float(args[1])
        args = args[2:]
    if len(args) != 2:
        print(__doc__)
        return 1
    try:
        excl = read_exclusions(args[0])
    except (OSError, ValueError) as err:
        print(f"FAIL exclusions: {err}")
        return 1
    lines, branches = read_info(args[1])
    rtl = sorted(f for f in set(lines) | set(branches) if f.startswith("rtl/"))
    if not rtl:
        print("FAIL no RTL line in the coverage data")
        return 1

    used = set()

    def counted(path, num):
        """False for an excluded point (its exclusion then counts as used)."""
        hits = [i for i, e in enumerate(excl) if e[0] == path and e[1] <= num <= e[2]]
        used.update(hits)
        return not hits

    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed = []
    for path in rtl:
        unit = path.split("/")[1] if path.count("/") >= 2 else path
        points = [(0, num, f"line    {path}:{num}", count)
                  for num, count in sorted(lines[path].items())]
        points += [(2, num, f"branch  {path}:{num} {block} {arm}", count)
                   for (num, block, arm), count in sorted(branches[path].items())]
        for kind, num, name, count in points:
            if not counted(path, num):
                continue
            units[unit][kind] += 1
            units[unit][kind + 1] += count > 0
            if count == 0:
                missed.append(name)
    stale = [e for i, e in enumerate(excl) if i not in used]
    total = [sum(u[i] for u in units.values()) for i in range(4)]

    def pct(hit, n):
        return 100.0 * hit / n if n else 100.0

    print(f"{'unit':10s} {'lines':>16s} {'branches':>16s}")
    for unit, (n_l, h_l, n_b, h_b) in sorted(units.items()):
        print(f"{unit:10s} {h_l:6d}/{n_l:<6d}{pct(h_l, n_l):5.1f}% {h_b:6d}/{n_b:<6d}"
              f"{pct(h_b, n_b):5.1f}%")
    line_pct = pct(total[1], total[0])
    br_pct = pct(total[3], total[2])
    print(f"{'total':10s} {total[1]:6d}/{total[0]:<6d}{line_pct:5.1f}% {total[3]:6d}/"
          f"{total[2]:<6d}{br_pct:5.1f}%")
    print(f"excluded ranges: {len(excl)}")
    for path, first, last, reason, num in excl:
        print(f"  {path}:{first}-{last}: {reason}")
    print("not hit:")
    for m in missed:
        print("  " + m)
    ok = True
    for path, first, last, _, num in stale:
        print(f"FAIL exclusion {num} ({path}:{first}-{last}) matches no instrumented line")
        ok = False
    if line_pct < minimum or br_pct < minimum:
        ok = False
    verdict = "PASS" if ok else "FAIL"
    print(f"{verdict} RTL coverage: lines {line_pct:.1f}%, branches {br_pct:.1f}% "
          f"(minimum {minimum:.0f}%)")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
