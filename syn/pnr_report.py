#!/usr/bin/env python3
"""Summary line of one unit's layout (make pnr): reads the flow's metrics of detailed routing and
of the final report, and the timing report of syn/timing.tcl at stage 6_final.

usage: pnr_report.py <unit> <logs dir> <reports dir>

Prints one line: unit, standard cells, macros, standard-cell area (um2), utilization (%), worst
setup slack at WC (ps), worst hold slack at BC (ps), unrouted nets, router DRC violations, and
PASS or FAIL. Exits 1 on FAIL (negative slack, unrouted nets, DRC violations) and 2 when a file,
a metric or a timing line is missing or cannot be parsed: a missing figure is never a pass."""
import json
import re
import sys


HEADER = ["corner", "check", "worst_slack", "tns", "failing"]


def fail(msg):
    print(f"pnr_report: {msg}", file=sys.stderr)
    sys.exit(2)


def metrics(path, keys):
    try:
        with open(path) as f:
            data = json.load(f)
    except (OSError, ValueError) as e:
        fail(f"{path}: {e}")
    missing = [k for k in keys if k not in data]
    if missing:
        fail(f"{path}: metric(s) missing: {', '.join(missing)}")
    bad = [k for k in keys if not isinstance(data[k], (int, float))]
    if bad:
        fail(f"{path}: metric(s) not a number: {', '.join(bad)}")
    return {k: data[k] for k in keys}


def slacks(path):
    """Worst slack per (corner, check) from the summary table of ib_timing_6_final.rpt: the
    lines after the table's header up to the first empty line, each one corner, check, worst
    slack, total negative slack and failing endpoints; all four (WC, BC) x (setup, hold)."""
    try:
        with open(path) as f:
            lines = f.read().splitlines()
    except OSError as e:
        fail(f"{path}: {e}")
    if not lines or "stage 6_final" not in lines[0]:
        fail(f"{path}: not a 6_final timing report")
    head = [i for i, l in enumerate(lines) if l.split() == HEADER]
    if len(head) != 1:
        fail(f"{path}: {len(head)} summary table headers, expected 1")
    num = r"(-?(?:[0-9]+\.?[0-9]*|inf))"
    row = re.compile(rf"^(WC|BC)\s+(setup|hold)\s+{num}\s+{num}\s+([0-9]+)$", re.I)
    found = {}
    for line in lines[head[0] + 1:]:
        if not line.strip():
            break
        m = row.match(line.strip())
        if not m:
            fail(f"{path}: cannot parse summary line '{line}'")
        found[(m.group(1), m.group(2))] = float(m.group(3))
    for key in ((c, k) for c in ("WC", "BC") for k in ("setup", "hold")):
        if key not in found:
            fail(f"{path}: no '{key[0]} {key[1]}' line in the summary table")
    return found


def unrouted_nets(path):
    """Unrouted signal nets of the routed design, from the line that syn/timing.tcl writes at
    stage 6_final ("unrouted nets: <n> of <m> signal nets")."""
    try:
        with open(path) as f:
            text = f.read()
    except OSError as e:
        fail(f"{path}: {e}")
    m = re.findall(r"^unrouted nets: ([0-9]+) of ([0-9]+) signal nets$", text, re.M)
    if len(m) != 1:
        fail(f"{path}: {len(m)} 'unrouted nets' lines, expected 1")
    if int(m[0][1]) == 0:
        fail(f"{path}: no signal net counted")
    return int(m[0][0])


def main():
    if len(sys.argv) != 4:
        fail("usage: pnr_report.py <unit> <logs dir> <reports dir>")
    unit, logs, reports = sys.argv[1:]
    route = metrics(f"{logs}/5_2_route.json", ["detailedroute__route__drc_errors"])
    final = metrics(f"{logs}/6_report.json",
                    ["finish__design__instance__count__stdcell",
                     "finish__design__instance__count__macros",
                     "finish__design__instance__area__stdcell",
                     "finish__design__instance__utilization"])
    # The flow stops detailed routing with "Design has unrouted nets" (detail_route.tcl), so a
    # 5_2_route.json exists only for a routed design; as a second check the timing report counts
    # the signal nets without a wire in the routed design. (The global router's net count is no
    # measure: the repair after global routing may remove a buffer and its net.)
    unrouted = unrouted_nets(f"{reports}/ib_timing_6_final.rpt")
    sl = slacks(f"{reports}/ib_timing_6_final.rpt")
    drc = route["detailedroute__route__drc_errors"]
    ok = drc == 0 and unrouted == 0 and sl[("WC", "setup")] >= 0 and sl[("BC", "hold")] >= 0
    print(f"{unit:<16} cells {final['finish__design__instance__count__stdcell']:>6} "
          f"macros {final['finish__design__instance__count__macros']:>3} "
          f"area {final['finish__design__instance__area__stdcell']:>9.1f} um2 "
          f"util {100 * final['finish__design__instance__utilization']:>5.1f} % "
          f"WC setup {sl[('WC', 'setup')]:>8.1f} ps BC hold {sl[('BC', 'hold')]:>7.1f} ps "
          f"unrouted {unrouted} DRC {drc} {'PASS' if ok else 'FAIL'}")
    sys.exit(0 if ok else 1)


main()
