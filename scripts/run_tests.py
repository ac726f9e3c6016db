#!/usr/bin/env python3
"""Unit and top-level test runner."""

import argparse
import collections
import fnmatch
import heapq
import itertools
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "dv", "top"))
import run_top  # noqa: E402

RESULT_RE = re.compile(r"^TEST (PASSED|FAILED) (\S+?)(?::\s*(.*))?\s*$")


# Known issues

KnownIssue = collections.namedtuple("KnownIssue", "failure reason")


def load_known_issues(path):
    """Rows by name. A test row gives the text that its failure line must contain, a mutant row only
    its reason, because a surviving mutant is not a test failure."""
    known = {}
    if not os.path.isfile(path):
        return known
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            fields = [field.strip() for field in line.split("\t")]
            if fields[0].startswith("mutant/"):
                if len(fields) != 2 or not fields[1]:
                    raise ValueError(f"{path}:{number}: expected 'mutant/<id>\\t<reason>'")
                known[fields[0]] = KnownIssue(None, fields[1])
                continue
            if len(fields) != 3 or not all(fields):
                raise ValueError(f"{path}:{number}: expected '<test>\\t<failure text>\\t<reason>'")
            known[fields[0]] = KnownIssue(fields[1], fields[2])
    return known


def known_row(known, key, sim):
    return known.get(f"{key}@{sim}") or known.get(key)


def listed_failure(row, reason):
    """True when a failure is the one its row lists, by the row's text in the failure line."""
    return bool(row and reason and row.failure and row.failure in reason)


# Unit discovery

def read_tests(path):
    tests = []
    with open(path) as handle:
        for raw in handle:
            line = raw.split("#")[0].strip()
            if not line:
                continue
            words = shlex.split(line)
            tests.append((words[0], words[1:]))
    return tests


def find_units(root, selected):
    units = []
    base = os.path.join(root, "dv", "unit")
    if not os.path.isdir(base):
        return units
    for name in sorted(os.listdir(base)):
        unit_dir = os.path.join("dv", "unit", name)
        tests_path = os.path.join(unit_dir, "tests.txt")
        if not os.path.isfile(os.path.join(root, tests_path)):
            continue
        if selected and name not in selected:
            continue
        units.append((name, unit_dir, read_tests(os.path.join(root, tests_path))))
    return units


# Running one build or test

RUNNING = set()


def stop_children(signum, _frame):
    """End the process groups this runner started, then exit."""
    for proc in list(RUNNING):
        try:
            os.killpg(proc.pid, signal.SIGKILL)
        except OSError:
            pass
    sys.exit(128 + signum)


def run_command(command, log_path, timeout, cwd):
    os.makedirs(os.path.dirname(log_path), exist_ok=True)
    start = time.time()
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(shlex.quote(c) for c in command) + "\n")
        log.flush()
        try:
            proc = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, cwd=cwd,
                                    start_new_session=True)
        except OSError as exc:
            log.write(f"cannot start: {exc}\n")
            return None, time.time() - start
        RUNNING.add(proc)
        try:
            code = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            log.write(f"\nwall-clock time-out after {timeout} s\n")
            return "timeout", time.time() - start
        finally:
            RUNNING.discard(proc)
    return code, time.time() - start


def judge(name, code, log_path):
    """Return None for a pass, else the reason for the failure."""
    if code == "timeout":
        return "wall-clock time-out"
    if code is None:
        return "simulator could not be started"
    try:
        with open(log_path, errors="replace") as handle:
            lines = handle.read().splitlines()
    except OSError:
        return "no log"
    results = [m for m in (RESULT_RE.match(l.strip()) for l in lines) if m]
    if not results:
        return f"no result line (exit {code})"
    if len(results) > 1:
        return f"{len(results)} result lines"
    verdict, printed, reason = results[-1].groups()
    if printed != name:
        return f"result line names '{printed}'"
    if verdict == "FAILED":
        return reason or "failed"
    if code != 0:
        return f"exit {code} after TEST PASSED"
    return None


def build_unit(sim_cmd, unit_dir, unit, work, log_path, timeout, root):
    command = [sim_cmd, "build", unit_dir, f"tb_{unit}", work]
    code, seconds = run_command(command, log_path, timeout, root)
    if code == "timeout":
        return "build wall-clock time-out", seconds
    if code != 0:
        return f"build failed (exit {code})", seconds
    return None, seconds


