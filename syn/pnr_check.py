#!/usr/bin/env python3
"""Fingerprints of unit layouts, and the pass check of finished layouts."""

import argparse
import hashlib
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
# OpenSTA reports a slack of about 1e42 when nothing is timed
NO_PATH = 1e20
ROUTE_VIOLATIONS = re.compile(r"Number of violations\s*=\s*(\d+)")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec", re.M)
FINGERPRINT_KEYS = ("netlist", "sdc", "config")
FINGERPRINT_FILE = "fingerprint.txt"
CONFIG_FILE = "config.mk"
# Files of a routed unit that the report, the joined timing and the
# fingerprint read, and that make pnr keeps after the flow
KEPT_RESULTS = (
    "1_2_yosys.v",
    "1_2_yosys.sdc",
    CONFIG_FILE,
    FINGERPRINT_FILE,
    "6_final.odb",
    "6_final.sdc",
    "6_final.spef",
    "6_final.v",
    "unconstrained.txt",
)
ROUTED_RESULTS = ("6_final.odb", "6_final.sdc", "6_final.spef", "6_final.v")


# Fingerprints
# Yosys writes the source file and line of every object as an attribute, so
# an edit that only moves lines (a new constant in the package) would change
# the text. Attributes and comments are dropped, and what is left is the
# mapped netlist with its cell and net names.
def netlist_digest(path):
    text = path.read_text()
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    text = re.sub(r"\(\*.*?\*\)", "", text, flags=re.S)
    lines = (" ".join(line.split()) for line in text.splitlines())
    return hashlib.sha256("\n".join(line for line in lines if line).encode()).hexdigest()


# Comment lines of the SDC and the flow configuration are dropped, together
# with their backslash continuations, which Tcl and make both honour.
def script_digest(path):
    kept = []
    in_comment = False
    for line in path.read_text().splitlines():
        stripped = line.strip()
        if in_comment or stripped.startswith("#"):
            in_comment = stripped.endswith("\\")
            continue
        if stripped:
            kept.append(line.rstrip())
    return hashlib.sha256("\n".join(kept).encode()).hexdigest()


def fingerprint(netlist, sdc, config):
    return {
        "netlist": netlist_digest(netlist),
        "sdc": script_digest(sdc),
        "config": script_digest(config),
    }


def write_fingerprint(values, path=None):
    text = "".join(f"{key} {values[key]}\n" for key in FINGERPRINT_KEYS)
    if path is None:
        sys.stdout.write(text)
    else:
        path.write_text(text)


def read_fingerprint(path):
    values = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) != 2 or fields[0] not in FINGERPRINT_KEYS:
            raise ValueError(f"unparsed line in {path}: {line}")
        values[fields[0]] = fields[1]
    missing = [key for key in FINGERPRINT_KEYS if key not in values]
    if missing:
        raise ValueError(f"{path} lacks {' '.join(missing)}")
    return values


def unit_results(build, unit):
    return build / "results" / "asap7" / "uvl" / unit


def layout_fingerprint(build, unit):
    """Fingerprint of the synthesis, SDC and configuration a layout was made from."""
    results = unit_results(build, unit)
    return fingerprint(results / "1_2_yosys.v", results / "1_2_yosys.sdc", results / CONFIG_FILE)


def freshness(build, fresh, unit):
    """State of a unit's layout against the current sources, and the reason.

    current: routed, with a kept fingerprint equal to that of the sources.
    resume: not finished, started from the current sources.
    unknown: routed before fingerprints were kept.
    stale or missing: anything else.
    """
    results = unit_results(build, unit)
    fresh_file = fresh / f"{unit}.fingerprint"
    if not fresh_file.is_file():
        return "unknown", f"no fingerprint of the current sources ({fresh_file})"
    now = read_fingerprint(fresh_file)
    routed = all((results / name).is_file() for name in ROUTED_RESULTS)
    stamp_file = results / FINGERPRINT_FILE

    if stamp_file.is_file():
        kept = read_fingerprint(stamp_file)
        netlist = results / "1_2_yosys.v"
        if not netlist.is_file() or netlist_digest(netlist) != kept["netlist"]:
            return "stale", "kept fingerprint does not match the kept netlist"
        changed = [key for key in FINGERPRINT_KEYS if kept[key] != now[key]]
        if changed:
            return "stale", f"{' and '.join(changed)} changed since the layout"
        if not routed:
            return "stale", "fingerprint kept but routed results missing"
        return "current", "netlist, SDC and configuration as laid out"

    # No fingerprint: unfinished, or laid out before fingerprints were kept
    inputs = [results / name for name in ("1_2_yosys.v", "1_2_yosys.sdc", CONFIG_FILE)]
    if inputs[2].is_file():
        if all(path.is_file() for path in inputs) and layout_fingerprint(build, unit) == now:
            return "resume", "unfinished, started from the current sources"
        return "stale", "unfinished, started from other sources"
    if routed:
        known = {}
        if inputs[0].is_file():
            known["netlist"] = netlist_digest(inputs[0])
        if inputs[1].is_file():
            known["sdc"] = script_digest(inputs[1])
        parts = [
            f"{key} {'unknown' if key not in known else 'current' if known[key] == now[key] else 'changed'}"
            for key in FINGERPRINT_KEYS
        ]
        return "unknown", f"routed without a fingerprint ({', '.join(parts)})"
    if results.exists():
        return "stale", "unfinished"
    return "missing", "no layout"


