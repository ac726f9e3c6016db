#!/usr/bin/env python3
"""Run checkers on each build's top, or on every module while the top is missing."""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

MODULE_RE = re.compile(r"^\s*module\s+([A-Za-z_][A-Za-z0-9_$]*)", re.M)


def read_file_list(path):
    sources = []
    with open(path) as handle:
        for raw in handle:
            line = raw.split("//")[0].strip()
            if not line or line.startswith("#") or line.startswith("+") or line.startswith("-"):
                continue
            sources.append(line)
    return sources


def module_of(path):
    with open(path) as handle:
        names = MODULE_RE.findall(handle.read())
    if len(names) != 1:
        raise ValueError(f"{path}: expected one module, found {len(names)}")
    return names[0]


def read_options(path):
    with open(path) as handle:
        return [l.strip() for l in handle if l.strip().startswith("+")]


def plan_jobs(builds, top, out_dir):
    """Return (build, module, params, file list) for every check target."""
    jobs = []
    seen = set()
    for name, file_list, params in builds:
        sources = read_file_list(file_list)
        missing = [s for s in sources if not os.path.isfile(s)]
        if missing:
            raise ValueError(f"{file_list}: missing {' '.join(missing)}")
        if not sources:
            raise ValueError(f"{file_list}: no sources")
        modules = [module_of(s) for s in sources]
        if top in modules:
            jobs.append((name, top, params, file_list))
            continue

        # Per-module mode: the other files are libraries, so their own warnings stay out of this check
        for module, source in zip(modules, sources):
            if module in seen:
                continue
            seen.add(module)
            module_list = os.path.join(out_dir, name, f"{module}.f")
            os.makedirs(os.path.dirname(module_list), exist_ok=True)
            with open(module_list, "w") as handle:
                lines = read_options(file_list) + [source] + [f"-v {s}" for s in sources if s != source]
                handle.write("\n".join(lines) + "\n")
            jobs.append((name, module, [], module_list))
    return jobs


def run_check(check_name, template, fail_re, report_re, out_dir, job, timeout):
    build, module, params, file_list = job
    gparams = " ".join(f"-G{p}" for p in params)
    command = template.format(top=module, gparams=gparams, filelist=file_list)
    log_dir = os.path.join(out_dir, build)
    os.makedirs(log_dir, exist_ok=True)
    log_path = os.path.join(log_dir, f"{module}.{check_name}.log")
    start = time.time()
    try:
        proc = subprocess.run(shlex.split(command), stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, text=True, timeout=timeout)
        output = proc.stdout
        code = proc.returncode
    except subprocess.TimeoutExpired as exc:
        output = (exc.stdout or b"").decode(errors="replace") if isinstance(exc.stdout, bytes) else (exc.stdout or "")
        output += f"\ntimed out after {timeout} s\n"
        code = -1
    except OSError as exc:
        output = f"cannot run: {exc}\n"
        code = -1
    with open(log_path, "w") as handle:
        handle.write(f"$ {command}\n{output}")

    reason = None
    if code != 0:
        reason = f"exit {code}"
    elif fail_re:
        flagged = [l for l in output.splitlines() if re.search(fail_re, l)]
        if flagged:
            reason = f"{len(flagged)} flagged line(s)"
    pattern = report_re if (reason is None and report_re) else r"(?i)error|warning"
    excerpt = [l for l in output.splitlines() if re.search(pattern, l)][:8] if (reason or report_re) else []
    return check_name, job, reason, log_path, time.time() - start, excerpt


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--top", default="sch_top")
    parser.add_argument("--build", action="append", required=True,
                        help="'NAME FILE_LIST [PARAM=VALUE ...]'")
    parser.add_argument("--check", action="append", required=True,
                        help="NAME=COMMAND with {top}, {gparams} and {filelist}")
    parser.add_argument("--fail-on", action="append", default=[],
                        help="NAME=REGEX: an output line matching it fails the check")
    parser.add_argument("--report", action="append", default=[],
                        help="NAME=REGEX: output lines matching it are shown under a passing check")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    builds = []
    for spec in args.build:
        words = spec.split()
        builds.append((words[0], words[1], words[2:]))
    checks = []
    for spec in args.check:
        name, _, template = spec.partition("=")
        checks.append((name, template))
    fail_on = dict(spec.split("=", 1) for spec in args.fail_on)
    report = dict(spec.split("=", 1) for spec in args.report)

    try:
        jobs = plan_jobs(builds, args.top, args.out)
    except (OSError, ValueError) as exc:
        print(f"FAIL {exc}")
        return 1

    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_check, name, template, fail_on.get(name), report.get(name), args.out, job,
                               args.timeout)
                   for job in jobs for name, template in checks]
        for future in futures:
            check_name, (build, module, _, _), reason, log_path, seconds, excerpt = future.result()
            if reason is None:
                print(f"ok   {check_name:10s} {build:8s} {module} ({seconds:.1f} s)")
                for line in excerpt:
                    print(f"     note: {line}")
            else:
                failures += 1
                print(f"FAIL {check_name:10s} {build:8s} {module}: {reason} (see {log_path})")
                for line in excerpt:
                    print(f"     {line}")
    total = len(jobs) * len(checks)
    print(f"{total - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
