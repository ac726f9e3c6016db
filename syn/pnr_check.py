#!/usr/bin/env python3
"""Read the finished layout's reports and print one summary; exit 1 if it fails, 2 if a report is unreadable."""

import argparse
import glob
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def read_json(path):
    if not os.path.isfile(path):
        raise ReportError(f"{path} was not written")
    with open(path) as handle:
        try:
            return json.load(handle)
        except ValueError as error:
            raise ReportError(f"{path}: {error}") from error


def metric(values, key, path):
    if key not in values:
        raise ReportError(f"{path}: no {key}")
    return values[key]


def read_signoff(path):
    """Slack and worst path per corner and check, routed nets and unconstrained items (pnr/signoff.tcl)."""
    if not os.path.isfile(path):
        raise ReportError(f"{path} was not written")
    slack = {}
    paths = {}
    nets = None
    unchecked = {}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            try:
                if words[0] == "slack" and len(words) == 4 and words[1] in CORNERS:
                    slack[words[1]] = (float(words[2]), float(words[3]))
                elif words[0] == "path" and len(words) == 5 and words[1] in CORNERS and words[2] in CHECKS:
                    paths[(words[1], words[2])] = (words[3], words[4])
                elif words[0] == "nets" and len(words) == 3:
                    nets = (int(words[1]), int(words[2]))
                elif words[0] == "unchecked" and len(words) == 3:
                    unchecked[words[1]] = int(words[2])
                else:
                    raise ReportError(f"{path}: unparsed line: {line.strip()}")
            except ValueError as error:
                raise ReportError(f"{path}: unparsed line: {line.strip()}") from error
    missing = [c for c in CORNERS if c not in slack]
    missing += [f"{c} {k} path" for c in CORNERS for k in CHECKS if (c, k) not in paths]
    missing += [f"timed {c} {k} path" for (c, k), ends in paths.items() if "none" in ends]
    missing += [f"finite {c} slack" for c, values in slack.items() if max(abs(v) for v in values) >= 1e29]
    if nets is None:
        missing.append("net count")
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return slack, paths, nets, unchecked


def count_drc(path):
    """Violations left by the router; each begins with a 'violation type' line."""
    if not os.path.isfile(path):
        raise ReportError(f"{path} was not written")
    with open(path) as handle:
        return sum(1 for line in handle if re.match(r"\s*violation type:", line))


def read_wiring(path):
    """Wiring faults after detailed route, as written by the route hook."""
    if not os.path.isfile(path):
        raise ReportError(f"{path} was not written")
    with open(path) as handle:
        words = handle.read().split()
    if len(words) != 2 or words[0] != "wiring_faults" or not words[1].isdigit():
        raise ReportError(f"{path}: unparsed: {' '.join(words)}")
    return int(words[1])


def read_resources(logs):
    """Sum of the steps' elapsed times and the largest peak memory, from the flow's own step logs."""
    seconds = 0.0
    peak_kb = 0
    steps = 0
    for path in sorted(glob.glob(os.path.join(logs, "*.log"))):
        with open(path, errors="replace") as handle:
            for line in handle:
                found = re.search(r"Elapsed time: ([\d:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB", line)
                if not found:
                    continue
                parts = [float(p) for p in found.group(1).split(":")]
                while len(parts) < 3:
                    parts.insert(0, 0.0)
                seconds += parts[0] * 3600 + parts[1] * 60 + parts[2]
                peak_kb = max(peak_kb, int(found.group(2)))
                steps += 1
    if steps == 0:
        raise ReportError(f"{logs}: no step with its elapsed time and peak memory")
    return seconds, peak_kb


def check(work, design, platform="asap7", variant="base"):
    reports = os.path.join(work, "reports", platform, design, variant)
    logs = os.path.join(work, "logs", platform, design, variant)
    slack, paths, (signal_nets, unrouted), unchecked = read_signoff(os.path.join(reports, "6_signoff.txt"))
    wiring = read_wiring(os.path.join(reports, "5_route_wiring.txt"))
    drc_report = count_drc(os.path.join(reports, "5_route_drc.rpt"))
    route_path = os.path.join(logs, "5_2_route.json")
    drc_metric = int(metric(read_json(route_path), "detailedroute__route__drc_errors", route_path))
    final_path = os.path.join(logs, "6_report.json")
    final = read_json(final_path)
    seconds, peak_kb = read_resources(logs)

    values = {
        "macros": metric(final, "finish__design__instance__count__macros", final_path),
        "placed": metric(final, "finish__design__instance__count__stdcell", final_path),
        "area": metric(final, "finish__design__instance__area", final_path),
        "die": metric(final, "finish__design__die__area", final_path),
        "slack": slack,
        "paths": paths,
        "drc": max(drc_report, drc_metric),
        "nets": signal_nets,
        "unrouted": unrouted,
        "wiring": wiring,
        "unchecked": sum(unchecked.values()),
        "flow_minutes": seconds / 60,
        "peak_gb": peak_kb / 1024 / 1024,
    }
    reasons = []
    for corner in CORNERS:
        for check_name, value in zip(CHECKS, slack[corner]):
            if value < 0:
                reasons.append(f"{check_name} {corner}")
    if values["drc"]:
        reasons.append("DRC")
    if unrouted:
        reasons.append("unrouted nets")
    if wiring:
        reasons.append("wiring faults")
    if values["unchecked"]:
        reasons.append("unconstrained " + ", ".join(k for k, v in unchecked.items() if v))
    values["reasons"] = reasons
    return values


def summary(design, values):
    lines = [f"{design}: {'pass' if not values['reasons'] else 'FAIL: ' + ', '.join(values['reasons'])}"]
    for corner in CORNERS:
        for check_name, value in zip(CHECKS, values["slack"][corner]):
            start, end = values["paths"][(corner, check_name)]
            lines.append(f"  {corner} {check_name:<5} {value:>9.1f} ps  {start} -> {end}")
    lines.append(
        f"  router DRC {values['drc']}, unrouted nets {values['unrouted']} of {values['nets']}, "
        f"wiring faults {values['wiring']}, unconstrained {values['unchecked']}"
    )
    lines.append(
        f"  {values['placed']} placed cells, {values['macros']} macros, {values['area']:.0f} um2 in a "
        f"{values['die']:.0f} um2 die"
    )
    lines.append(f"  flow steps {values['flow_minutes']:.1f} min, peak memory {values['peak_gb']:.1f} GB")
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", help="the flow's WORK_HOME")
    parser.add_argument("--design", required=True)
    args = parser.parse_args()
    try:
        values = check(args.work, args.design)
    except (ReportError, OSError) as error:
        print(f"{args.design}: FAIL: {error}", file=sys.stderr)
        return 2
    print(summary(args.design, values))
    return 1 if values["reasons"] else 0


if __name__ == "__main__":
    sys.exit(main())