def run_test(sim_cmd, sim, unit_dir, unit, work, name, plusargs, log_path, timeout, root):
    command = [sim_cmd, "run", unit_dir, f"tb_{unit}", work] + list(plusargs)
    code, seconds = run_command(command, log_path, timeout, root)
    return judge(name, code, log_path), seconds


# Scheduler

# Order of the queue: testbench builds of the top level, then the team simulator's top-level tests, which
# are the longest single runs, then unit builds, then every other test, longest first
TOP_BUILD = 0
TOP_SIM_TEST = 1
UNIT_BUILD = 2
TEST = 3
UNIT_TEST_COST = 1.0


class Pool:
    """Worker threads over a priority queue to which running jobs may add jobs.

    A job holds as many of the pool's slots as the cores it keeps busy, so that a parallel build does not
    starve the tests next to it of their wall clock. The job at the head of the queue waits for its slots,
    and nothing passes it."""

    def __init__(self, workers):
        self.jobs = []
        self.order = itertools.count()
        self.slots = workers
        self.free = workers
        self.pending = 0
        self.errors = []
        self.lock = threading.Condition()
        self.threads = [threading.Thread(target=self.work, daemon=True) for _ in range(workers)]
        for thread in self.threads:
            thread.start()

    def submit(self, priority, weight, function, *args):
        with self.lock:
            self.pending += 1
            heapq.heappush(self.jobs, (priority, next(self.order), min(max(1, weight), self.slots), function, args))
            self.lock.notify_all()

    def work(self):
        while True:
            with self.lock:
                while not self.jobs or self.jobs[0][2] > self.free:
                    self.lock.wait()
                _, _, weight, function, args = heapq.heappop(self.jobs)
                self.free -= weight
            try:
                function(*args)
            except Exception as exc:  # keep the pool alive and fail the run at the end
                print(f"internal error: {exc!r}", flush=True)
                with self.lock:
                    self.errors.append(f"{getattr(function, '__name__', function)}: {exc!r}")
            finally:
                with self.lock:
                    self.free += weight
                    self.pending -= 1
                    self.lock.notify_all()

    def wait(self):
        with self.lock:
            while self.pending:
                self.lock.wait()


def load_subset(path):
    with open(path) as handle:
        return [line.split("#")[0].strip() for line in handle if line.split("#")[0].strip()]


def in_subset(subset, unit, name):
    """Patterns on <unit>/<test>, applied in order, the last match deciding; '!' excludes."""
    if subset is None:
        return True
    chosen = False
    for pattern in subset:
        exclude = pattern.startswith("!")
        if fnmatch.fnmatchcase(f"{unit}/{name}", pattern.lstrip("!")):
            chosen = not exclude
    return chosen


class Results:
    def __init__(self, known):
        self.known = known
        self.rows = []
        self.lock = threading.Lock()

    def skip(self, sim, key, why):
        with self.lock:
            self.rows.append(("SKIP", sim, key, why))
            print(f"SKIP  {sim:9s} {key}: {why}", flush=True)

    def add(self, sim, key, reason, seconds, log_path):
        row = known_row(self.known, key, sim)
        if reason is None and row:
            status = "FIXED"
            text = f"{sim:9s} {key} now passing, remove from dv/known_issues.txt"
        elif reason is None:
            status = "PASS"
            text = f"{sim:9s} {key} ({seconds:.1f} s)"
        elif listed_failure(row, reason):
            status = "KNOWN"
            text = f"{sim:9s} {key}: {reason} (known issue: {row.reason})"
        elif row:
            status = "FAIL"
            text = f"{sim:9s} {key}: {reason}, not the listed '{row.failure}' (see {log_path})"
        else:
            status = "FAIL"
            text = f"{sim:9s} {key}: {reason} (see {log_path})"
        with self.lock:
            self.rows.append((status, sim, key, reason))
            print(f"{status:5s} {text}", flush=True)