# Pass check
def read_report(path):
    values = {}
    for line in path.read_text().splitlines():
        if not line.startswith("pnr_report "):
            continue
        fields = line.split()
        if len(fields) != 3:
            raise ValueError(f"unparsed line in {path}: {line}")
        # A report can stop on more than one error line, and every one is kept
        if fields[1] == "error" and "error" in values:
            values["error"] += f" {fields[2]}"
        else:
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


def check_unit(build, fresh, unit):
    misses = []
    state, reason = freshness(build, fresh, unit)
    values = {"state": state}
    if state != "current":
        misses.append(f"layout {state}: {reason}")

    logs = build / "logs" / "asap7" / "uvl" / unit
    report_log = logs / "pnr_report.log"
    route_log = logs / "5_2_route.log"
    for path in (report_log, route_log):
        if not path.is_file():
            return misses + [f"{path} is missing"], values
    final_odb = unit_results(build, unit) / "6_final.odb"
    if final_odb.is_file() and report_log.stat().st_mtime < final_odb.stat().st_mtime:
        misses.append(f"{report_log} is older than the layout")

    values.update(read_report(report_log))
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

    misses += check_crossings(values, unit in TCK_UNITS, unit in CLK_B_UNITS)

    values["minutes"] = flow_minutes(logs)
    values["drc"] = route_violations(route_log)
    if values["drc"] != 0:
        misses.append(f"{values['drc']} router DRC violations")
    return misses, values


# Clock crossings
# Every report gives these keys, with "none" where the design lacks one of
# the clocks. The TAP handshake is in uvl_access and the clk_b gate and toggle
# synchronizer in uvl_occ, so there "none" fails, as it does in the joined
# timing, which has both.
TCK_UNITS = ("uvl_access",)
CLK_B_UNITS = ("uvl_occ",)
TCK_KEYS = (
    "tck_to_clk_ws",
    "clk_to_tck_ws",
    "stale_arrival",
    "ack_arrival",
    "stale_ack_skew",
    "stale_latency",
    "ack_latency",
    "stale_setup",
    "ack_hold",
)
CLK_B_SLACKS = (
    "ab_setup_ws",
    "ab_hold_ws",
    "clk_b_gate_setup_ws",
    "clk_b_gate_hold_ws",
    "clk_b_toggle_hold_ws",
)
# Rounding of the report's one-decimal figures
ROUNDING = 0.15


def crossing_figures(values, keys, needed, misses):
    """Numbers of the given keys at each corner, None where the report says none."""
    figures = {}
    for corner in CORNERS:
        for key in keys:
            name = f"{key}_{corner}"
            text = values.get(name)
            if text is None:
                misses.append(f"{name} missing from the report")
            elif text == "none":
                if key in needed:
                    misses.append(f"{name} is none, but this design must have it")
                figures[name] = None
            else:
                try:
                    figures[name] = float(text)
                except ValueError:
                    misses.append(f"{name} unparsed: {text}")
    return figures


