#!/usr/bin/env python3
"""Unit and top-level test runner."""

import argparse
import fnmatch
import os
import queue
import re
import shlex
import signal
import subprocess
import sys
import threading
import time

RESULT_RE = re.compile(r"^TEST (PASSED|FAILED) (\S+?)(?::\s*(.*))?\s*$")


# Known issues

def load_known_issues(path):
    known = {}
    if not os.path.isfile(path):
        return known
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            key, sep, reason = line.partition("\t")
            if not sep or not reason.strip():
                raise ValueError(f"{path}:{number}: expected '<test>\\t<reason>'")
            known[key.strip()] = reason.strip()
    return known


def known_reason(known, key, sim):
    return known.get(f"{key}@{sim}") or known.get(key)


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

class Pool:
    """Worker threads over a queue to which running jobs may add jobs."""

    def __init__(self, workers):
        self.jobs = queue.Queue()
        self.pending = 0
        self.lock = threading.Condition()
        self.threads = [threading.Thread(target=self.work, daemon=True) for _ in range(workers)]
        for thread in self.threads:
            thread.start()

    def submit(self, function, *args):
        with self.lock:
            self.pending += 1
        self.jobs.put((function, args))

    def work(self):
        while True:
            function, args = self.jobs.get()
            try:
                function(*args)
            except Exception as exc:  # keep the pool alive, the job records its own failure
                print(f"internal error: {exc!r}", flush=True)
            finally:
                with self.lock:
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
        known = known_reason(self.known, key, sim)
        if reason is None and known:
            status = "FIXED"
            text = f"{sim:9s} {key} now passing, remove from dv/known_issues.txt"
        elif reason is None:
            status = "PASS"
            text = f"{sim:9s} {key} ({seconds:.1f} s)"
        elif known:
            status = "KNOWN"
            text = f"{sim:9s} {key}: {reason} (known issue: {known})"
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
            pool.submit(one, test)

    def one(test):
        name, plusargs = test
        log_path = os.path.join(work, f"{name}.log")
        reason, seconds = run_test(sim_cmd, sim, unit_dir, unit, work, name, plusargs, log_path,
                                   args.timeout, args.root)
        results.add(sim, f"{unit}/{name}", reason, seconds, log_path)

    pool.submit(after_build)


def top_tests(results, args):
    """Run top-build and top-test from the top-level make fragment."""
    names = []
    listing = os.path.join(args.root, "dv", "top", "tests.txt")
    if os.path.isfile(listing):
        names = [name for name, _ in read_tests(listing)]
    out = os.path.join(args.out, "top")
    build_log = os.path.join(out, "top-build.log")
    make = shlex.split(args.make)
    code, seconds = run_command(make + ["--no-print-directory", "top-build"], build_log,
                                args.build_timeout, args.root)
    if code != 0:
        reason = "build wall-clock time-out" if code == "timeout" else f"top-build failed (exit {code})"
        for name in names or ["build"]:
            results.add("top", f"top/{name}", reason, seconds, build_log)
        return

    test_log = os.path.join(out, "top-test.log")
    code, seconds = run_command(make + ["--no-print-directory", "top-test"], test_log,
                                args.timeout * max(1, len(names)), args.root)
    with open(test_log, errors="replace") as handle:
        found = {}
        for line in handle:
            match = RESULT_RE.match(line.strip())
            if match:
                found[match.group(2)] = match
    for name in names:
        if name not in found:
            reason = "wall-clock time-out" if code == "timeout" else f"no result line (exit {code})"
            results.add("top", f"top/{name}", reason, 0.0, test_log)
    for name, match in found.items():
        reason = None
        if match.group(1) == "FAILED":
            reason = match.group(3) or "failed"
        elif code != 0:
            reason = f"top-test exit {code}"
        results.add("top", f"top/{name}", reason, 0.0, test_log)
    if not names and not found:
        results.add("top", "top/test", f"top-test printed no result line (exit {code})", seconds, test_log)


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
    args = parser.parse_args()
    args.root = os.path.abspath(args.root)
    signal.signal(signal.SIGTERM, stop_children)
    signal.signal(signal.SIGINT, stop_children)
    args.out = os.path.abspath(args.out)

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

    results = Results(known)
    pool = Pool(max(1, args.jobs))
    units = find_units(args.root, set(args.unit))
    for label, hook in sims:
        for unit, unit_dir, tests in units:
            schedule_unit(pool, results, args, label, hook, unit, unit_dir, tests, subsets.get(label))
    if not args.unit:
        if not args.no_top and os.path.isfile(os.path.join(args.root, "dv", "top", "top.mk")):
            pool.submit(top_tests, results, args)
        if os.path.isfile(os.path.join(args.root, "scripts", "gen_regs_header.py")):
            pool.submit(regs_check, results, args)
    pool.wait()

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
