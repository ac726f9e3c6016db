#!/usr/bin/env python3
"""Checks around the coverage run: every test ran to a verdict and wrote its data, and the
cover points that the test plan requires were hit."""

import argparse
import glob
import os
import re
import shlex
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

RESULT = re.compile(r"^TEST (PASSED|FAILED) (\S+?)(?::\s*(.*))?\s*$")
COUNT = re.compile(r"^  (\S+)\s+(\d+|NOT HIT)$")
POINT = re.compile(r"``([^`]+)``")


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
    for arg in args:
        if arg.startswith("+build="):
            return arg.split("=", 1)[1]
    return "min64"


# Test runs

def check_run(options):
    names = [name for name, args in read_tests(options.tests) if test_build(args) == options.build]
    try:
        known = run_tests.load_known_issues(options.known)
    except ValueError as exc:
        print(f"coverage {options.build}: {exc}")
        return 1
    verdicts = {}
    with open(os.path.join(options.out, "tests.log"), errors="replace") as handle:
        for line in handle:
            found = RESULT.match(line.strip())
            if found:
                verdicts[found.group(2)] = (found.group(1), found.group(3) or "")

    problems = []
    for name in names:
        if name not in verdicts:
            problems.append(f"{name}: no verdict")
            continue
        verdict, reason = verdicts[name]
        log_path = os.path.join(options.out, "logs", name + ".log")
        if verdict == "FAILED":
            # A listed failure still counts, when the test ran to its own verdict with the listed text
            row = run_tests.known_row(known, f"top/{name}", "verilator")
            with open(log_path, errors="replace") as log:
                own_verdict = any(RESULT.match(line.strip()) for line in log)
            if not own_verdict or not run_tests.listed_failure(row, reason):
                listed = f", not the listed '{row.failure}'" if row and row.failure else ""
                problems.append(f"{name}: failed: {reason}{listed}")
                continue
            print(f"{name}: fails as listed in {options.known}, its coverage is counted")
        data = os.path.join(options.out, "covdata", name + ".dat")
        if not os.path.isfile(data) or os.path.getsize(data) == 0:
            problems.append(f"{name}: no coverage data {data}")
        else:
            with open(data, errors="replace") as handle:
                if not handle.readline().startswith("# SystemC::Coverage"):
                    problems.append(f"{name}: {data} is not a coverage data file")
        if read_counts(log_path) is None:
            problems.append(f"{name}: no cover point summary in {log_path}")

    for problem in problems:
        print(f"coverage {options.build}: {problem}")
    print(f"coverage {options.build}: {len(names) - len(problems)} of {len(names)} tests ran to a verdict with data")
    if not names:
        print(f"coverage {options.build}: no test of this build in {options.tests}")
        return 1
    return 1 if problems else 0


# Exclusions

def squeeze(text):
    return " ".join(text.split())


def write_waivers(options):
    """Turn the exclusion list into the simulator's coverage_off lines, by the text of each line."""
    out = ["`verilator_config"]
    problems = []
    with open(options.list) as handle:
        entries = [(number, raw.rstrip("\n")) for number, raw in enumerate(handle, 1)]
    for number, raw in entries:
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        where = f"{options.list}:{number}"
        if len(fields) != 5 or not fields[4].strip():
            problems.append(f"{where}: expected <builds> <file> <first line> <last line> <reason> separated by tabs")
            continue
        builds, path, first, last, _ = (field.strip() for field in fields)
        if builds not in ("all", "min", "def"):
            problems.append(f"{where}: builds must be all, min or def, not {builds}")
            continue
        if builds != "all" and not options.build.startswith(builds):
            continue
        if first == "-":
            out += [f'coverage_off -file "{path}"', f'coverage_off -file "*/{path}"']
            continue
        if not os.path.isfile(path):
            problems.append(f"{where}: no file {path}")
            continue
        with open(path, errors="replace") as source:
            lines = [squeeze(line) for line in source]
        # A first line that is not unique is given together with the lines after it, split by " | "
        anchor = [squeeze(part) for part in first.split(" | ")]
        starts = [index for index in range(len(lines))
                  if lines[index:index + len(anchor)] == anchor]
        if len(starts) != 1:
            problems.append(f"{where}: '{first}' occurs {len(starts)} times in {path}")
            continue
        start = end = starts[0]
        if last != "-":
            ends = [index for index in range(start, len(lines)) if lines[index] == squeeze(last)]
            if not ends:
                problems.append(f"{where}: no '{last}' after line {start + 1} of {path}")
                continue
            end = ends[0]
        out.append(f'coverage_off -file "*{path}" -lines {start + 1}-{end + 1}')
    for problem in problems:
        print(problem)
    if problems:
        return 1
    with open(options.out, "w") as handle:
        handle.write("\n".join(out) + "\n")
    print(f"{len(out) - 1} coverage exclusions for {options.build} in {options.out}")
    return 0