# Stale flag and acknowledge
# The stale flag clears one clk period before the acknowledge rises, and the
# tck side takes the two from separate synchronizers at the same edge, so the
# flag must reach its first stage before any edge that can take the new
# acknowledge. The SDC bounds each path alone, from its launching clock pin
# to the first stage's data pin, so the report also gives what the bound
# leaves out, and the margin taken from the period is:
#   the stale stage's setup time, which the flag needs before that edge;
#   the acknowledge stage's hold time (none when negative), since an
#   acknowledge that arrives up to that long after the edge can still be
#   taken;
#   the difference between the two paths' launch-minus-capture clock
#   latencies, whatever its sign. The report reads each launch latency as a
#   late arrival and each capture latency as an early one, as a setup check
#   would.
# Only a stale path later than the acknowledge breaks the order, but we bound
# the size of the difference, as the SDC bounds both directions alike.
def check_handshake(values, figures, misses):
    try:
        period = float(values["clk_period"])
    except (KeyError, ValueError):
        misses.append(f"clk_period missing or unparsed: {values.get('clk_period', 'missing')}")
        return
    for corner in CORNERS:
        stale = figures.get(f"stale_arrival_{corner}")
        ack = figures.get(f"ack_arrival_{corner}")
        skew = figures.get(f"stale_ack_skew_{corner}")
        parts = [
            figures.get(f"{key}_{corner}") for key in ("stale_latency", "ack_latency", "stale_setup", "ack_hold")
        ]
        if None in (stale, ack, skew) or None in parts:
            misses.append(f"stale and acknowledge figures incomplete at {corner}")
            continue
        if abs(skew - (stale - ack)) > 2 * ROUNDING:
            misses.append(f"stale_ack_skew_{corner} {skew} is not stale minus acknowledge arrival")
        stale_latency, ack_latency, stale_setup, ack_hold = parts
        margin = stale_setup + max(ack_hold, 0.0) + abs(stale_latency - ack_latency)
        limit = period - margin
        values[f"skew_limit_{corner}"] = f"{limit:.1f}"
        if abs(skew) >= limit:
            misses.append(
                f"stale and acknowledge paths differ by {skew} ps at {corner}, "
                f"limit {limit:.1f} ps (period {period} less margin {margin:.1f})"
            )


def check_crossings(values, needs_tck, needs_clk_b):
    misses = []
    tck = crossing_figures(values, TCK_KEYS, TCK_KEYS if needs_tck else (), misses)
    clk_b = crossing_figures(values, CLK_B_SLACKS, CLK_B_SLACKS if needs_clk_b else (), misses)

    # Figures and none together would come from a report that lost its way
    known = [value for value in tck.values() if value is not None]
    if known and None in tck.values():
        misses.append("tck crossing figures partly none")
    if known:
        for corner in CORNERS:
            for key in ("tck_to_clk_ws", "clk_to_tck_ws"):
                slack = tck.get(f"{key}_{corner}")
                if slack is not None and slack < 0:
                    misses.append(f"{key}_{corner} is {slack} ps")
                elif slack is not None and slack > NO_PATH:
                    misses.append(f"{key}_{corner}: no timed path")
        check_handshake(values, tck, misses)

    for name, slack in clk_b.items():
        if slack is not None and slack < 0:
            misses.append(f"{name} is {slack} ps")
        elif slack is not None and slack > NO_PATH:
            misses.append(f"{name}: no timed path")
    return misses


# The joined timing is only as current as the layouts it read, so it keeps
# their fingerprints and must match every unit's kept one.
def check_joined(build, units):
    joined = build / "joined"
    report_log = joined / "pnr_joined.log"
    read_file = joined / "units.txt"
    for path in (report_log, read_file):
        if not path.is_file():
            return [f"{path} is missing"], {}
    misses = []
    read = dict(line.split(maxsplit=1) for line in read_file.read_text().splitlines() if line.strip())
    for unit in units:
        stamp_file = unit_results(build, unit) / FINGERPRINT_FILE
        kept = stamp_file.read_text().replace("\n", " ").strip() if stamp_file.is_file() else "none"
        if unit not in read:
            misses.append(f"{unit} was not read")
        elif read[unit] == "none":
            misses.append(f"{unit} was read without a fingerprint")
        elif read[unit] != kept:
            misses.append(f"{unit} was laid out again after the joined timing")

    values = read_report(report_log)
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
    misses += check_crossings(values, True, True)
    return misses, values


