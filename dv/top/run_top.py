#!/usr/bin/env python3
"""Run every top-level test of tests.txt and print one verdict line each."""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

RESULT = re.compile(r"^TEST (PASSED|FAILED) (\S+?)(?::\s*(.*))?\s*$")
CYCLES = re.compile(r"^\+cycles=(\d+)$")

# A cycle of the default build took about 1.2 times as long as one of the minimal build
BUILD_COST = {"min": 1.0, "def": 1.2}


def read_tests(path):
    tests = []
    with open(path) as handle:
        for raw in handle:
            line = raw.split("#")[0].strip()
            if line:
                words = shlex.split(line)
                tests.append((words[0], words[1:]))
    return tests


def test_build(args):
    build = "min64"
    for arg in args:
        if arg.startswith("+build="):
            build = arg.split("=", 1)[1]
    return build


def expected_cost(args):
    """Weight for longest-first ordering, from the cycle limit and the build."""
    cycles = 100000
    for arg in args:
        found = CYCLES.match(arg)
        if found:
            cycles = int(found.group(1))
    return cycles * BUILD_COST.get(test_build(args)[:3], 1.2) / 10000.0


def run_one(name, args, options):
    """Run one test; return its name, PASSED or FAILED, the reason and the wall-clock seconds."""
    start = time.monotonic()
    build = test_build(args)
    seed = "1"
    for arg in args:
        if arg.startswith("+seed="):
            seed = arg.split("=", 1)[1]
    binary_dir = options.binary_dir or os.path.join(options.out, build)
    binary = os.path.join(binary_dir, "Vtb_pair")
    log_path = os.path.join(options.out, "logs", name + ".log")
    command = [binary, "+name=" + name, "+verilator+rand+reset+2", "+verilator+seed+" + seed] + args
    command += options.plusarg
    if options.coverage:
        # The harness prints its cover point counts with +cov=1, which the coverage check reads
        command += ["+cov=1", "+verilator+coverage+file+" + os.path.join(options.out, "covdata", name + ".dat")]
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(shlex.quote(c) for c in command) + "\n")
        log.flush()
        try:
            code = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=options.timeout).returncode
        except FileNotFoundError:
            return name, "FAILED", "testbench binary missing: " + binary, time.monotonic() - start
        except subprocess.TimeoutExpired:
            log.write("\nwall-clock time-out after %d s\n" % options.timeout)
            return name, "FAILED", "wall-clock time-out after %d s" % options.timeout, time.monotonic() - start
    seconds = time.monotonic() - start
    verdicts = []
    with open(log_path, errors="replace") as log:
        for line in log:
            found = RESULT.match(line.strip())
            if found:
                verdicts.append(found)
    if len(verdicts) != 1:
        return name, "FAILED", "%d result lines (exit %d)" % (len(verdicts), code), seconds
    verdict = verdicts[0]
    if verdict.group(2) != name:
        return name, "FAILED", "result line names " + verdict.group(2), seconds
    if verdict.group(1) == "PASSED" and code != 0:
        return name, "FAILED", "exit %d after TEST PASSED" % code, seconds
    return name, verdict.group(1), verdict.group(3) or "", seconds


def verdict_line(name, verdict, reason):
    if verdict == "PASSED":
        return "TEST PASSED %s" % name
    return "TEST FAILED %s: %s" % (name, reason)


def write_verdicts(path, rows):
    """Write the verdicts of a finished run; the file appears only once every test has one."""
    failed = sum(1 for _, verdict, _, _ in rows if verdict != "PASSED")
    lines = [verdict_line(name, verdict, reason) for name, verdict, reason, _ in rows]
    lines.append("%d of %d top-level tests passed" % (len(rows) - failed, len(rows)))
    with open(path + ".part", "w") as handle:
        handle.write("\n".join(lines) + "\n")
    os.replace(path + ".part", path)


def prepare(options):
    os.makedirs(os.path.join(options.out, "logs"), exist_ok=True)
    if options.coverage:
        os.makedirs(os.path.join(options.out, "covdata"), exist_ok=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--binary-dir")
    parser.add_argument("--coverage", action="store_true", help="write coverage data and the cover point counts")
    parser.add_argument("--plusarg", action="append", default=[], help="added to every run")
    parser.add_argument("--build", default="min64", help="the build that --binary-dir holds")
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--verdicts", help="write the verdict lines to this file once all tests have run")
    parser.add_argument("--strict", action="store_true", help="exit non-zero when a test fails")
    options = parser.parse_args()
    prepare(options)
    tests = [t for t in read_tests(options.tests) if not options.only or t[0] in options.only]
    if options.only:
        unknown = sorted(set(options.only) - {t[0] for t in tests})
        if unknown:
            sys.exit("no such top-level test: %s" % " ".join(unknown))
    if options.binary_dir:
        # One binary serves only the tests of its own build
        other = [t for t in tests if test_build(t[1]) != options.build]
        for name, _ in other:
            print("not run with %s: %s needs another build" % (options.binary_dir, name))
        tests = [t for t in tests if t not in other]

    # Longest first, so that no long test starts last
    order = sorted(tests, key=lambda t: -expected_cost(t[1]))
    rows = []
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        futures = [pool.submit(run_one, name, args, options) for name, args in order]
        for future in concurrent.futures.as_completed(futures):
            row = future.result()
            rows.append(row)
            print(verdict_line(*row[:3]), flush=True)
    position = {name: index for index, (name, _) in enumerate(tests)}
    rows.sort(key=lambda row: position[row[0]])
    if options.verdicts:
        write_verdicts(options.verdicts, rows)
    failed = sum(1 for row in rows if row[1] != "PASSED")
    print("%d of %d top-level tests passed" % (len(tests) - failed, len(tests)))
    # Verdicts are in the lines above; the suite runner reads them and the known issues
    return 1 if options.strict and failed else 0


if __name__ == "__main__":
    sys.exit(main())
