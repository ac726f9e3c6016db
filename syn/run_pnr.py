#!/usr/bin/env python3
"""Synthesize the slice or each unit, take it through layout at both corners and check the routed result."""

import argparse
import hashlib
import json
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import pnr_check  # noqa: E402
import run_synth  # noqa: E402

PLATFORM = "asap7"
FLOW_VARIANT = "base"
FLOW_FOLDERS = ("logs", "objects", "reports", "results")
CORNERS = pnr_check.CORNERS


class PnrError(Exception):
    pass


def digest_files(paths, extra_text):
    digest = hashlib.sha256(extra_text.encode())
    for path in paths:
        digest.update(path.encode())
        with open(path, "rb") as handle:
            digest.update(handle.read())
    return digest.hexdigest()


def unit_folders(out, unit):
    base = os.path.join(out, unit)
    return {
        "base": base,
        "syn": os.path.join(out, "syn", unit),
        "results": os.path.join(base, "results", PLATFORM, unit, FLOW_VARIANT),
        "reports": os.path.join(base, "reports", PLATFORM, unit, FLOW_VARIANT),
        "logs": os.path.join(base, "logs", PLATFORM, unit, FLOW_VARIANT),
    }


def synth_key(unit, params, extra, args, root):
    sources = [
        os.path.join(root, line)
        for line in run_synth.build_file_list(args.build_list, extra, ".")
        if not line.startswith("+") and not line.startswith("-")
    ]
    include_dir = os.path.join(root, "rtl", "include")
    sources += sorted(os.path.join(include_dir, name) for name in os.listdir(include_dir))
    inputs = sources + [args.sdc, os.path.join(root, args.libs), os.path.join(root, "tools", "synth.tcl")]
    return digest_files(inputs, " ".join([unit] + params + [args.synth, args.param]))


def synthesize(unit, params, extra, args, root, folders):
    """Synthesis, skipped when the sources, parameters, constraints and libraries are unchanged."""
    key = synth_key(unit, params, extra, args, root)
    stamp = os.path.join(folders["syn"], "inputs.sha256")
    summary = os.path.join(folders["syn"], "summary.txt")
    netlist = os.path.join(folders["syn"], "netlist.v")
    if os.path.isfile(stamp) and os.path.isfile(netlist) and open(stamp).read().strip() == key:
        return run_synth.read_summary(summary)

    if os.path.exists(stamp):
        os.remove(stamp)
    synth_args = argparse.Namespace(
        build_list=args.build_list,
        libs=args.libs,
        sdc=args.sdc,
        run=args.synth,
        param=args.param,
        threads=args.threads,
    )
    values = synthesize_into(unit, params, extra, synth_args, root, folders["syn"])
    with open(stamp, "w") as handle:
        handle.write(key + "\n")
    return values


def synthesize_into(unit, params, extra, synth_args, root, folder):
    """run_synth writes into OUT/UNIT, so OUT is the parent of the unit's synthesis folder."""
    synth_args.out = os.path.dirname(folder)
    try:
        return run_synth.synthesize(unit, params, extra, synth_args, root)
    except run_synth.SynthError as error:
        raise PnrError(f"synthesis: {error}") from error


def flow_variables(unit, args, root, folders, netlist):
    variables = [
        f"DESIGN_CONFIG={os.path.join(root, args.config)}",
        f"PNR_UNIT={unit}",
        f"PNR_ROOT={root}",
        f"WORK_HOME={folders['base']}",
        f"FLOW_VARIANT={FLOW_VARIANT}",
        f"SYNTH_NETLIST_FILES={netlist}",
        f"NUM_CORES={args.threads}",
    ]
    return " ".join(shlex.quote(v) for v in variables)


def flow_key(unit, args, root, folders):
    """The netlist, the constraints, the layout scripts and the unit's own values of the settings."""
    netlist = os.path.join(folders["syn"], "netlist.v")
    with open(os.path.join(root, args.config)) as handle:
        names = sorted(set(re.findall(r"^export\s+(\w+)", handle.read(), re.M)))
    command = args.flow.format(
        vars=flow_variables(unit, args, root, folders, netlist),
        target="--silent " + " ".join(f"print-{name}" for name in names),
    )
    env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    result = subprocess.run(command, shell=True, capture_output=True, text=True, env=env)
    if result.returncode != 0:
        raise PnrError(f"cannot read the layout settings of {unit}: {result.stderr.strip()[-300:]}")
    scripts = [path for path in args.flow_inputs if not path.endswith(".mk")]
    return digest_files([netlist, args.sdc] + scripts, args.flow + "\n" + result.stdout)


