#!/usr/bin/env python3
"""Merge the coverage counts that make test left and report them per file."""

import argparse
import glob
import os
import re
import subprocess
import sys


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--units", default="")
    parser.add_argument("--tops", default="")
    parser.add_argument("--shipped", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--covers", required=True, help="glob of the cover checker sources")
    parser.add_argument("--minimum", type=float, required=True)
    parser.add_argument("--tool", default="verilator_coverage")
    return parser.parse_args()


# Files of each test
def count_files(args, failures):
    files = []
    for unit in args.units.split():
        path = os.path.join(args.build, "unit", unit, "coverage.dat")
        if os.path.isfile(path):
            files.append(path)
        else:
            failures.append(f"no coverage counts from unit/{unit}")
    for test in args.tops.split():
        found = sorted(glob.glob(os.path.join(args.build, "top", test, "coverage_*.dat")))
        if found:
            files.extend(found)
        else:
            failures.append(f"no coverage counts from top/{test}")
    return files


def cover_hits_by_test(args, files):
    hits = {}
    for path in files:
        test = os.path.relpath(os.path.dirname(path), args.build)
        with open(path, errors="replace") as handle:
            for line in handle:
                if "\x02user\x01" not in line:
                    continue
                match = POINT.match(line)
                if not match or int(match.group(2)) == 0:
                    continue
                items = match.group(1).split("\x01")[1:]
                fields = dict(item.partition("\x02")[::2] for item in items)
                module = os.path.splitext(os.path.basename(fields.get("f", "")))[0]
                hits.setdefault(f"{module}.{fields.get('o', '')}", set()).add(test)
    return hits


def merge(args, files, out_dir):
    merged = os.path.join(out_dir, "merged.dat")
    info = os.path.join(out_dir, "coverage.info")
    list_file = os.path.join(out_dir, "inputs.txt")
    with open(list_file, "w") as handle:
        handle.write("\n".join(files) + "\n")
    # The tool takes its inputs on the command line, so large sets go in batches
    batch = 400
    partials = []
    for start in range(0, len(files), batch):
        partial = os.path.join(out_dir, f"partial_{start // batch}.dat")
        subprocess.run([args.tool, "--write", partial] + files[start:start + batch],
                       check=True, stdout=subprocess.DEVNULL)
        partials.append(partial)
    subprocess.run([args.tool, "--write", merged, "--write-info", info] + partials, check=True,
                   stdout=subprocess.DEVNULL)
    for partial in partials:
        os.remove(partial)
    return merged


# Points of the merged file, folded over instances and tests
POINT = re.compile(r"^C '(.*)' (\d+)\s*$")


def read_points(path, root):
    points = {}
    with open(path, errors="replace") as handle:
        for line in handle:
            match = POINT.match(line)
            if not match:
                if line.startswith("#") or not line.strip():
                    continue
                raise SystemExit(f"coverage: unparsed line in {path}: {line.strip()}")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            source = fields.get("f", "")
            if os.path.isabs(source):
                source = os.path.relpath(source, root)
            source = os.path.normpath(source)
            key = (source, int(fields.get("l", 0)), fields.get("n", ""), fields.get("t", ""),
                   fields.get("o", ""))
            entry = points.setdefault(key, {"count": 0, "scopes": set()})
            entry["count"] += int(match.group(2))
            entry["scopes"].add(fields.get("h", ""))
    return points


def shipped_files(args):
    files = []
    with open(os.path.join(args.root, args.shipped)) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if line and not line.startswith("-") and not line.startswith("+"):
                files.append(os.path.normpath(line))
    return files


# Exclusions, one per line: FILE "TEXT" ["END"] # REASON
EXCLUSION = re.compile(r'^(\S+)\s+"([^"]+)"(?:\s+"([^"]+)")?\s+#\s*(\S.*)$')


def read_exclusions(args, failures):
    excluded = {}
    with open(os.path.join(args.root, args.exclusions)) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            match = EXCLUSION.match(line.rstrip("\n"))
            if not match:
                failures.append(f"{args.exclusions}:{number}: not FILE \"TEXT\" # REASON")
                continue
            source, text, end_text, _ = match.groups()
            try:
                with open(os.path.join(args.root, source)) as rtl:
                    lines = rtl.readlines()
            except OSError:
                failures.append(f"{args.exclusions}:{number}: no file {source}")
                continue
            hits = [n for n, rtl_line in enumerate(lines, 1) if text in rtl_line]
            if len(hits) != 1:
                failures.append(f"{args.exclusions}:{number}: \"{text}\" matches {len(hits)} "
                                f"lines of {source}, not one")
                continue
            last = hits[0]
            if end_text:
                ends = [n for n in range(hits[0], len(lines) + 1) if end_text in lines[n - 1]]
                if not ends:
                    failures.append(f"{args.exclusions}:{number}: no \"{end_text}\" after line "
                                    f"{hits[0]} of {source}")
                    continue
                last = ends[0]
            for line in range(hits[0], last + 1):
                excluded[(os.path.normpath(source), line)] = number
    return excluded


def main():
    args = parse_args()
    failures = []
    out_dir = os.path.join(args.build, "coverage")
    os.makedirs(out_dir, exist_ok=True)

    files = count_files(args, failures)
    if not files:
        print("coverage: no counts found, run make test first")
        return 1
    merged = merge(args, files, out_dir)
    points = read_points(merged, args.root)
    shipped = shipped_files(args)
    excluded = read_exclusions(args, failures)

    # Line and branch figures of the shipped files
    rows = []
    uncovered = []
    used_exclusions = set()
    totals = {"line": [0, 0], "branch": [0, 0]}
    for source in shipped:
        figures = {"line": [0, 0], "branch": [0, 0]}
        for (path, line, column, kind, label), entry in sorted(points.items()):
            if path != source or kind not in figures:
                continue
            if (path, line) in excluded:
                used_exclusions.add(excluded[(path, line)])
                continue
            figures[kind][1] += 1
            if entry["count"] > 0:
                figures[kind][0] += 1
            else:
                uncovered.append(f"{path}:{line} {kind} {label}")
        for kind in figures:
            totals[kind][0] += figures[kind][0]
            totals[kind][1] += figures[kind][1]
        rows.append((source, figures))
    for number in sorted(set(excluded.values()) - used_exclusions):
        failures.append(f"{args.exclusions}:{number}: excludes no point")

    def percent(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else None

    def cell(pair):
        value = percent(pair)
        return f"{'-':>7} {pair[0]:5d}/{pair[1]:<5d}" if value is None else \
            f"{value:6.1f}% {pair[0]:5d}/{pair[1]:<5d}"

    report = [f"{'File':34} {'Lines':>19} {'Branches':>19}"]
    for source, figures in rows:
        report.append(f"{source:34} {cell(figures['line'])} {cell(figures['branch'])}")
    report.append(f"{'Total':34} {cell(totals['line'])} {cell(totals['branch'])}")
    report.append(f"{len(files)} count files, {len(set(excluded.values()))} exclusions")

    # Cover properties
    labels = {}
    for path in sorted(glob.glob(os.path.join(args.root, args.covers))):
        with open(path) as handle:
            for name in re.findall(r"^\s*(\w+)\s*:\s*cover\b", handle.read(), re.M):
                labels[(os.path.relpath(path, args.root), name)] = 0
    for (path, line, column, kind, label), entry in points.items():
        if kind == "user":
            labels[(path, label)] = labels.get((path, label), 0) + entry["count"]
    if not labels:
        failures.append("no cover properties found")
    hit = sum(1 for count in labels.values() if count > 0)
    report.append(f"cover properties: {hit} of {len(labels)} hit")
    for (path, label), count in sorted(labels.items()):
        module = os.path.splitext(os.path.basename(path))[0]
        if count == 0:
            failures.append(f"cover point not hit: {module}.{label}")

    for kind in ("line", "branch"):
        value = percent(totals[kind])
        if value is None or value < args.minimum:
            shown = "none" if value is None else f"{value:.1f}%"
            failures.append(f"{kind} coverage {shown} is below {args.minimum:g}%")

    with open(os.path.join(out_dir, "report.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")
    with open(os.path.join(out_dir, "uncovered.txt"), "w") as handle:
        handle.write("\n".join(uncovered) + "\n")
    by_test = cover_hits_by_test(args, files)
    with open(os.path.join(out_dir, "covers.txt"), "w") as handle:
        for (path, label), count in sorted(labels.items()):
            name = f"{os.path.splitext(os.path.basename(path))[0]}.{label}"
            tests = " ".join(sorted(by_test.get(name, [])))
            handle.write(f"{name} {count} {tests}\n")
    print("\n".join(report))
    for failure in failures:
        print(f"FAILED: {failure}")
    print(f"coverage: {'fail' if failures else 'pass'} (details in {out_dir})")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
