#!/usr/bin/env python3
"""Merge the coverage data of the tests and report RTL lines, branches and cover points."""

import argparse
import os
import re
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

GOAL = 90.0


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tests", required=True, help="folder with each test's result and data")
    parser.add_argument("--out", required=True, help="folder for the merged data and annotation")
    parser.add_argument("--exclude", required=True, help="exclusion and missed cover point list")
    parser.add_argument("--plan", required=True, help="verification plan with the cover point table")
    parser.add_argument("--known-fail", help="list of tests that fail for a known reason")
    parser.add_argument("--started", type=float, help="start of the step, seconds since the epoch")
    parser.add_argument("names", nargs="+", help="tests to merge")
    return parser.parse_args()


def read_exclusions(path):
    """Return the line ranges and the listed cover points of the exclusion file.

    A range row is <file>:<line>[-<line>] <reason>, a function row is
    <file>:function <name> <reason> and stands for the lines of that function,
    and a cover point row is <cp_name> <reason>. Rows without a reason, and
    function rows whose function is not found, are returned as errors.
    """
    ranges, listed, bad = [], {}, []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        function = re.match(r"(\S+):function\s+(\w+)(?:\s+(.*))?$", text)
        if function:
            source, name, reason = function.group(1), function.group(2), (function.group(3) or "").strip()
            span = function_lines(source, name)
            if not reason:
                bad.append(f"{path}:{number}: function {name} is listed without a reason")
            elif span is None:
                bad.append(f"{path}:{number}: function {name} is not in {source}")
            elif not only_constant_calls(source, name, span):
                bad.append(f"{path}:{number}: function {name} of {source} is called outside a "
                           "parameter's value, so it can run in simulation")
            else:
                ranges.append((source, span[0], span[1], reason, name))
            continue
        point = re.match(r"(cp_\w+)(?:\s+(.*))?$", text)
        if point:
            if not (point.group(2) or "").strip():
                bad.append(f"{path}:{number}: cover point {point.group(1)} is listed without a reason")
            else:
                listed[point.group(1)] = point.group(2).strip()
            continue
        match = re.match(r"(\S+):(\d+)(?:-(\d+))?\s+(.*)", text)
        if not match or not match.group(4).strip():
            bad.append(f"{path}:{number}: needs <file>:<line>[-<line>] and a reason")
            continue
        first = int(match.group(2))
        last = int(match.group(3) or first)
        ranges.append((match.group(1), first, last, match.group(4).strip(), None))
    return ranges, listed, bad


def only_constant_calls(source, name, span):
    """Check that every call of a function outside its own body sets a parameter."""
    lines = Path(source).read_text().splitlines()
    calls = 0
    for number, text in enumerate(lines, 1):
        if span[0] <= number <= span[1] or not re.search(rf"\b{name}\s*\(", text.split("//")[0]):
            continue
        calls += 1
        start = number
        while start > 1 and not re.search(r"(;|\bbegin|\bend\w*)\s*(//.*)?$", lines[start - 2]):
            start -= 1
        while not lines[start - 1].split("//")[0].strip():
            start += 1
        if not re.match(r"\s*(localparam|parameter)\b", lines[start - 1]):
            return False
    return calls > 0


def function_lines(source, name):
    """Return the first and last line of a function of a source file, or None."""
    try:
        lines = Path(source).read_text().splitlines()
    except OSError:
        return None
    start = None
    for number, text in enumerate(lines, 1):
        code = text.split("//")[0]
        if start is None and re.search(rf"\bfunction\b.*\b{name}\s*\(", code):
            start = number
        elif start is not None and re.search(r"\bendfunction\b", code):
            return start, number
    return None


def read_known_fail(path):
    """Return the names of the known failing tests."""
    if not path or not Path(path).exists():
        return set()
    names = set()
    for text in Path(path).read_text().splitlines():
        if text.strip() and not text.startswith("#"):
            names.add(text.split()[0])
    return names


