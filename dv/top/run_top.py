#!/usr/bin/env python3
"""Run every top-level test of tests.txt and print one verdict line each."""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys

RESULT = re.compile(r"^TEST (PASSED|FAILED) (\S+?)(?::\s*(.*))?\s*$")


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


def run_one(name, args, options):
    build = test_build(args)
    seed = "1"
    for arg in args:
        if arg.startswith("+seed="):
            seed = arg.split("=", 1)[1]
    binary_dir = options.binary_dir or os.path.join(options.out, build)
    binary = os.path.join(binary_dir, "Vtb_pair")
    log_path = os.path.join(options.out, "logs", name + ".log")
    command = [binary, "+name=" + name, "+verilator+rand+reset+2", "+verilator+seed+" + seed] + args + options.plusarg
    if options.coverage:
        command.append("+verilator+coverage+file+" + os.path.join(options.out, "covdata", name + ".dat"))
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(shlex.quote(c) for c in command) + "\n")
        log.flush()
        try:
            code = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=options.timeout).returncode
        except FileNotFoundError:
            return name, "FAILED", "testbench binary missing: " + binary
        except subprocess.TimeoutExpired:
            return name, "FAILED", "wall-clock time-out after %d s" % options.timeout
    verdicts = []
    with open(log_path, errors="replace") as log:
        for line in log:
            found = RESULT.match(line.strip())
            if found:
                verdicts.append(found)
    if len(verdicts) != 1:
        return name, "FAILED", "%d result lines (exit %d)" % (len(verdicts), code)
    verdict = verdicts[0]
    if verdict.group(2) != name:
        return name, "FAILED", "result line names " + verdict.group(2)
    if verdict.group(1) == "PASSED" and code != 0:
        return name, "FAILED", "exit %d after TEST PASSED" % code
    return name, verdict.group(1), verdict.group(3) or ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--binary-dir")
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--plusarg", action="append", default=[], help="added to every run")
    parser.add_argument("--build", default="min64", help="the build that --binary-dir holds")
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--strict", action="store_true", help="exit non-zero when a test fails")
    options = parser.parse_args()
    os.makedirs(os.path.join(options.out, "logs"), exist_ok=True)
    if options.coverage:
        os.makedirs(os.path.join(options.out, "covdata"), exist_ok=True)
    tests = [t for t in read_tests(options.tests) if not options.only or t[0] in options.only]
    if options.binary_dir:
        # One binary serves only the tests of its own build
        other = [t for t in tests if test_build(t[1]) != options.build]
        for name, _ in other:
            print("not run with %s: %s needs another build" % (options.binary_dir, name))
        tests = [t for t in tests if t not in other]
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        for name, verdict, reason in pool.map(lambda t: run_one(t[0], t[1], options), tests):
            if verdict == "PASSED":
                print("TEST PASSED %s" % name, flush=True)
            else:
                failed += 1
                print("TEST FAILED %s: %s" % (name, reason), flush=True)
    print("%d of %d top-level tests passed" % (len(tests) - failed, len(tests)))
    # Verdicts are in the lines above; the suite runner reads them and the known issues
    return 1 if options.strict and failed else 0


if __name__ == "__main__":
    sys.exit(main())
