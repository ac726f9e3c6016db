#!/usr/bin/env python3
"""Synthesize the slice, or each unit on its own, and print cells and worst setup slack."""

import argparse
import os
import shlex
import subprocess
import sys

SYN_LIB_DIR = os.path.join("rtl", "lib", "syn")
SUMMARY_KEYS = [
    "cells",
    "macros",
    "estimate_slack_ps",
    "estimate_startpoint",
    "estimate_endpoint",
    "estimate_depth",
    "netlist_slack_ps",
    "netlist_startpoint",
    "netlist_endpoint",
    "netlist_depth",
]


class SynthError(Exception):
    pass


def read_lines(path):
    with open(path) as handle:
        for raw in handle:
            line = raw.split("#")[0].split("//")[0].strip()
            if line:
                yield line


def read_units(path):
    units = []
    for line in read_lines(path):
        words = line.split()
        params = [w for w in words[1:] if "=" in w]
        extra = [w for w in words[1:] if "=" not in w]
        units.append((words[0], params, extra))
    return units


def build_file_list(build_list, extra, root):
    """The build list with each RAM wrapper swapped for its synthesis variant, then the extra files."""
    lines = []
    seen = set()
    for line in list(read_lines(build_list)) + extra:
        if line.startswith("+incdir+"):
            dirs = [d for d in line[len("+incdir+"):].split("+") if d]
            line = "+incdir+" + "+".join(os.path.join(root, d) for d in dirs)
        elif not line.startswith("-"):
            variant = os.path.join(SYN_LIB_DIR, os.path.basename(line))
            if os.path.dirname(line) == os.path.join("rtl", "lib") and os.path.isfile(variant):
                line = variant
            if not os.path.isfile(line):
                raise SynthError(f"source {line} not found")
            line = os.path.join(root, line)
        if line not in seen:
            seen.add(line)
            lines.append(line)
    return lines


def resolve_libraries(path):
    """Library lines with environment variables expanded; every file must exist."""
    lines = []
    for line in read_lines(path):
        kind, value = line.split(None, 1)
        value = os.path.expandvars(value)
        if "$" in value:
            raise SynthError(f"{path}: unset variable in {value}")
        if kind in ("liberty", "lef") and not os.path.isfile(value):
            raise SynthError(f"{path}: {value} not found")
        lines.append(f"{kind} {value}")
    return lines


def read_summary(path):
    if not os.path.isfile(path):
        raise SynthError(f"{path} was not written")
    values = {}
    with open(path) as handle:
        for line in handle:
            parts = line.split(None, 1)
            if len(parts) == 2:
                values[parts[0]] = parts[1].strip()
    missing = [k for k in SUMMARY_KEYS if k not in values]
    if missing:
        raise SynthError(f"{path}: missing {', '.join(missing)}")
    try:
        for key in ("cells", "macros", "estimate_depth", "netlist_depth"):
            values[key] = int(values[key])
        for key in ("estimate_slack_ps", "netlist_slack_ps"):
            values[key] = float(values[key])
    except ValueError as error:
        raise SynthError(f"{path}: {error}") from error
    return values


def synthesize(unit, params, extra, args, root):
    out = os.path.join(args.out, unit)
    os.makedirs(out, exist_ok=True)
    summary = os.path.join(out, "summary.txt")
    if os.path.exists(summary):
        os.remove(summary)

    files = os.path.join(out, "files.f")
    with open(files, "w") as handle:
        handle.write("\n".join(build_file_list(args.build_list, extra, root)) + "\n")
    libs = os.path.join(out, "libs.txt")
    with open(libs, "w") as handle:
        handle.write("\n".join(resolve_libraries(args.libs)) + "\n")

    param_words = []
    for param in params:
        name, value = param.split("=", 1)
        param_words.append(args.param.format(name=name, value=value))
    command = args.run.format(
        top=unit,
        files=shlex.quote(files),
        libs=shlex.quote(libs),
        sdc=shlex.quote(args.sdc),
        out=shlex.quote(out),
        threads=args.threads,
        params=" ".join(param_words),
    )
    log = os.path.join(out, "synth.log")
    with open(log, "w") as handle:
        handle.write(command + "\n")
        handle.flush()
        result = subprocess.run(command, shell=True, stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        raise SynthError(f"synthesis exited with {result.returncode}, see {log}")
    return read_summary(summary)


def print_table(rows, handle):
    header = f"{'unit':<14}{'cells':>9}{'macros':>8}{'slack':>9}{'netlist':>9}{'depth':>7}  worst path"
    handle.write(header + "\n")
    for unit, values, error in rows:
        if error:
            handle.write(f"{unit:<14}{'-':>9}{'-':>8}{'-':>9}{'-':>9}{'-':>7}  FAILED: {error}\n")
            continue
        slack = values["estimate_slack_ps"]
        path = f"{values['estimate_startpoint']} -> {values['estimate_endpoint']}"
        if slack < 0:
            path += " (missed)"
        handle.write(
            f"{unit:<14}{values['cells']:>9}{values['macros']:>8}{slack:>9.1f}"
            f"{values['netlist_slack_ps']:>9.1f}{values['estimate_depth']:>7}  {path}\n"
        )
    handle.write(
        "slack: worst setup slack in ps by the layout estimate; netlist: the same netlist with wires "
        "by fan-out and no repair; depth: cells on the worst estimated path, whose ends are given\n"
    )


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--run", required=True, help="command template with {top} {files} {libs} {sdc} {out} {threads} {params}")
    parser.add_argument("--param", required=True, help="template of one parameter with {name} and {value}")
    parser.add_argument("--threads", default="1")
    parser.add_argument("--build-list", default=os.path.join("rtl", "sch_default.f"))
    parser.add_argument("--libs", default=os.path.join("syn", "asap7.txt"))
    parser.add_argument("--sdc", default=os.path.join("syn", "sch_top.sdc"))
    parser.add_argument("--units", help="file of units to synthesize one by one")
    parser.add_argument("--top", help="synthesize this top alone")
    parser.add_argument("params", nargs="*", help="NAME=VALUE parameters of --top")
    args = parser.parse_args()
    if bool(args.units) == bool(args.top):
        parser.error("give exactly one of --units and --top")

    root = os.getcwd()
    args.sdc = os.path.join(root, args.sdc)
    args.out = os.path.join(root, args.out)
    units = read_units(args.units) if args.units else [(args.top, args.params, [])]

    rows = []
    for unit, params, extra in units:
        print(f"synth {unit} {' '.join(params)}", flush=True)
        try:
            rows.append((unit, synthesize(unit, params, extra, args, root), None))
        except (SynthError, OSError, ValueError) as error:
            rows.append((unit, None, str(error)))

    os.makedirs(args.out, exist_ok=True)
    name = "units.txt" if args.units else f"{args.top}.txt"
    with open(os.path.join(args.out, name), "w") as handle:
        print_table(rows, handle)
    print_table(rows, sys.stdout)

    if any(error for _, _, error in rows):
        return 2
    if any(values["estimate_slack_ps"] < 0 for _, values, _ in rows):
        print("setup timing missed, see the table above", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