def read_cover_points(path):
    """Return the cover point names of the plan's "Coverage" section."""
    text = Path(path).read_text()
    section = re.search(r"^Coverage\n-+\n(.*?)(?=^\S[^\n]*\n-+\n)", text, re.S | re.M)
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


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    args = parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    failures = []
    known_fail = read_known_fail(args.known_fail)

    # Collect the data of every passing test, which make test writes beside its log.
    # Data is stale when the RTL, the checkers or the coverage settings changed
    # after it was written. A testbench change alone rebuilds its own tests
    # under make test but leaves the points of the other builds valid.
    sources = [p for p in Path("rtl").rglob("*") if p.suffix in (".sv", ".svh", ".f")]
    sources += list(Path("dv/chk").glob("*.sv")) + [Path("dv/bnc_chk.f"), Path("dv/coverage.vlt")]
    newest_source = max(p.stat().st_mtime for p in sources)
    files = []
    not_passed = []
    for name in args.names:
        data = Path(args.tests) / name / "coverage.dat"
        result_file = Path(args.tests) / f"{name}.result"
        result = result_file.read_text().split()[0] if result_file.exists() else "MISSING"
        if result != "PASS":
            not_passed.append(name)
            if name in known_fail:
                print(f"coverage: {name} ({result}) is a known failing test, its data is left out")
            else:
                failures.append(f"{name} did not pass ({result}), its data is left out")
            continue
        if not data.exists():
            failures.append(f"{name} passed but wrote no coverage data")
            continue
        if data.stat().st_mtime < newest_source:
            failures.append(f"{name}: coverage data is older than the RTL or the checkers")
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

    # Set the unreached points of each exclusion apart. A line can hold
    # several points, so a reached point in an excluded range still counts.
    exclusions, listed, bad = read_exclusions(args.exclude)
    failures += bad
    matched = [0] * len(exclusions)
    excluded = {}
    for key, count in counts.items():
        source, line, _, kind, _ = key
        if kind == "user":
            continue
        for index, (path, first, last, _, function) in enumerate(exclusions):
            if source == path and first <= line <= last:
                matched[index] += 1
                if count == 0:
                    excluded[key] = index
                elif function:
                    failures.append(f"exclusion {path}:function {function}: line {line} was reached, "
                                    "so the function runs in simulation and is not excluded")
                break
    for index, row in enumerate(exclusions):
        where = f"{row[0]}:function {row[4]}" if row[4] else f"{row[0]}:{row[1]}-{row[2]}"
        if not matched[index]:
            failures.append(f"exclusion {where} matches no point")
        elif index not in excluded.values():
            failures.append(f"exclusion {where} matches only points that were reached")

    # Sum lines and branches per unit folder
    totals = defaultdict(lambda: [0, 0, 0, 0])
    uncovered = []
    for key, count in counts.items():
        source, line, _, kind, what = key
        if kind == "user" or key in excluded:
            continue
        unit = source.split("/")[1]
        column = 0 if kind == "line" else 2
        for name in (unit, "block"):
            totals[name][column + 1] += 1
            totals[name][column] += count > 0
        if count == 0:
            uncovered.append(f"{source}:{line} {kind} {what}")
    (out / "uncovered.txt").write_text("\n".join(sorted(uncovered)) + "\n")

    # Print the unit table
    table = [f"{'unit':<8} {'lines':>21} {'branches':>21}"]
    for name in sorted(totals, key=lambda unit: (unit == "block", unit)):
        line_hit, line_total, branch_hit, branch_total = totals[name]
        line_text = f"{percent(line_hit, line_total):5.1f} %" if line_total else "    - "
        branch_text = f"{percent(branch_hit, branch_total):5.1f} %" if branch_total else "    - "
        table.append(f"{name:<8} {line_hit:>6} of {line_total:<6} {line_text}"
                     f" {branch_hit:>6} of {branch_total:<6} {branch_text}")
    print("\n".join(table))
    (out / "units.txt").write_text("\n".join(table) + "\n")
    line_hit, line_total, branch_hit, branch_total = totals["block"]
    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    print(f"coverage: excluded {len(excluded)} of the points never reached, by {len(exclusions)} rows, "
          f"the others are in {out}/uncovered.txt")
    if line_percent < GOAL:
        failures.append(f"line coverage {line_percent:.1f} % is under {GOAL:.0f} %")
    if branch_percent < GOAL:
        failures.append(f"branch coverage {branch_percent:.1f} % is under {GOAL:.0f} %")

    # Count each cover point of the plan, and print only the missed ones
    points = read_cover_points(args.plan)
    if not points:
        failures.append(f"no cover points found in {args.plan}")
    for name in listed:
        if name not in points:
            failures.append(f"listed cover point {name} is not in the plan")
    rows = []
    hit = missed_listed = missed = 0
    for name in points:
        key = ("user", 0, None, "user", name)
        count = counts.get(key)
        if count:
            hit += 1
            status = "hit"
            if name in listed:
                failures.append(f"cover point {name} is listed as missed but was hit {count} times")
        elif name in listed:
            missed_listed += 1
            status = "listed"
            print(f"coverage: cover point {name} missed, listed: {listed[name]}")
        else:
            missed += 1
            status = "missed" if count == 0 else "absent"
            failures.append(f"cover point {name} was never hit" if count == 0
                            else f"cover point {name} is in no build that ran")
        rows.append(f"{count if count is not None else '-':>8}  {status:<6}  {name}")
    (out / "cover_points.txt").write_text("\n".join(rows) + "\n")

    # Annotate the sources for reading the misses
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), str(merged)],
                   check=False, stdout=subprocess.DEVNULL)

    for failure in failures:
        print(f"coverage: {failure}")
    took = f", {time.time() - args.started:.0f} s" if args.started else ""
    summary = (f"lines {line_percent:.1f} % ({line_hit} of {line_total}), "
               f"branches {branch_percent:.1f} % ({branch_hit} of {branch_total}), "
               f"cover points {hit} hit, {missed_listed} listed, {missed} missed, "
               f"{len(files)} tests{took}")
    print(f"{'FAIL' if failures else 'PASS'} coverage: {summary}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