# Cover points

def read_counts(log_path):
    """Counts of the summary that the harness prints with +cov=1, None when absent."""
    counts = None
    with open(log_path, errors="replace") as handle:
        for line in handle:
            line = line.rstrip("\n")
            if line == "coverage summary":
                counts = {}
                continue
            if counts is None:
                continue
            found = COUNT.match(line)
            if not found:
                break
            counts[found.group(1)] = 0 if found.group(2) == "NOT HIT" else int(found.group(2))
    return counts


def table_rows(lines):
    """Rows of each list-table, as lists of cell texts."""
    tables = []
    rows = None
    for line in lines:
        if line.strip().startswith(".. list-table::"):
            rows = []
            tables.append(rows)
        elif rows is not None:
            if line.startswith("   * - "):
                rows.append([line[7:].strip()])
            elif line.startswith("     - ") and rows:
                rows[-1].append(line[7:].strip())
            elif line.startswith("       ") and rows:
                rows[-1][-1] += " " + line.strip()
            elif line.strip() and not line.startswith("   "):
                rows = None
    return tables


def required_points(testplan):
    """Points named in the "Cover points required" column of the test tables."""
    with open(testplan) as handle:
        lines = handle.read().splitlines()
    required = {}
    for rows in table_rows(lines):
        if not rows or rows[0][-1] != "Cover points required":
            continue
        for row in rows[1:]:
            previous = None
            for name in POINT.findall(row[-1]):
                # "snoop.dgd_fwd.E or .M" names the second point by its last field
                if name.startswith(".") and previous:
                    name = previous.rsplit(".", 1)[0] + name
                previous = name
                required.setdefault(name, []).append(row[0].replace("``", ""))
    return required


def check_points(options):
    required = required_points(options.testplan)
    if not required:
        print(f"no required cover point found in {options.testplan}")
        return 1

    totals = {}
    logs = 0
    for run in options.runs:
        for log_path in sorted(glob.glob(os.path.join(run, "logs", "*.log"))):
            counts = read_counts(log_path)
            if counts is None:
                print(f"no cover point summary in {log_path}")
                return 1
            logs += 1
            for name, count in counts.items():
                totals[name] = totals.get(name, 0) + count
    if not logs:
        print("no test log found under " + " ".join(options.runs))
        return 1

    missing = 0
    for name in sorted(required):
        # A field in angle brackets stands for each value, so every counted value must be hit
        pattern = re.compile("^" + re.sub(r"<[^>]+>", r"[^.]+", re.escape(name)) + "$")
        matched = {point: count for point, count in totals.items() if pattern.match(point)}
        hits = sum(matched.values())
        unhit = sorted(point for point, count in matched.items() if count == 0)
        if not matched or not hits or unhit:
            missing += 1
            detail = ", ".join(unhit) if unhit else "never hit"
            print(f"cover point {name} ({', '.join(required[name])}): {detail}")
        else:
            print(f"cover point {name}: {hits}")
    print(f"{len(required) - missing} of {len(required)} required cover points hit over {logs} runs")
    return 1 if missing else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    run = commands.add_parser("run", help="every test of one build ran to a verdict and wrote its data")
    run.add_argument("--tests", required=True)
    run.add_argument("--build", required=True)
    run.add_argument("--out", required=True)
    run.add_argument("--known", default="dv/known_issues.txt")
    points = commands.add_parser("points", help="the test plan's required cover points were hit")
    points.add_argument("--testplan", required=True)
    points.add_argument("runs", nargs="+", help="output folders of the coverage runs")
    waivers = commands.add_parser("waivers", help="write the exclusion list as a simulator config file")
    waivers.add_argument("--list", required=True)
    waivers.add_argument("--build", required=True)
    waivers.add_argument("--out", required=True)
    options = parser.parse_args()
    commands = {"run": check_run, "points": check_points, "waivers": write_waivers}
    return commands[options.command](options)


if __name__ == "__main__":
    sys.exit(main())