def schedule_unit(pool, results, args, sim, sim_cmd, unit, unit_dir, tests, subset):
    chosen = [t for t in tests if in_subset(subset, unit, t[0])]
    for name, _ in tests:
        if not in_subset(subset, unit, name):
            results.skip(sim, f"{unit}/{name}", f"not in the {sim} subset")
    if tests and not chosen:
        return
    tests = chosen
    work = os.path.join(args.out, sim, unit)
    build_log = os.path.join(work, "build.log")

    def after_build():
        reason, seconds = build_unit(sim_cmd, unit_dir, unit, work, build_log, args.build_timeout, args.root)
        if reason is not None:
            if not tests:
                results.add(sim, f"{unit}/build", reason, seconds, build_log)
            for name, _ in tests:
                results.add(sim, f"{unit}/{name}", reason, 0.0, build_log)
            return
        if not tests:
            return

        # The first run fills the simulator's cache, the rest share it
        first, rest = tests[0], tests[1:]
        one(first)
        for test in rest:
            pool.submit((TEST, -UNIT_TEST_COST), 1, one, test)

    def one(test):
        name, plusargs = test
        log_path = os.path.join(work, f"{name}.log")
        reason, seconds = run_test(sim_cmd, sim, unit_dir, unit, work, name, plusargs, log_path,
                                   args.timeout, args.root)
        results.add(sim, f"{unit}/{name}", reason, seconds, log_path)

    pool.submit((UNIT_BUILD,), 1, after_build)


def schedule_top(pool, results, args):
    """Build each testbench build of the top level, then run its tests one by one in the pool."""
    listing = os.path.join(args.root, args.top_tests)
    tests = read_tests(listing) if os.path.isfile(listing) else []
    if not tests:
        results.add("top", "top/tests", f"no top-level test in {listing}", 0.0, listing)
        return
    builds = args.top_builds.split()
    coverage = set(args.coverage_builds.split())
    for name, plusargs in tests:
        if run_top.test_build(plusargs) not in builds:
            results.add("top", f"top/{name}", f"no testbench build {run_top.test_build(plusargs)}", 0.0, listing)
    make = shlex.split(args.make) + ["--no-print-directory", f"TOP_JOBS={args.build_jobs}"]

    for build in builds:
        chosen = [(name, plusargs) for name, plusargs in tests if run_top.test_build(plusargs) == build]
        if not chosen:
            continue

        # Tests of a build with a coverage build run there once, for their verdict and their coverage
        if build in coverage:
            sim = "verilator"
            command = make + [f"coverage-build-{build}"]
            options = argparse.Namespace(out=os.path.join(args.coverage_out, build), coverage=True, plusarg=[],
                                         binary_dir=os.path.join(args.coverage_out, build, "obj"),
                                         timeout=args.coverage_timeout)
        else:
            sim = "sim"
            command = make + ["top-build", f"TOP_BUILDS={build}"]
            options = argparse.Namespace(out=args.top_out, coverage=False, plusarg=[],
                                         binary_dir=os.path.join(args.top_out, build), timeout=args.top_timeout)
        cost = sum(run_top.expected_cost(plusargs) for _, plusargs in chosen)
        pool.submit((TOP_BUILD, -cost), args.build_slots, top_build, pool, results, args, sim, build, command, options,
                    chosen)


def top_build(pool, results, args, sim, build, command, options, tests):
    log_path = os.path.join(args.out, "top", f"build-{build}.log")
    code, seconds = run_command(command, log_path, args.build_timeout, args.root)
    if code != 0:
        reason = "build wall-clock time-out" if code == "timeout" else f"testbench build failed (exit {code})"
        for name, _ in tests:
            results.add(sim, f"top/{name}", reason, seconds, log_path)
        return
    with results.lock:
        print(f"BUILT {sim:9s} top/{build} ({seconds:.0f} s)", flush=True)
    run_top.prepare(options)

    rows = []
    lock = threading.Lock()

    def one(name, plusargs):
        row = run_top.run_one(name, plusargs, options)
        _, verdict, reason, seconds = row
        log = os.path.join(options.out, "logs", name + ".log")
        results.add(sim, f"top/{name}", None if verdict == "PASSED" else reason or "failed", seconds, log)
        with lock:
            rows.append(row)
            last = len(rows) == len(tests)
        # The coverage check reads the verdicts of a complete run
        if last and options.coverage:
            position = {name: index for index, (name, _) in enumerate(tests)}
            run_top.write_verdicts(os.path.join(options.out, "tests.log"), sorted(rows, key=lambda r: position[r[0]]))

    for name, plusargs in tests:
        cost = run_top.expected_cost(plusargs)
        pool.submit((TEST if options.coverage else TOP_SIM_TEST, -cost), 1, one, name, plusargs)


