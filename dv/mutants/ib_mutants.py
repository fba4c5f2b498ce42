#!/usr/bin/env python3
"""Mutants stage: planted one-line RTL faults (deliberate test bugs), each applied to a copy.

  ib_mutants.py candidates          list the lines a fault may be drawn from (file:line)
  ib_mutants.py check               follow each fault's line from the commit of its draw to this
                                    tree (git diff) and fail with the ids of those whose line
                                    changed or vanished, or that the text match would put on
                                    another line (nothing is written)
  ib_mutants.py run [ID...]         apply each fault of mutants.tsv to its own copy of the
                                    repository, build and run its test there; fail unless every
                                    fault is killed or waived as the table says
The table (mutants.tsv, tab-separated, one fault a row) gives id, draw (commit:position), file,
line (of that commit), class, config, test, old text, new text, status (killed, waived, open) and
the recorded result. A fault applies to its drawn line, followed from the commit of its draw to
this tree through git's copy of the file: the line must be unchanged and hold the old text once;
otherwise the stage fails with the fault's id before anything is built.
"""
import difflib
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")

# Lines that carry no logic of their own: declarations, module structure, port connections,
# generate labels, loop heads, elaboration checks, lint sinks and the reset condition.
SKIP = re.compile(
    r"^(logic\b|input\b|output\b|inout\b|parameter\b|localparam\b|typedef\b|module\b|"
    r"endmodule\b|import\b|package\b|endpackage\b|genvar\b|function\b|endfunction\b|task\b|"
    r"endtask\b|return\b|`|\.|\)|\(|\}|begin\b|end\b(?!\s+else)|endcase\b|endgenerate\b|"
    r"(unique\s+|priority\s+)?case[xz]?\s*\(|for\s*\(|always|initial\b|struct\b|enum\b|"
    r"\$error|\$fatal|\$info|assert\b|assume\b|cover\b|default\s*:\s*;|[a-z_]\w*\s*:\s*$|"
    r"[\w, ']+:\s*begin$)")
# Assignments, conditions, continued expressions and case items with a statement.
LOGIC = re.compile(r"(<?=|\?|^(end\s+)?else\s+if\b|^if\b|^(&&|\|\||[|&^~+\-:])|"
                   r"^\w[\w\[\]' ,]*:\s*\S)")


def elaboration_ifs(lines):
    """Line numbers of generate conditions (an if whose statement opens a g_ block)."""
    out = set()
    for i, s in enumerate(lines):
        if re.match(r"(end\s+else\s+)?if\s*\(", s):
            for j in range(i, min(i + 6, len(lines))):
                if ";" in lines[j] or "begin" in lines[j]:
                    if re.search(r"begin\s*:\s*g_", lines[j]):
                        out.update(range(i + 1, j + 2))
                    break
    return out


def candidates(files):
    """Yield file:line for each logic line outside the assertion blocks."""
    for path in files:
        depth = 0  # nesting of `ifndef SYNTHESIS (and any conditional inside it)
        with open(os.path.join(ROOT, path)) as f:
            lines = [re.sub(r"//.*", "", raw).strip() for raw in f]
        skip = elaboration_ifs(lines)
        for num, s in enumerate(lines, 1):
            if num in skip:
                continue
            if depth:
                if re.match(r"`if", s):
                    depth += 1
                elif re.match(r"`endif", s):
                    depth -= 1
                continue
            if re.match(r"`ifndef\s+SYNTHESIS", s):
                depth = 1
                continue
            if not s or SKIP.match(s) or re.match(r"if\s*\(\s*!rst_ni\s*\)", s):
                continue
            if re.match(r"[A-Z][A-Z0-9_]*\s*=[^=]", s):
                continue  # an enumeration member
            if re.match(r"(assign\s+)?unused", s) or "/*" in s or s.startswith("*"):
                continue
            if LOGIC.search(s):
                print(f"{path}:{num}")