def run_flow(unit, args, root, folders):
    """The stock flow from floorplan to the final report. It resumes where it stopped unless its inputs changed."""
    stamp = os.path.join(folders["base"], "flow.sha256")
    key = flow_key(unit, args, root, folders)
    if not os.path.isfile(stamp) or open(stamp).read().strip() != key:
        for name in FLOW_FOLDERS:
            path = os.path.join(folders["base"], name)
            if os.path.isdir(path):
                shutil.rmtree(path)
        for name in ("final.v", "flow.sha256"):
            path = os.path.join(folders["base"], name)
            if os.path.exists(path):
                os.remove(path)

    # The netlist stands in for the flow's own synthesis, and make is told not to remake it
    results = folders["results"]
    os.makedirs(results, exist_ok=True)
    netlist = os.path.join(folders["syn"], "netlist.v")
    synth_v = os.path.join(results, "1_2_yosys.v")
    synth_sdc = os.path.join(results, "1_2_yosys.sdc")
    if not os.path.isfile(synth_v):
        shutil.copy2(netlist, synth_v)
    if not os.path.isfile(synth_sdc):
        shutil.copy2(args.sdc, synth_sdc)

    command = args.flow.format(
        vars=flow_variables(unit, args, root, folders, netlist),
        target=f"-o {shlex.quote(synth_v)} -o {shlex.quote(synth_sdc)} finish",
    )
    env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    log = os.path.join(folders["base"], "flow.log")
    with open(log, "a") as handle:
        handle.write(command + "\n")
        handle.flush()
        result = subprocess.run(command, shell=True, stdout=handle, stderr=subprocess.STDOUT, env=env)
    if result.returncode != 0:
        note = ""
        route_path = os.path.join(folders["logs"], "5_2_route.json")
        if os.path.isfile(route_path):
            try:
                drc = pnr_check.read_json(route_path).get("detailedroute__route__drc_errors")
            except pnr_check.ReportError:
                drc = None
            if drc:
                note = f" after the router left {drc} violations"
        raise PnrError(f"layout flow exited with {result.returncode}{note}, see {log}")
    with open(stamp, "w") as handle:
        handle.write(key + "\n")


def run_script(unit, params, args, root, folders):
    """A script of layout commands on the finished layout, through the flow's run target."""
    if not os.path.isfile(os.path.join(folders["results"], "6_final.odb")):
        raise PnrError(f"{unit} has no finished layout in {folders['base']}")
    stamps = (
        (os.path.join(folders["syn"], "inputs.sha256"), synth_key(unit, params, [], args, root)),
        (os.path.join(folders["base"], "flow.sha256"), flow_key(unit, args, root, folders)),
    )
    for stamp, key in stamps:
        if not os.path.isfile(stamp) or open(stamp).read().strip() != key:
            raise PnrError(f"the layout of {unit} is not of the current sources, constraints and settings")
    script = os.path.join(root, args.script)
    stem = os.path.splitext(os.path.basename(script))[0]
    netlist = os.path.join(folders["syn"], "netlist.v")
    command = args.flow.format(
        vars=flow_variables(unit, args, root, folders, netlist),
        target=f"run RUN_SCRIPT={shlex.quote(script)} RUN_LOG_NAME_STEM={shlex.quote(stem)}",
    )
    env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    result = subprocess.run(command, shell=True, env=env)
    if result.returncode != 0:
        raise PnrError(f"{args.script} exited with {result.returncode}, see {folders['logs']}/{stem}.log")


def check(synth, folders, unit):
    try:
        values = pnr_check.check(folders["base"], unit, PLATFORM, FLOW_VARIANT)
    except pnr_check.ReportError as error:
        raise PnrError(str(error)) from error
    netlist = os.path.join(folders["results"], "6_final.v")
    if not os.path.isfile(netlist):
        raise PnrError(f"{netlist} was not written")
    shutil.copy2(netlist, os.path.join(folders["base"], "final.v"))
    values["cells"] = synth["cells"]
    return values


