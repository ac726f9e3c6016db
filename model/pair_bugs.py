#!/usr/bin/env python3
"""Deliberate test bugs for the pair model, each applied to a copy of a run."""

import argparse
import pathlib
import re
import subprocess
import sys
import time

# name, description, list of (text in hn_pair.m, replacement)
BUGS = [
    ("accept_always",
     "The mirror accepts its partner's Handover during its own failover",
     [("    & !(h2m[1 - m].slot[0].mtype = R_HANDOVER & UnderWay(m) & m > 1 - m)\n", "\n"),
      ("    elsif rec.mtype = R_HANDOVER & UnderWay(m) then", "    elsif false then")]),
    ("unanswered",
     "Handover unanswered, the old home hands over when it leaves and a "
     "mirror under way drops it",
     [("    PushRecord(s, R_HANDOVER, 0, false);\n    fo[s] := FO_WAIT;",
       "    PushRecord(s, R_HANDOVER, 0, false);\n    fo[s] := FO_HANDED;\n    mir[s] := MI_OFF;\n"
       "    outstanding[s] := 0;"),
      ("    & !(h2m[1 - m].slot[0].mtype = R_HANDOVER & UnderWay(m) & m > 1 - m)\n", "\n"),
      ("      Answer(m, M_HANDOVER_REFUSED, unacked[m] + 1);\n      unacked[m] := 0;\n",
       "      Answer(m, M_MIRROR_ACK, unacked[m] + 1);\n      unacked[m] := 0;\n"),
      ("      Answer(m, M_MIRROR_ACK, unacked[m] + 1);\n      unacked[m] := 0;\n      promoted[m] := true;",
       "      promoted[m] := true;"),
      ("    if mir[s] = MI_ABORTED then", "    if mir[s] = MI_ABORTED | mir[s] = MI_OFF then")]),
    ("both_refuse",
     "The higher slice refuses as well",
     [("    & !(h2m[1 - m].slot[0].mtype = R_HANDOVER & UnderWay(m) & m > 1 - m)\n", "\n")]),
    ("refused_credits",
     "HandoverRefused counts only Handover",
     [("      Answer(m, M_HANDOVER_REFUSED, unacked[m] + 1);\n      unacked[m] := 0;",
       "      Answer(m, M_HANDOVER_REFUSED, 1);\n      unacked[m] := 0;")]),
    ("refusal_hands_over",
     "A refused home takes HandoverRefused as a handover",
     [("      EndFailover(s);\n      refused_by_partner[s] := true;",
       "      fo[s] := FO_HANDED;\n      mir[s] := MI_OFF;\n      refused_by_partner[s] := true;")]),
    ("no_early_yield",
     "The higher slice keeps draining while it holds the partner's Handover",
     [("    & m > 1 - m & fo[m] = FO_DRAIN\n", "    & m > 1 - m & fo[m] = FO_DRAIN & false\n")]),
    ("yield_in_wait",
     "The higher slice accepts the partner's Handover while its own waits",
     [("    & !(h2m[1 - m].slot[0].mtype = R_HANDOVER & UnderWay(m) & m > 1 - m)\n",
       "    & !(h2m[1 - m].slot[0].mtype = R_HANDOVER & fo[m] = FO_DRAIN & m > 1 - m)\n"),
      ("    elsif rec.mtype = R_HANDOVER & UnderWay(m) then",
       "    elsif rec.mtype = R_HANDOVER & UnderWay(m) & m < 1 - m then")]),
]


def configure(text, settings):
    for setting in settings:
        name, value = setting.split("=", 1)
        text, count = re.subn(rf"^  {name}: .*;", f"  {name}: {value};", text, flags=re.M)
        if count != 1:
            sys.exit(f"no constant {name}")
    return text


def run(cmd, **kwargs):
    return subprocess.run(cmd, check=False, **kwargs)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--model", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--run", required=True, help="run name, for the report")
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--threads", default="2")
    parser.add_argument("--cflags", default="-O2 -mcx16")
    parser.add_argument("--rumur", default="rumur")
    parser.add_argument("--cc", default="cc")
    parser.add_argument("settings", nargs="*")
    args = parser.parse_args()

    source = configure(pathlib.Path(args.model).read_text(), args.settings)
    folder = pathlib.Path(args.build)
    folder.mkdir(parents=True, exist_ok=True)

    # Every bug must still apply, or it tests nothing.
    for name, _, edits in BUGS:
        for old, _ in edits:
            if source.count(old) != 1:
                sys.exit(f"{name}: anchor not found once in the model: {old!r}")

    failed = False
    for name, description, edits in BUGS:
        text = source
        for old, new in edits:
            text = text.replace(old, new)
        stem = folder / f"{args.run}_{name}"
        stem.with_suffix(".m").write_text(text)
        made = run([args.rumur, "--deadlock-detection", "off", "--threads", args.threads,
                    "--output", str(stem.with_suffix(".c")), str(stem.with_suffix(".m"))],
                   capture_output=True)
        if made.returncode == 0:
            made = run([args.cc, *args.cflags.split(), "-o", str(stem.with_suffix(".bin")),
                        str(stem.with_suffix(".c")), "-lpthread"], capture_output=True)
        if made.returncode != 0:
            print(f"{args.run} {name}: FAIL, not built - {description}")
            failed = True
            continue
        start = time.time()
        try:
            result = run([str(stem.with_suffix(".bin"))], capture_output=True, text=True,
                         errors="replace", timeout=args.timeout)
            log = result.stdout + result.stderr
            status = result.returncode
        except subprocess.TimeoutExpired:
            log, status = "", None
        seconds = round(time.time() - start)
        stem.with_suffix(".log").write_text(log)
        if status is None:
            verdict = f"FAIL, no verdict, timed out after {args.timeout} s"
            failed = True
        elif "No error found" in log and status == 0:
            verdict = "not caught"
        else:
            reason = re.search(r'invariant "([^"]*)" failed|Assertion failed: \S+: (.*)|'
                               r'liveness property "([^"]*)" violated|cover "([^"]*)" not hit', log)
            found = next((group for group in reason.groups() if group), None) if reason else None
            if reason and reason.group(4):
                # a cover of the scenario that the bug takes away proves nothing
                verdict = f"not caught by a check, cover \"{found}\" not reached"
            elif found:
                verdict = f"caught, {found}"
            else:
                verdict = f"caught, exit {status}, see log"
        print(f"{args.run} {name}: {verdict} ({seconds} s) - {description}", flush=True)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