def unit_files():
    rtl = os.path.join(ROOT, "rtl")
    out = []
    for unit in sorted(os.listdir(rtl)):
        d = os.path.join(rtl, unit)
        if unit == "pkg" or not os.path.isdir(d):
            continue
        out += [f"rtl/{unit}/{n}" for n in sorted(os.listdir(d)) if n.endswith(".sv")]
    return out



def read_table():
    cols = None
    rows = []
    with open(TABLE) as f:
        for raw in f:
            if raw.startswith("#") or not raw.strip():
                continue
            fields = raw.rstrip("\n").split("\t")
            if cols is None:
                cols = fields
                continue
            if len(fields) != len(cols):
                sys.exit(f"mutants: {TABLE}: row {fields[0]} has {len(fields)} fields")
            rows.append(dict(zip(cols, fields)))
    return rows


def locate(m, lines):
    """Index of the line that the fault applies to: its drawn line followed to this tree
    (mapped_line), which must hold the old text once; the error names the fault."""
    line = m.get("at") or mapped_line(m)
    if line is None:
        raise RuntimeError(f"{m['id']}: line {m['line']} of {m['file']} was changed or removed "
                           f"since {m['draw'].split(':')[0]}; draw it again")
    if line > len(lines) or lines[line - 1].count(m["old"]) != 1:
        raise RuntimeError(f"{m['id']}: {m['file']}:{line} does not hold the old text once")
    return line - 1


def apply(m, copy):
    """Replace the old text by the new text on one line of the copy; the error names the fault."""
    path = os.path.join(copy, m["file"])
    if not os.path.isfile(path):
        raise RuntimeError(f"{m['id']}: {m['file']} does not exist")
    with open(path) as f:
        lines = f.read().split("\n")
    at = locate(m, lines)
    lines[at] = lines[at].replace(m["old"], m["new"])
    with open(path, "w") as f:
        f.write("\n".join(lines))
    return at + 1


def mapped_line(m):
    """The row's line in this tree, followed from the commit it was drawn on through the diff of
    its file (git): None when that line was changed or removed since."""
    commit, _, _ = m["draw"].partition(":")
    try:
        then = subprocess.run(["git", "-C", ROOT, "show", f"{commit}:{m['file']}"], check=True,
                              capture_output=True, text=True).stdout.split("\n")
    except (OSError, subprocess.CalledProcessError) as e:
        raise RuntimeError(f"{m['id']}: cannot read {m['file']} of commit {commit} ({e})")
    with open(os.path.join(ROOT, m["file"])) as f:
        now = f.read().split("\n")
    rec = int(m["line"]) - 1
    diff = difflib.SequenceMatcher(None, then, now, autojunk=False)
    for tag, a0, a1, b0, _ in diff.get_opcodes():
        if a0 <= rec < a1:
            return b0 + rec - a0 + 1 if tag == "equal" else None
    return None


def check(rows=None):
    """Every fault applies to this tree: its drawn line, followed through the diff since the
    commit of its draw, is unchanged and holds the old text once. Returns the errors."""
    bad = []
    for m in rows if rows is not None else read_table():
        try:
            path = os.path.join(ROOT, m["file"])
            if not os.path.isfile(path):
                raise RuntimeError(f"{m['id']}: {m['file']} does not exist")
            with open(path) as f:
                m["at"] = locate(m, f.read().split("\n")) + 1
            if rows is None:
                moved = "" if m["at"] == int(m["line"]) else f" (drawn as line {m['line']})"
                print(f"PASS {m['id']} {m['file']}:{m['at']}{moved}")
        except RuntimeError as e:
            if rows is None:
                print(f"FAIL {e}")
            bad.append(str(e))
    if rows is None:
        print(f"mutants check: {len(bad)} of the table's faults do not apply")
        sys.exit(1 if bad else 0)
    return bad


