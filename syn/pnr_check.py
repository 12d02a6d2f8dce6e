#!/usr/bin/env python3
"""Pass check of finished layouts: routing, router DRC and per-corner timing."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
# OpenSTA reports a slack of about 1e42 when nothing is timed
NO_PATH = 1e20
ROUTE_VIOLATIONS = re.compile(r"Number of violations\s*=\s*(\d+)")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec", re.M)


def read_report(path):
    values = {}
    for line in path.read_text().splitlines():
        if not line.startswith("pnr_report "):
            continue
        fields = line.split()
        if len(fields) != 3:
            raise ValueError(f"unparsed line in {path}: {line}")
        values[fields[1]] = fields[2]
    return values


def route_violations(path):
    counts = ROUTE_VIOLATIONS.findall(path.read_text())
    if not counts:
        raise ValueError(f"no violation count in {path}")
    return int(counts[-1])


def flow_minutes(logs):
    seconds = 0.0
    for log in sorted(logs.glob("[0-9]_*.log")):
        for hours, minutes, secs in ELAPSED.findall(log.read_text()):
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
    return round(seconds / 60)


def check_unit(build, unit):
    misses = []
    logs = build / "logs" / "asap7" / "uvl" / unit
    report_log = logs / "pnr_report.log"
    route_log = logs / "5_2_route.log"
    for path in (report_log, route_log):
        if not path.is_file():
            return [f"{path} is missing"], {}

    values = read_report(report_log)
    if "error" in values:
        misses.append(f"report error {values['error']}")

    def number(key):
        if key not in values:
            misses.append(f"{key} missing from {report_log}")
            return None
        return float(values[key])

    unrouted = number("unrouted_nets")
    if unrouted is not None and unrouted != 0:
        misses.append(f"{int(unrouted)} unrouted nets")
    unconstrained = number("unconstrained_endpoints")
    if unconstrained is not None and unconstrained != 0:
        misses.append(f"{int(unconstrained)} unconstrained endpoints")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack = number(f"{check}_ws_{corner}")
            if slack is not None and slack < 0:
                misses.append(f"{check} slack {slack} ps at {corner}")
            elif slack is not None and slack > NO_PATH:
                misses.append(f"no timed {check} path at {corner}")
    for key in ("cells", "sequential", "design_area_um2"):
        number(key)

    values["minutes"] = flow_minutes(logs)
    values["drc"] = route_violations(route_log)
    if values["drc"] != 0:
        misses.append(f"{values['drc']} router DRC violations")
    return misses, values


def check_joined(build):
    report_log = build / "joined" / "pnr_joined.log"
    if not report_log.is_file():
        return [f"{report_log} is missing"], {}
    values = read_report(report_log)
    misses = []
    if "error" in values:
        misses.append(f"report error {values['error']}")
    for key in [f"{check}_ws_{corner}" for corner in CORNERS for check in ("setup", "hold")]:
        if key not in values:
            misses.append(f"{key} missing from {report_log}")
        elif float(values[key]) < 0:
            misses.append(f"{key} is {values[key]} ps")
        elif float(values[key]) > NO_PATH:
            misses.append(f"{key}: no timed path")
    if values.get("unconstrained_endpoints", "missing") != "0":
        misses.append(f"unconstrained endpoints: {values.get('unconstrained_endpoints', 'missing')}")
    return misses, values


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", type=Path)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    failed = False
    header = "unit cells flops area_um2 setup_WC hold_WC setup_BC hold_BC drc unrouted minutes"
    print(header)
    for unit in args.units:
        try:
            misses, values = check_unit(args.build, unit)
        except (OSError, ValueError) as error:
            misses, values = [str(error)], {}
        row = [unit] + [
            str(values.get(key, "-"))
            for key in (
                "cells",
                "sequential",
                "design_area_um2",
                "setup_ws_WC",
                "hold_ws_WC",
                "setup_ws_BC",
                "hold_ws_BC",
                "drc",
                "unrouted_nets",
                "minutes",
            )
        ]
        print(" ".join(row))
        for miss in misses:
            print(f"  FAIL {unit}: {miss}")
        failed = failed or bool(misses)

    try:
        misses, values = check_joined(args.build)
    except (OSError, ValueError) as error:
        misses, values = [str(error)], {}
    row = ["joined", "-", "-", "-"] + [
        str(values.get(f"{check}_ws_{corner}", "-")) for corner in CORNERS for check in ("setup", "hold")
    ]
    print(" ".join(row))
    for miss in misses:
        print(f"  FAIL joined: {miss}")
    failed = failed or bool(misses)
    print("pnr: FAIL" if failed else "pnr: PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