def regs_check(results, args):
    script = os.path.join("scripts", "gen_regs_header.py")
    log_path = os.path.join(args.out, "regs", "gen_regs_header.log")
    code, seconds = run_command([sys.executable, script, "--check"], log_path, args.timeout, args.root)
    reason = None if code == 0 else ("wall-clock time-out" if code == "timeout" else f"exit {code}")
    results.add("python", "regs/gen_regs_header", reason, seconds, log_path)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", action="append", default=[], help="LABEL=HOOK, a build/run hook per simulator")
    parser.add_argument("--subset", action="append", default=[],
                        help="LABEL=FILE: that simulator runs only the <unit>/<test> patterns of FILE")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--root", default=".")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=300, help="wall-clock seconds per test")
    parser.add_argument("--build-timeout", type=int, default=1200)
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--unit", action="append", default=[], help="run only these units")
    parser.add_argument("--make", default="make", help="make command for the top-level fragment")
    parser.add_argument("--no-top", action="store_true")
    parser.add_argument("--top-tests", default="dv/top/tests.txt")
    parser.add_argument("--top-builds", default="min64 min256 def64 def256", help="testbench builds of the top level")
    parser.add_argument("--coverage-builds", default="", help="top-level builds that run in their coverage build")
    parser.add_argument("--top-out", default="build/top")
    parser.add_argument("--coverage-out", default="build/coverage")
    parser.add_argument("--top-timeout", type=int, default=300, help="wall-clock seconds per top-level test")
    parser.add_argument("--coverage-timeout", type=int, default=900,
                        help="wall-clock seconds per top-level test in a coverage build")
    parser.add_argument("--build-jobs", type=int, default=2, help="compile jobs of each top-level build")
    parser.add_argument("--build-slots", type=int, default=1, help="pool slots that each top-level build holds")
    args = parser.parse_args()
    args.root = os.path.abspath(args.root)
    signal.signal(signal.SIGTERM, stop_children)
    signal.signal(signal.SIGINT, stop_children)
    args.out = os.path.abspath(args.out)
    args.top_out = os.path.abspath(args.top_out)
    args.coverage_out = os.path.abspath(args.coverage_out)

    try:
        known = load_known_issues(os.path.join(args.root, args.known))
    except ValueError as exc:
        print(f"FAIL {exc}")
        print("0 passed, 1 failed")
        return 1
    sims = []
    for spec in args.sim:
        label, _, hook = spec.partition("=")
        sims.append((label, os.path.abspath(hook)))

    started = time.time()
    subsets = {}
    for spec in args.subset:
        label, _, path = spec.partition("=")
        subsets[label] = load_subset(os.path.join(args.root, path))

    # Top-level builds are queued first, because the workers start on whatever comes first
    results = Results(known)
    pool = Pool(max(1, args.jobs))
    units = find_units(args.root, set(args.unit))
    if not args.unit and not args.no_top and os.path.isfile(os.path.join(args.root, "dv", "top", "top.mk")):
        schedule_top(pool, results, args)
    for label, hook in sims:
        for unit, unit_dir, tests in units:
            schedule_unit(pool, results, args, label, hook, unit, unit_dir, tests, subsets.get(label))
    if not args.unit and os.path.isfile(os.path.join(args.root, "scripts", "gen_regs_header.py")):
        pool.submit((TEST, 0.0), 1, regs_check, results, args)
    pool.wait()
    for error in pool.errors:
        results.add("runner", "internal", error, 0.0, "-")

    # Summary
    passed = [r for r in results.rows if r[0] in ("PASS", "FIXED")]
    failed = [r for r in results.rows if r[0] == "FAIL"]
    expected = [r for r in results.rows if r[0] == "KNOWN"]
    fixed = [r for r in results.rows if r[0] == "FIXED"]
    skipped = [r for r in results.rows if r[0] == "SKIP"]
    if not units:
        print("no unit testbench found under dv/unit")
    for status, sim, key, reason in sorted(failed):
        print(f"failed: {sim} {key}: {reason}")
    if expected:
        print(f"known issues: {len(expected)} failed as listed: "
              + ", ".join(f"{key}@{sim}" for _, sim, key, _ in sorted(expected)))
    if fixed:
        print(f"now passing, remove from {args.known}: " + ", ".join(f"{key}@{sim}" for _, sim, key, _ in fixed))
    print(f"wall-clock {time.time() - started:.0f} s on {args.jobs} jobs")
    tail = f", {len(skipped)} skipped" if skipped else ""
    print(f"{len(passed)} passed, {len(failed)} failed{tail}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