def print_table(rows, handle):
    slack_heads = "".join(f"{c + ' setup':>10}{c + ' hold':>9}" for c in CORNERS)
    handle.write(
        f"{'unit':<14}{'cells':>8}{'macros':>7}{'area':>9}{slack_heads}{'DRC':>6}{'open':>6}{'wire':>6}"
        f"{'min':>6}{'GB':>6}  result\n"
    )
    for unit, values, error, minutes in rows:
        if error:
            handle.write(f"{unit:<14}{'-':>8}{'-':>7}{'-':>9}" + f"{'-':>10}{'-':>9}" * len(CORNERS))
            handle.write(f"{'-':>6}{'-':>6}{'-':>6}{minutes:>6.1f}{'-':>6}  FAIL: {error}\n")
            continue
        slacks = "".join(f"{values['slack'][c][0]:>10.1f}{values['slack'][c][1]:>9.1f}" for c in CORNERS)
        result = "pass" if not values["reasons"] else "FAIL: " + ", ".join(values["reasons"])
        handle.write(
            f"{unit:<14}{values['cells']:>8}{values['macros']:>7}{values['area']:>9.0f}{slacks}"
            f"{values['drc']:>6}{values['unrouted']:>6}{values['wiring']:>6}{minutes:>6.1f}"
            f"{values['peak_gb']:>6.1f}  {result}\n"
        )
    handle.write(
        "cells: after synthesis; area: cells and macros after layout in um2; slack: worst in ps; "
        "DRC: router violations; open: unrouted nets; wire: wiring faults (opens, dead ends); "
        "min: wall-clock minutes of this run; GB: peak memory of the largest flow step\n"
    )


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--units", help="file of units, one a line, with parameters")
    parser.add_argument("--top", help="lay out this top alone")
    parser.add_argument("--only", default="", help="space- or comma-separated subset of the units")
    parser.add_argument("--synth", required=True, help="synthesis command template, as for run_synth.py --run")
    parser.add_argument("--param", required=True, help="template of one synthesis parameter")
    parser.add_argument("--flow", required=True, help="layout flow command template with {vars} and {target}")
    parser.add_argument("--config", default=os.path.join("syn", "pnr", "config.mk"))
    parser.add_argument("--threads", default="3")
    parser.add_argument("--build-list", default=os.path.join("rtl", "sch_default.f"))
    parser.add_argument("--libs", default=os.path.join("syn", "asap7.txt"))
    parser.add_argument("--sdc", default=os.path.join("syn", "sch_top.sdc"))
    parser.add_argument("--script", help="run this script on the finished layout of --top instead of laying it out")
    parser.add_argument("params", nargs="*", help="NAME=VALUE parameters of --top")
    args = parser.parse_args()
    if bool(args.units) == bool(args.top):
        parser.error("give exactly one of --units and --top")

    root = os.getcwd()
    args.sdc = os.path.join(root, args.sdc)
    args.out = os.path.join(root, args.out)
    # Scripts beside the configuration that it names are flow inputs, others (path timing) are not
    config_path = os.path.join(root, args.config)
    config_dir = os.path.dirname(config_path)
    with open(config_path) as handle:
        config_text = handle.read()
    args.flow_inputs = sorted(
        os.path.join(config_dir, name)
        for name in os.listdir(config_dir)
        if name.endswith(".mk") or re.search(rf"/{re.escape(name)}\b", config_text)
    )

    units = run_synth.read_units(args.units) if args.units else [(args.top, args.params, [])]
    wanted = [name for name in re.split(r"[\s,]+", args.only) if name]
    unknown = [name for name in wanted if name not in [u[0] for u in units]]
    if unknown:
        parser.error(f"not in {args.units}: {', '.join(unknown)}")
    if wanted:
        by_name = {u[0]: u for u in units}
        units = [by_name[name] for name in dict.fromkeys(wanted)]

    if args.script:
        if not args.top:
            parser.error("--script takes --top")
        try:
            run_script(args.top, args.params, args, root, unit_folders(args.out, args.top))
        except (PnrError, OSError) as error:
            print(f"{args.top}: FAIL: {error}", file=sys.stderr)
            return 1
        return 0

    rows = []
    for unit, params, extra in units:
        start = time.monotonic()
        print(f"pnr {unit} {' '.join(params)}", flush=True)
        folders = unit_folders(args.out, unit)
        os.makedirs(folders["base"], exist_ok=True)
        try:
            synth = synthesize(unit, params, extra, args, root, folders)
            with open(os.path.join(folders["base"], "params.txt"), "w") as handle:
                handle.write(" ".join(params) + "\n")
            run_flow(unit, args, root, folders)
            values = check(synth, folders, unit)
            rows.append((unit, values, None, (time.monotonic() - start) / 60))
        except (PnrError, run_synth.SynthError, OSError, ValueError) as error:
            rows.append((unit, None, str(error), (time.monotonic() - start) / 60))
        with open(os.path.join(folders["base"], "result.txt"), "w") as handle:
            print_table(rows[-1:], handle)
            if rows[-1][1]:
                handle.write(pnr_check.summary(unit, rows[-1][1]) + "\n")

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "units.txt" if args.units else f"{args.top}.txt"), "w") as handle:
        print_table(rows, handle)
    print_table(rows, sys.stdout)
    if args.top and rows[0][1]:
        print(pnr_check.summary(args.top, rows[0][1]))

    if any(error or values["reasons"] for _, values, error, _ in rows):
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
