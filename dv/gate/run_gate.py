#!/usr/bin/env python3
"""Gate-level simulation of the synthesized sch_top: file list, RAM wrappers on the macro models, reset from X."""

import argparse
import os
import re
import shlex
import subprocess
import sys
import time

GATE_DIR = os.path.dirname(os.path.abspath(__file__))
MACRO_MODELS = [
    "sch_fakeram7_model.v",
    "sch_fakeregfile_model.v",
    "fakeram7_64x256.v",
    "fakeram7_256x256.v",
    "fakeregfile_128x64.v",
    "fakeregfile_64x64.v",
]
SYN_WRAPPERS = [os.path.join("rtl", "lib", "syn", "sch_ram_1r1w.v"), os.path.join("rtl", "lib", "syn", "sch_ram_sp.v")]

# RAM shapes for the wrapper check (dual, width, depth): the arrays of the synthesis README's macro table,
# the SF bank at 64 sets, and shapes for the stacked and padded branches of the wrappers
RAM_SHAPES = [
    (0, 1279, 256),
    (0, 1279, 32),
    (0, 1279, 8),
    (0, 300, 512),
    (1, 256, 128),
    (1, 60, 256),
    (1, 256, 32),
    (1, 130, 64),
    (1, 64, 384),
]


def prepare(args):
    """Copy the netlist with the build parameters declared on sch_top, so that the testbench can
    instantiate it as it does the RTL, and write the file list."""
    os.makedirs(args.out, exist_ok=True)
    names = []
    for param in args.param:
        name, value = param.split("=", 1)
        if not value.lstrip("-").isdigit():
            raise SystemExit(f"run_gate.py: parameter {param} is not a number")
        names.append((name, value))

    header = re.compile(r"^module sch_top\s*\(")
    declared = ", ".join(f"parameter {name} = {value}" for name, value in names)
    mismatch = " || ".join(f"{name} != {value}" for name, value in names)
    netlist = os.path.join(args.out, "netlist.v")
    found = False
    in_ports = False
    with open(args.netlist) as source, open(netlist, "w") as target:
        target.write(f"// Copy of {os.path.abspath(args.netlist)} written by dv/gate/run_gate.py\n")
        for line in source:
            if not found and header.match(line):
                found = True
                in_ports = True
                line = header.sub(f"module sch_top #({declared}) (", line, count=1)
            target.write(line)
            if in_ports and line.rstrip().endswith(");"):
                in_ports = False
                # A testbench build with other parameters would simulate a netlist it does not describe
                if names:
                    target.write(f"  initial if ({mismatch}) $fatal(1, \"sch_top netlist was synthesized with "
                                 f"{' '.join(args.param)}\");\n")
    if not found:
        raise SystemExit(f"run_gate.py: no module sch_top in {args.netlist}")

    files = os.path.join(args.out, "dut.f")
    with open(files, "w") as handle:
        handle.write(f"+incdir+{os.path.abspath('rtl/include')}\n")
        for model in args.models:
            if not os.path.isfile(model):
                raise SystemExit(f"run_gate.py: cell model {model} not found")
            handle.write(os.path.abspath(model) + "\n")
        for model in MACRO_MODELS:
            handle.write(os.path.join(GATE_DIR, model) + "\n")
        handle.write(os.path.abspath(netlist) + "\n")
    return files


def run_log(command, log):
    start = time.monotonic()
    with open(log, "w") as handle:
        handle.write(command + "\n")
        handle.flush()
        result = subprocess.run(command, shell=True, stdout=handle, stderr=subprocess.STDOUT)
    with open(log) as handle:
        return result.returncode, handle.read(), time.monotonic() - start


def ram_check(args):
    """Each synthesis RAM wrapper on the macro models against a plain array in the testbench."""
    work = os.path.join(args.out, "ram")
    os.makedirs(work, exist_ok=True)
    files = os.path.join(work, "files.f")
    with open(files, "w") as handle:
        for path in SYN_WRAPPERS:
            handle.write(os.path.abspath(path) + "\n")
        for model in MACRO_MODELS:
            handle.write(os.path.join(GATE_DIR, model) + "\n")
    passed = True
    for dual, width, depth in RAM_SHAPES:
        params = " ".join(args.param_arg.format(name=name, value=value)
                          for name, value in (("DUAL", dual), ("WIDTH", width), ("DEPTH", depth)))
        command = args.run.format(
            files=shlex.quote(files),
            tb=shlex.quote(os.path.join(GATE_DIR, "tb_ram_models.sv")),
            top="tb_ram_models",
            seed=args.seed,
            work=shlex.quote(work),
            params=params,
            plusargs="+cycles=5000",
        )
        log = os.path.join(work, f"{'1r1w' if dual else 'sp'}_{depth}x{width}.log")
        code, text, seconds = run_log(command, log)
        summary = re.search(r"^ram_models: \S+ \d+ x \d+,.*$", text, re.M)
        ok = code == 0 and re.search(r"^ram_models: PASS$", text, re.M) is not None
        passed = passed and ok
        print(f"RAM wrapper on macro models: {'pass' if ok else 'FAIL'} in {seconds:.0f} s, "
              f"{summary.group(0)[len('ram_models: '):] if summary else 'no summary line, see ' + log}")
    return passed


def reset_check(args, files):
    work = os.path.join(args.out, "reset_x")
    os.makedirs(work, exist_ok=True)
    command = args.run.format(
        files=shlex.quote(files),
        tb=shlex.quote(os.path.join(GATE_DIR, "tb_reset_x.sv")),
        top="tb_reset_x",
        seed=args.seed,
        work=shlex.quote(work),
        params="",
        plusargs=f"+cycles={args.cycles}",
    )
    log = os.path.join(work, "run.log")
    code, text, seconds = run_log(command, log)
    summary = re.search(r"^reset_x: \d+ cycles checked.*$", text, re.M)
    passed = code == 0 and re.search(r"^reset_x: PASS$", text, re.M) is not None
    print(f"reset from X: {'pass' if passed else 'FAIL'} in {seconds:.0f} s, "
          f"{summary.group(0) if summary else 'no summary line'} (log {log})")
    return passed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--models", nargs="+", required=True, help="standard cell models")
    parser.add_argument("--param", nargs="*", default=[], help="NAME=VALUE the netlist was synthesized with")
    parser.add_argument("--run", help="simulator template with {files} {tb} {top} {seed} {work} {params} {plusargs}")
    parser.add_argument("--param-arg", default="-G{name}={value}", help="template of one testbench parameter")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--cycles", default="400", help="cycles checked after the release of reset")
    args = parser.parse_args()

    if not os.path.isfile(args.netlist):
        print(f"run_gate.py: netlist {args.netlist} not found", file=sys.stderr)
        return 1
    files = prepare(args)
    print(f"gate-level file list {files}")
    if not args.run:
        return 0
    rams_pass = ram_check(args)
    reset_pass = reset_check(args, files)
    return 0 if rams_pass and reset_pass else 1


if __name__ == "__main__":
    sys.exit(main())