# Layouts from before fingerprints were kept
# The netlist and SDC are checked against the current sources. The
# configuration cannot be, so the caller names the file the layout ran with.
def adopt(args):
    failed = False
    config_digest = script_digest(args.config)
    for unit in args.units:
        state, reason = freshness(args.build, args.fresh, unit)
        if state == "current":
            print(f"{unit}: current, left alone")
            continue
        if state != "unknown" or not (args.fresh / f"{unit}.fingerprint").is_file():
            print(f"{unit}: not adopted, {state}: {reason}")
            failed = True
            continue
        now = read_fingerprint(args.fresh / f"{unit}.fingerprint")
        results = unit_results(args.build, unit)
        known = {"config": config_digest}
        for key, name, digest in (("netlist", "1_2_yosys.v", netlist_digest), ("sdc", "1_2_yosys.sdc", script_digest)):
            if (results / name).is_file():
                known[key] = digest(results / name)
        changed = [key for key in FINGERPRINT_KEYS if known.get(key) != now[key]]
        if changed:
            print(f"{unit}: not adopted, {' and '.join(changed)} differ from the current sources")
            failed = True
            continue
        (results / CONFIG_FILE).write_text(args.config.read_text())
        write_fingerprint(layout_fingerprint(args.build, unit), results / FINGERPRINT_FILE)
        print(f"{unit}: adopted with {args.config}")
    return 1 if failed else 0


CROSSING_COLUMNS = (
    ("tck_clk", "tck_to_clk_ws"),
    ("clk_tck", "clk_to_tck_ws"),
    ("skew", "stale_ack_skew"),
    ("limit", "skew_limit"),
    ("ab_setup", "ab_setup_ws"),
    ("ab_hold", "ab_hold_ws"),
    ("gate_setup", "clk_b_gate_setup_ws"),
    ("gate_hold", "clk_b_gate_hold_ws"),
    ("toggle_hold", "clk_b_toggle_hold_ws"),
)


def crossing_row(name, values):
    figures = [str(values.get(f"{key}_{corner}", "-")) for corner in CORNERS for _, key in CROSSING_COLUMNS]
    return " ".join([name] + figures)


def check(args):
    failed = False
    crossing_rows = []
    header = "unit layout cells flops area_um2 setup_WC hold_WC setup_BC hold_BC drc unrouted minutes"
    print(header)
    for unit in args.units:
        try:
            misses, values = check_unit(args.build, args.fresh, unit)
        except (OSError, ValueError) as error:
            misses, values = [str(error)], {}
        row = [unit] + [
            str(values.get(key, "-"))
            for key in (
                "state",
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
        crossing_rows.append(crossing_row(unit, values))

    try:
        misses, values = check_joined(args.build, args.units)
    except (OSError, ValueError) as error:
        misses, values = [str(error)], {}
    row = ["joined", "-", "-", "-", "-"] + [
        str(values.get(f"{check}_ws_{corner}", "-")) for corner in CORNERS for check in ("setup", "hold")
    ]
    print(" ".join(row))
    for miss in misses:
        print(f"  FAIL joined: {miss}")
    failed = failed or bool(misses)
    crossing_rows.append(crossing_row("joined", values))

    # Clock crossings, ps
    # skew is the stale flag's arrival less the acknowledge's at their first
    # stages, and limit the clk period less the margin of check_handshake.
    print()
    print(" ".join(["unit"] + [f"{column}_{corner}" for corner in CORNERS for column, _ in CROSSING_COLUMNS]))
    for row in crossing_rows:
        print(row)
    print("pnr: FAIL" if failed else "pnr: PASS")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)

    command = commands.add_parser("fingerprint", help="fingerprint of a netlist, SDC and configuration")
    command.add_argument("netlist", type=Path)
    command.add_argument("sdc", type=Path)
    command.add_argument("config", type=Path)

    command = commands.add_parser("state", help="state of one unit's layout")
    command.add_argument("build", type=Path)
    command.add_argument("fresh", type=Path)
    command.add_argument("unit")

    command = commands.add_parser("kept", help="names of the result files a layout keeps")

    command = commands.add_parser("adopt", help="give routed units without one a fingerprint")
    command.add_argument("build", type=Path)
    command.add_argument("fresh", type=Path)
    command.add_argument("config", type=Path)
    command.add_argument("units", nargs="+")

    command = commands.add_parser("check", help="pass check of the layouts and the joined timing")
    command.add_argument("build", type=Path)
    command.add_argument("fresh", type=Path)
    command.add_argument("units", nargs="+")

    args = parser.parse_args()
    if args.command == "fingerprint":
        write_fingerprint(fingerprint(args.netlist, args.sdc, args.config))
        return 0
    if args.command == "state":
        state, reason = freshness(args.build, args.fresh, args.unit)
        print(f"{state} {reason}")
        return 0
    if args.command == "kept":
        print(" ".join(KEPT_RESULTS))
        return 0
    if args.command == "adopt":
        return adopt(args)
    return check(args)


if __name__ == "__main__":
    sys.exit(main())