def sh(cmd, cwd, log, timeout):
    """Run a command; return its exit status (None after a wall-clock time-out)."""
    with open(log, "w") as out:
        try:
            return subprocess.run(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return None


# A test (make target) and where its outcome is: the testbench build target, the run's log.
def targets(test, build):
    top = re.match(r"test-top-(ftl|channel)-(.+)$", test)
    if top:
        cfg, name = top.groups()
        logs = f"{build}/tb/{cfg}/logs/{name}"
        return f"tb-{cfg}", logs + ".log", logs + ".result"
    pair = re.match(r"test-ls-(ftl|channel)-(.+)$", test)
    if pair:
        cfg, name = pair.groups()
        logs = f"{build}/tb/ls-{cfg}/logs/{name}"
        return f"tb-ls-{cfg}", logs + ".log", logs + ".result"
    unit = re.match(r"test-(common|tcm)-(.+)$", test)
    if unit:
        kind, name = unit.groups()
        return f"build-{kind}-{name}", f"{build}/{kind}/{name}/run.log", None
    if test == "test-l2":
        # The L2 unit bench: built and run by its own target, its runs' messages in make's log.
        return None, "test.log", None
    proof = re.match(r"formal-(\w+)$", test)
    if proof:
        return None, f"{build}/formal/{proof.group(1)}.log", None
    raise RuntimeError(f"unknown test {test}")


def outcome(log, unit=False):
    """The first check that failed in a test log, with its core cycle, or None."""
    try:
        text = open(log, errors="replace").read()
    except OSError:
        return None
    # A proof: the property that a counterexample violates.
    proof = re.search(r"Assert failed in (\S+): (\S+)", text)
    if proof and "DONE (FAIL" in text:
        return f"proof: {proof.group(1)}.{proof.group(2)} fails (counterexample)"
    # An RTL or testbench assertion stops the simulation; Verilator prints simulation time in
    # ps: cycle = (t - half period) / period + 1.
    sva = re.search(r"^\[(\d+)\] %Error: (\S+): Assertion failed in (\S+?)(:|$)", text, re.M)
    fail = re.search(r"^FAIL (\S+): (.*)$", text, re.M)
    if sva and (not fail or sva.start() < fail.start()):
        cyc = (int(sva.group(1)) - 1176) // 2352 + 1
        return f"SVA {sva.group(3).split('.')[-1]} ({sva.group(2)}) at cycle {cyc}"
    # The lockstep checker of the split-lock pair: its first error, stamped with the cycle.
    pair = re.search(r"^\[(\d+)\] ls_checker: error: (.*)$", text, re.M)
    if not fail and pair and re.search(r"^LS FAIL: ", text, re.M):
        return f"lockstep checker: {pair.group(2)[:150]} at cycle {pair.group(1)}"
    if not fail:
        return None
    # A checker's message: the test's first error, printed by its checker with the cycle.
    reason = fail.group(2)
    stamp = re.search(r"^\[(\d+)\] [\w.]+: " + re.escape(reason[:60]), text, re.M)
    wdog = re.match(r"watchdog: (\d+) cycles", reason)
    cyc = stamp.group(1) if stamp else wdog.group(1) if wdog else None
    # A message printed without a cycle (the fault model's): the first checker's or test's error
    # line stamped with one.
    first = re.search(r"^\[(\d+)\] [^\n%]*?(checker: |error: )", text, re.M)
    if not cyc and first:
        cyc = first.group(1)
    # The unit benches stop at the failing check, with a 10-unit clock period.
    stop = re.search(r"^\[(\d+)\] %Fatal: .*FAIL", text, re.M)
    if unit and stop and not cyc:
        cyc = str(int(stop.group(1)) // 10)
    return f"{reason[:150]}" + (f" at cycle {cyc}" if cyc else " (no cycle printed)")


def last_line(path):
    """The last non-empty line of a log (a build error's reason), at most 150 characters."""
    try:
        lines = [ln.strip() for ln in open(path, errors="replace") if ln.strip()]
    except OSError:
        return "no log"
    return lines[-1][:150] if lines else "empty log"


def run_one(m, base, work, jobs, timeout):
    """Judge one fault, then free its copy's build folder (a few hundred MB per fault; the
    stage would otherwise hold about 11 GB): the logs stay in the copy's top folder."""
    copy = os.path.join(work, m["id"])
    try:
        return judge_one(m, base, work, jobs, timeout)
    finally:
        _, log, _ = targets(m["test"], "build")
        if log and os.path.exists(os.path.join(copy, log)) and os.path.dirname(log):
            shutil.copy(os.path.join(copy, log), os.path.join(copy, "run.log"))
        shutil.rmtree(os.path.join(copy, "build"), ignore_errors=True)


def judge_one(m, base, work, jobs, timeout):
    """Apply one fault to a fresh copy, build and run its test; return (verdict, detail)."""
    copy = os.path.join(work, m["id"])
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(base, copy, ignore=lambda d, n: ["build"] if d == base else [])
    try:
        line = apply(m, copy)
    except RuntimeError as e:
        return "not applied", str(e)
    build_t, log, result = targets(m["test"], "build")
    make = make_cmd(jobs)
    t0 = time.time()
    rc = sh(make + [build_t], copy, os.path.join(copy, "build.log"), timeout) if build_t else 0
    if rc != 0:
        why = "time-out" if rc is None else "exit %d" % rc
        return "build error", f"line {line}: {why}: {last_line(os.path.join(copy, 'build.log'))}"
    rc = sh(make + [m["test"]], copy, os.path.join(copy, "test.log"), timeout)
    secs = time.time() - t0
    log = os.path.join(copy, log)
    status = open(os.path.join(copy, result)).read() if result and os.path.exists(
        os.path.join(copy, result)) else ""
    if rc is None or " rc 124 " in status:
        return "time-out", f"line {line}: wall-clock limit (no kill)"
    failed = status.startswith("FAIL") if result else rc != 0
    why = outcome(log, unit=result is None)
    if failed and why:
        return "killed", f"line {line}: {why} ({secs:.0f} s)"
    if failed:
        return "no check", f"line {line}: failed without a testbench check: {status.strip()}"
    return "survived", f"line {line}: {m['test']} passed ({secs:.0f} s)"


def make_cmd(jobs):
    # The testbench of a copy without coverage instrumentation and with unoptimized C++ (the
    # compile time, not the simulation, dominates one test); the verilated runtime and the
    # reference model come from ccache.
    return ["make", "BUILD_DIR=build", f"TB_JOBS={jobs}", f"COMMON_JOBS={jobs}",
            f"TCM_JOBS={jobs}", "TB_COPT=-O0", "TB_COVERAGE="]


def run(argv):
    ncpu = int(os.environ.get("MUTANTS_BASE_JOBS") or os.cpu_count() or 2)
    jobs_par = int(os.environ.get("MUTANTS_JOBS") or max(1, ncpu // 2))
    tb_jobs = os.environ.get("TB_JOBS", "2")
    timeout = int(os.environ.get("MUTANTS_TIMEOUT", "2400"))
    build = os.path.abspath(os.path.join(ROOT, os.environ.get("BUILD_DIR", "build")))
    work = os.path.abspath(os.environ.get("MUTANTS_DIR", os.path.join(build, "mutants")))
    if "OBJCACHE" not in os.environ and shutil.which("ccache"):
        os.environ["OBJCACHE"] = "ccache"
        os.environ.setdefault("CCACHE_DIR", os.path.join(build, "ccache"))
    if os.environ.get("OBJCACHE"):
        os.environ.setdefault("CCACHE_BASEDIR", os.path.commonpath([ROOT, work]))
        os.environ.setdefault("CCACHE_SLOPPINESS",
                              "pch_defines,time_macros,include_file_mtime,include_file_ctime")
    rows = read_table()
    if argv:
        rows = [m for m in rows if m["id"] in argv]
    os.makedirs(work, exist_ok=True)
    t0 = time.time()
    # Every fault must apply before anything is built (its line followed from the commit of its
    # draw through git, in this repository: the copies have no history); one that does not fails
    # the stage now.
    unapplied = check(rows)
    if unapplied:
        sys.exit("mutants: " + "; ".join(unapplied))
    # The unmodified source (no build folders), copied once; each fault gets a copy of it. Its
    # testbenches are built first with every core (they fill the compiler cache), and every
    # test must pass there, or it cannot kill a fault.
    base = os.path.join(work, "base")
    shutil.rmtree(base, ignore_errors=True)
    skip = shutil.ignore_patterns(".git", "build")
    shutil.copytree(ROOT, base, ignore=lambda d, n: skip(d, n) if d == ROOT else [])
    fail = 0
    tests = sorted({m["test"] for m in rows})
    # The programs too, before the tests run in parallel in the same tree.
    builds = {targets(t, "build")[0] for t in tests} - {None}
    builds |= {f"sw-{b[3:].replace('ls-', '', 1)}{axi}" for b in builds if b.startswith("tb-")
               for axi in ("", "-axi")}
    for build_t in sorted(builds, key=lambda b: (b.startswith("sw-"), b)):
        rc = sh(make_cmd(ncpu) + [build_t], base, os.path.join(work, f"ref-{build_t}.log"),
                timeout)
        print(f"{'PASS' if rc == 0 else 'FAIL'} reference build {build_t} "
              f"({time.time() - t0:.0f} s)", flush=True)
        fail |= rc != 0

    def reference(test):
        build_t, log, result = targets(test, "build")
        rc = sh(make_cmd(tb_jobs) + [test], base, os.path.join(work, f"ref-{test}.log"), timeout)
        if result:
            path = os.path.join(base, result)
            return rc == 0 and os.path.exists(path) and open(path).read().startswith("PASS")
        return rc == 0

    if not fail:
        with ThreadPoolExecutor(jobs_par) as pool:
            for test, ok in zip(tests, pool.map(reference, tests)):
                print(f"{'PASS' if ok else 'FAIL'} reference {test}", flush=True)
                fail |= not ok
    if fail:
        sys.exit("mutants: a test fails on the unmodified source, so it cannot kill a fault")
    with ThreadPoolExecutor(jobs_par) as pool:
        futs = [(m, pool.submit(run_one, m, base, work, tb_jobs, timeout)) for m in rows]
        for m, fut in futs:
            verdict, detail = fut.result()
            want = m["status"]
            # A killed fault must be killed, a waived one must survive (else the table is out of
            # date). An open fault (its test not yet confirmed, listed as a known issue) is
            # reported as OPEN with its verdict (a time-out is no kill) without failing the
            # stage, unless it could not be applied or built: that fails for every fault.
            if want == "killed":
                ok, tag = verdict == "killed", "PASS"
            elif want == "waived":
                ok, tag = verdict == "survived", "WAIVED"
            elif want == "open":
                ok, tag = verdict not in ("not applied", "build error"), "OPEN"
            else:
                ok, tag = False, "FAIL"
            print(f"{tag if ok else 'FAIL'} {m['id']} {m['class']} {m['file']}: {verdict}, "
                  f"{detail}", flush=True)
            fail |= not ok
    print(f"mutants: {len(rows)} faults in {time.time() - t0:.0f} s "
          f"({jobs_par} at a time, TB_JOBS={tb_jobs})")
    sys.exit(1 if fail else 0)


if __name__ == "__main__":
    if sys.argv[1:2] == ["candidates"]:
        candidates(unit_files())
    elif sys.argv[1:2] == ["check"]:
        check()
    elif sys.argv[1:2] == ["run"]:
        run(sys.argv[2:])
    else:
        sys.exit(__doc__)
