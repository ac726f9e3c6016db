#!/usr/bin/env python3
"""Prove the gate netlist of each unit equal to its RTL and print one line per unit."""

import argparse
import os
import re
import shlex
import subprocess
import sys
import time

import run_synth

RESULTS = {
    0: "pass",
    1: "FAIL not equivalent",
    2: "FAIL no answer",
    3: "FAIL netlist refused",
    4: "FAIL job refused",
    5: "FAIL could not run",
}
INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$\[\]]*)\s*\(")
NOT_CELLS = {"module", "input", "output", "inout", "wire", "reg", "assign", "supply0", "supply1"}


def count_cells(path, ignored):
    """Instances in a flat gate netlist, leaving out the physical cells."""
    patterns = [re.compile(fnmatch_to_regex(p)) for p in ignored]
    cells = 0
    with open(path) as handle:
        for line in handle:
            match = INSTANCE.match(line)
            if not match or match.group(1) in NOT_CELLS:
                continue
            if any(p.fullmatch(match.group(1)) for p in patterns):
                continue
            cells += 1
    return cells


def fnmatch_to_regex(pattern):
    return "".join(".*" if ch == "*" else re.escape(ch) for ch in pattern)


def netlist_cells(path):
    """Cell names used in a netlist, for matching --ignore patterns against it."""
    names = set()
    with open(path) as handle:
        for line in handle:
            match = INSTANCE.match(line)
            if match and match.group(1) not in NOT_CELLS:
                names.add(match.group(1))
    return names


def synthesize(unit, params, extra, args, root):
    synth_args = argparse.Namespace(
        out=args.syn_dir,
        run=args.synth_run,
        param=args.synth_param,
        threads=args.threads,
        build_list=args.build_list,
        libs=args.libs,
        sdc=args.sdc,
    )
    # Setup slack does not matter here, only that a netlist was written
    run_synth.synthesize(unit, params, extra, synth_args, root)


def check_unit(unit, params, extra, args, root):
    """Returns (cells, result, seconds, note)."""
    syn_unit = os.path.join(args.syn_dir, unit)
    if args.netlists == "synth":
        if not args.reuse or not os.path.isfile(os.path.join(syn_unit, "netlist.v")):
            try:
                synthesize(unit, params, extra, args, root)
            except (run_synth.SynthError, OSError) as error:
                return None, "FAIL synthesis", 0.0, str(error)
        netlist = os.path.join(syn_unit, "netlist.v")
    else:
        netlist = args.routed.format(top=unit)
    if not os.path.isfile(netlist):
        return None, "FAIL missing netlist", 0.0, netlist

    stages = args.stages.format(top=unit) if args.stages else os.path.join(syn_unit, "stages")
    if not os.path.isdir(stages):
        return None, "FAIL missing stages", 0.0, stages

    # The reference reads the same sources as synthesis, with the macro wrappers of rtl/lib/syn
    work = os.path.join(args.out, unit)
    os.makedirs(work, exist_ok=True)
    files = os.path.join(work, "files.f")
    libs = os.path.join(work, "libs.txt")
    try:
        with open(files, "w") as handle:
            handle.write("\n".join(run_synth.build_file_list(args.build_list, extra, root)) + "\n")
        with open(libs, "w") as handle:
            handle.write("\n".join(run_synth.resolve_libraries(args.libs)) + "\n")
    except run_synth.SynthError as error:
        return None, "FAIL setup", 0.0, str(error)

    used = netlist_cells(netlist)
    ignored = sorted(n for n in used if any(re.fullmatch(fnmatch_to_regex(p), n) for p in args.ignore))
    cells = count_cells(netlist, args.ignore)

    param_words = []
    for param in params:
        name, value = param.split("=", 1)
        param_words.append(args.param.format(name=name, value=value))
    command = args.run.format(
        top=unit,
        work=shlex.quote(work),
        netlist=shlex.quote(netlist),
        stages=shlex.quote(stages),
        files=shlex.quote(files),
        libs=shlex.quote(libs),
        budget=args.budget,
        params=" ".join(param_words),
    )
    for name in ignored:
        command += " " + args.ignore_arg.format(cell=shlex.quote(name))

    log = os.path.join(work, "check.log")
    start = time.monotonic()
    with open(log, "w") as handle:
        handle.write(command + "\n")
        handle.flush()
        result = subprocess.run(command, shell=True, stdout=handle, stderr=subprocess.STDOUT)
    seconds = time.monotonic() - start
    status = RESULTS.get(result.returncode, f"FAIL exit {result.returncode}")
    return cells, status, seconds, "" if result.returncode == 0 else f"see {log}"


def print_table(rows, netlists, handle, header=True):
    if header:
        handle.write(f"{'unit':<14}{'cells':>9}  {'result':<22}{'seconds':>8}  netlist: {netlists}\n")
    for unit, cells, status, seconds, note in rows:
        cells_text = "-" if cells is None else str(cells)
        handle.write(f"{unit:<14}{cells_text:>9}  {status:<22}{seconds:>8.0f}  {note}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--units", required=True, help="file of units and their parameters")
    parser.add_argument("--only", nargs="*", help="check these units of the list alone")
    parser.add_argument("--netlists", choices=["synth", "routed"], default="synth")
    parser.add_argument("--routed", help="routed netlist of a unit, with {top}")
    parser.add_argument("--stages", help="stages folder of a unit, with {top}; the synthesis folder by default")
    parser.add_argument("--syn-dir", required=True, help="synthesis folder of the units")
    parser.add_argument("--reuse", action="store_true", help="take a synthesized netlist that is already there")
    parser.add_argument("--run", required=True,
                        help="check template with {top} {work} {netlist} {stages} {files} {libs} {budget} {params}")
    parser.add_argument("--param", required=True, help="template of one parameter with {name} and {value}")
    parser.add_argument("--ignore", nargs="*", default=[], help="physical cells without function, as patterns")
    parser.add_argument("--ignore-arg", default="--ignore {cell}", help="template of one ignored cell")
    parser.add_argument("--synth-run", help="synthesis template, as for run_synth.py --run")
    parser.add_argument("--synth-param", help="synthesis parameter template")
    parser.add_argument("--threads", default="2")
    parser.add_argument("--budget", default="1800", help="wall-clock budget of one check in seconds")
    parser.add_argument("--build-list", default=os.path.join("rtl", "sch_default.f"))
    parser.add_argument("--libs", default=os.path.join("syn", "asap7.txt"))
    parser.add_argument("--sdc", default=os.path.join("syn", "sch_top.sdc"))
    args = parser.parse_args()
    if args.netlists == "routed" and not args.routed:
        parser.error("--netlists routed needs --routed")
    if args.netlists == "synth" and not args.reuse and not (args.synth_run and args.synth_param):
        parser.error("synthesized netlists need --synth-run and --synth-param, or --reuse")

    root = os.getcwd()
    args.out = os.path.join(root, args.out)
    args.syn_dir = os.path.join(root, args.syn_dir)
    args.sdc = os.path.join(root, args.sdc)
    units = run_synth.read_units(args.units)
    if args.only:
        unknown = set(args.only) - {u for u, _, _ in units}
        if unknown:
            parser.error(f"not in {args.units}: {' '.join(sorted(unknown))}")
        units = [u for u in units if u[0] in args.only]

    rows = []
    for unit, params, extra in units:
        print(f"equiv {unit} {' '.join(params)}", flush=True)
        cells, status, seconds, note = check_unit(unit, params, extra, args, root)
        rows.append((unit, cells, status, seconds, note))
        print_table(rows[-1:], args.netlists, sys.stdout, header=False)

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "equiv.txt"), "w") as handle:
        print_table(rows, args.netlists, handle)
    print()
    print_table(rows, args.netlists, sys.stdout)
    return 0 if rows and all(status == "pass" for _, _, status, _, _ in rows) else 1


if __name__ == "__main__":
    sys.exit(main())
