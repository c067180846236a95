#!/usr/bin/env python3
"""Merge the coverage data of the tests and report RTL lines, branches and cover points."""

import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

GOAL = 90.0


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tests", required=True, help="folder with each test's result and data")
    parser.add_argument("--out", required=True, help="folder for the merged data and annotation")
    parser.add_argument("--exclude", required=True, help="exclusion list")
    parser.add_argument("--plan", required=True, help="verification plan with the cover point table")
    parser.add_argument("names", nargs="+", help="tests to merge")
    return parser.parse_args()


def read_exclusions(path):
    """Return (file, first line, last line, reason) rows and any rows without a reason."""
    rows, bad = [], []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = re.match(r"(\S+):(\d+)(?:-(\d+))?\s+(.*)", text)
        if not match or not match.group(4).strip():
            bad.append(f"{path}:{number}: needs <file>:<line>[-<line>] and a reason")
            continue
        first = int(match.group(2))
        last = int(match.group(3) or first)
        rows.append((match.group(1), first, last, match.group(4).strip()))
    return rows, bad


def read_cover_points(path):
    """Return the cover point names of the plan's "Cover points" section."""
    text = Path(path).read_text()
    section = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n[-=~]+\n)", text, re.S | re.M)
    if not section:
        return []
    return list(dict.fromkeys(re.findall(r"``(cp_\w+)``", section.group(1))))


def read_points(path):
    """Yield (fields, count) for every point of a Verilator coverage file."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as data:
        for text in data:
            match = pattern.match(text.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\001")[1:]:
                key, _, value = item.partition("\002")
                fields[key] = value
            yield fields, int(match.group(2))


def main():
    args = parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    failures = []

    # Collect each test's data, which make test writes beside its log
    newest_source = max(p.stat().st_mtime for top in ("rtl", "dv") for p in Path(top).rglob("*")
                        if p.suffix in (".sv", ".svh", ".vlt", ".f"))
    files = []
    for name in args.names:
        data = Path(args.tests) / name / "coverage.dat"
        result_file = Path(args.tests) / f"{name}.result"
        result = result_file.read_text().split()[0] if result_file.exists() else "MISSING"
        if not data.exists():
            message = f"{name} ({result}) wrote no coverage data"
            print(f"coverage: {message}")
            if result == "PASS":
                failures.append(message)
            continue
        if data.stat().st_mtime < newest_source:
            failures.append(f"{name}: coverage data is older than the sources, run make test")
        files.append(str(data))
    print(f"coverage: merging the data of {len(files)} of {len(args.names)} tests")
    if not files:
        print("FAIL coverage: no coverage data")
        return 1
    merged = out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + files, check=True)

    # Join the points of every instance and parameter set by source position
    counts = {}
    for fields, count in read_points(merged):
        kind = fields.get("t")
        source = os.path.normpath(fields.get("f", ""))
        if kind in ("line", "branch") and source.startswith("rtl/"):
            key = (source, int(fields.get("l", 0)), fields.get("n"), kind, fields.get("o"))
        elif kind == "user" and fields.get("o", "").startswith("cp_"):
            key = ("user", 0, None, kind, fields["o"])
        else:
            continue
        counts[key] = counts.get(key, 0) + count

    # Set the excluded points apart
    exclusions, bad = read_exclusions(args.exclude)
    failures += bad
    used = [0] * len(exclusions)
    excluded = {}
    for key in counts:
        source, line, _, kind, _ = key
        if kind == "user":
            continue
        for index, (path, first, last, _) in enumerate(exclusions):
            if source == path and first <= line <= last:
                excluded[key] = index
                used[index] += 1
                break
    for index, row in enumerate(exclusions):
        if not used[index]:
            failures.append(f"exclusion {row[0]}:{row[1]}-{row[2]} matches no point")

    # Sum lines and branches per unit folder
    totals = defaultdict(lambda: [0, 0, 0, 0])
    uncovered = []
    for key, count in counts.items():
        source, line, _, kind, what = key
        if kind == "user" or key in excluded:
            continue
        unit = source.split("/")[1]
        column = 0 if kind == "line" else 2
        for name in (unit, "total"):
            totals[name][column + 1] += 1
            totals[name][column] += count > 0
        if count == 0:
            uncovered.append(f"{source}:{line} {kind} {what}")
    (out / "uncovered.txt").write_text("\n".join(sorted(uncovered)) + "\n")

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'unit':<8} {'lines':>20} {'branches':>20}")
    for name in sorted(totals, key=lambda unit: (unit == "total", unit)):
        line_hit, line_total, branch_hit, branch_total = totals[name]
        print(f"{name:<8} {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total):5.1f} %"
              f" {branch_hit:>6}/{branch_total:<6} {percent(branch_hit, branch_total):5.1f} %")
    line_hit, line_total, branch_hit, branch_total = totals["total"]
    print(f"excluded: {len(excluded)} points by {len(exclusions)} entries, uncovered points in {out}/uncovered.txt")
    if percent(line_hit, line_total) < GOAL:
        failures.append(f"line coverage {percent(line_hit, line_total):.1f} % is under {GOAL:.0f} %")
    if percent(branch_hit, branch_total) < GOAL:
        failures.append(f"branch coverage {percent(branch_hit, branch_total):.1f} % is under {GOAL:.0f} %")

    # Count each cover point of the plan
    points = read_cover_points(args.plan)
    if not points:
        failures.append(f"no cover points found in {args.plan}")
    print("cover points:")
    for name in points:
        key = ("user", 0, None, "user", name)
        if key not in counts:
            print(f"  {'absent':>8}  {name}")
            failures.append(f"cover point {name} is in no build")
        else:
            print(f"  {counts[key]:>8}  {name}")
            if counts[key] == 0:
                failures.append(f"cover point {name} was never hit")

    # Annotate the sources for reading the misses
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), str(merged)],
                   check=False, stdout=subprocess.DEVNULL)

    for failure in failures:
        print(f"coverage: {failure}")
    print("FAIL coverage" if failures else "PASS coverage")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
