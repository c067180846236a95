#!/usr/bin/env python3
"""Draw and run one-line RTL mutants.

Each mutant is a deliberate test bug. It is applied only to a copy of the
tree under build/mutants/<id>/ and never to the sources.

  mutants.py draw [--count 30] [--add]   add rows to dv/mutants.tsv
  mutants.py run [--jobs N] [id ...]     run the rows marked due
"""

import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = Path("dv/mutants.tsv")
KNOWN_SURVIVORS = Path("dv/known_survivors.txt")
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "due", "waiver"]
TITLE = "# Deliberate test bugs, one RTL line each, applied only to copies under build/mutants/"
SEED_TEXT = "barrage-nc mutants"
SKIPPED_DIRS = {"pkg", "if", "common", "top"}
MAX_WAIVED = 2

# A line is control when it sits in an always_ff or always_comb block and is
# an if condition, a case item, or assigns a name that holds one of these words
CONTROL_NAME = re.compile(
    r"(state|valid|ready|enable|_en\b|grant|request|busy|full|empty|count|pointer|ptr|stall|select|pending|credit|accept|"
    r"push|pop|load)",
    re.IGNORECASE)
CASE_ITEM = re.compile(r"^\s*(default|[\w'.:{}, ]+?)\s*:\s*(begin\b|\w)")
ASSIGNED = re.compile(r"^\s*([\w.\[\]:+ ]+?)\s*(<=|=)(?!=)")
DECLARATION = re.compile(
    r"^\s*(module|endmodule|import|localparam|parameter|logic|wire|reg|bit|int|input|output|inout|typedef|genvar|"
    r"function|endfunction|task|endtask|package|endpackage|interface|endinterface|modport|`)")
BOOKKEEPING = re.compile(r"^\s*(begin|end|else|endcase|end\s+else|\)|\);|\(|always_ff|always_comb|for\b|assert|cover)")


def balanced_condition(text, start):
    """Return the end index of the parenthesis opened at text[start]."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def invert_if(text):
    match = re.search(r"\bif\s*\(", text)
    if not match:
        return None
    open_index = match.end() - 1
    close_index = balanced_condition(text, open_index)
    if close_index < 0:
        return None
    condition = text[open_index + 1:close_index]
    return text[:open_index + 1] + "!(" + condition + ")" + text[close_index:]


def substitute(pattern, replacement):
    def apply(text):
        new, count = re.subn(pattern, replacement, text, count=1)
        return new if count else None
    return apply


# Fixed operator list, tried in this order
OPERATORS = [
    ("eq_to_ne", substitute(r"(?<![=!<>])==(?!=)", "!=")),
    ("ne_to_eq", substitute(r"!=(?!=)", "==")),
    ("and_to_or", substitute(r"&&", "||")),
    ("or_to_and", substitute(r"\|\|", "&&")),
    ("bitand_to_bitor", substitute(r"(?<=[\w)\]]) & (?=[\w(!~])", " | ")),
    ("bitor_to_bitand", substitute(r"(?<=[\w)\]]) \| (?=[\w(!~])", " & ")),
    ("add_to_sub", substitute(r"(?<=[\w)\]]) \+ (?=[\w(])", " - ")),
    ("sub_to_add", substitute(r"(?<=[\w)\]]) - (?=[\w(])", " + ")),
    ("invert_condition", invert_if),
    ("one_to_zero", substitute(r"1'b1", "1'b0")),
    ("zero_to_one", substitute(r"1'b0", "1'b1")),
    ("drop_term", substitute(r"\s*(&&|\|\|)\s*!?[\w.]+(\[[^\]]*\])?(?=\s*[);])", "")),
]


def stable_index(text, modulo):
    return int(hashlib.sha256(text.encode()).hexdigest(), 16) % modulo


def random_source(path):
    """Write a fixed byte stream for shuf --random-source."""
    with open(path, "wb") as stream:
        for counter in range(4096):
            stream.write(hashlib.sha256(f"{SEED_TEXT} {counter}".encode()).digest())


def read_table():
    rows = []
    if not TABLE.exists():
        sys.exit(f"mutants: {TABLE} is missing")
    lines = TABLE.read_text().splitlines()
    header = [line for line in lines if not line.startswith("#")][:1]
    if header != ["\t".join(COLUMNS)]:
        sys.exit(f"mutants: {TABLE} header is not {' '.join(COLUMNS)}")
    for number, line in enumerate(lines, 1):
        if line.startswith("#") or line == header[0] or not line.strip():
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"mutants: {TABLE}:{number} has {len(fields)} fields, not {len(COLUMNS)}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows):
    with open(TABLE, "w") as table:
        table.write(TITLE + "\n")
        table.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            table.write("\t".join(row[column] for column in COLUMNS) + "\n")


def candidates():
    """List (file, line number, text, class) for every line an operator can change."""
    found = []
    for path in sorted(Path("rtl").glob("*/*.sv")):
        if path.parent.name in SKIPPED_DIRS:
            continue
        in_block = False
        depth = 0
        case_depth = 0
        for number, raw in enumerate(path.read_text().splitlines(), 1):
            text = raw.split("//")[0].rstrip()
            starts_block = re.search(r"\balways_(ff|comb)\b", text) is not None
            if starts_block:
                in_block = True
                depth = 0
            opened = len(re.findall(r"\bbegin\b", text))
            closed = len(re.findall(r"\bend\b", text))
            has_if = re.search(r"\bif\s*\(", text) is not None
            skip = not text.strip() or DECLARATION.match(text) is not None \
                or (BOOKKEEPING.match(text) is not None and not has_if)
            if not skip and any(operator(text) is not None for _, operator in OPERATORS):
                control = False
                if in_block:
                    assigned = ASSIGNED.match(text)
                    control = has_if \
                        or (case_depth > 0 and CASE_ITEM.match(text) is not None and "?" not in text) \
                        or (assigned is not None and CONTROL_NAME.search(assigned.group(1)) is not None)
                found.append((str(path), number, raw, "control" if control else "other"))

            # Follow block and case nesting
            depth += opened - closed
            case_depth += len(re.findall(r"\bcase[zx]?\b", text)) - len(re.findall(r"\bendcase\b", text))
            if in_block and depth <= 0 and not (starts_block and not text.endswith(";")):
                in_block = False
    return found


def unit_test(unit):
    result = subprocess.run(["make", "-s", "--no-print-directory", f"print-MUTANT_TEST_{unit}"],
                            capture_output=True, text=True)
    name = result.stdout.strip()
    return name if result.returncode == 0 and name else "unset"


def draw(arguments):
    rows = read_table()
    if rows and not arguments.add:
        sys.exit("mutants: the table already has rows; later draws only add, with --add")
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [entry for entry in candidates() if (entry[0], str(entry[1])) not in taken]
    build = Path("build/mutants")
    build.mkdir(parents=True, exist_ok=True)
    random_source(build / "random_source")
    picked = []
    for kind, count in (("control", arguments.count // 2), ("other", arguments.count - arguments.count // 2)):
        keys = [f"{entry[0]}:{entry[1]}" for entry in pool if entry[3] == kind]
        print(f"draw: {len(keys)} {kind} lines, picking {count}")
        if len(keys) < count:
            sys.exit(f"mutants: only {len(keys)} {kind} lines to draw from")
        shuffled = subprocess.run(["shuf", "-n", str(count), f"--random-source={build / 'random_source'}"],
                                  input="\n".join(keys) + "\n", capture_output=True, text=True, check=True)
        picked += shuffled.stdout.split()
    lookup = {f"{entry[0]}:{entry[1]}": entry for entry in pool}
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for key in picked:
        file_name, number, raw, kind = lookup[key]
        applicable = [(name, operator) for name, operator in OPERATORS if operator(raw) is not None]
        name, operator = applicable[stable_index(f"{SEED_TEXT} {key}", len(applicable))]
        unit = Path(file_name).parent.name
        row = {"id": f"M{next_id:03d}", "unit": unit, "file": file_name, "line": str(number), "class": kind,
               "operator": name, "old": raw.strip(), "new": operator(raw).strip(), "test": unit_test(unit),
               "due": "no", "waiver": ""}
        print(f"draw: {row['id']} {file_name}:{number} {kind} {name}")
        rows.append(row)
        next_id += 1
    write_table(rows)
    print(f"draw: {len(picked)} rows added to {TABLE}")


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    shutil.copytree(".", destination, symlinks=True,
                    ignore=lambda directory, names: [name for name in names
                                                     if Path(directory).resolve() == ROOT and name in ("build", ".git")])


def run_test(tree, test, timeout):
    subprocess.run(["make", "-C", str(tree), "--no-print-directory", f"build/tests/{test}.result",
                    f"TEST_TIMEOUT={timeout}"], capture_output=True, text=True)
    result_file = tree / "build/tests" / f"{test}.result"
    log_file = tree / "build/tests" / f"{test}.log"
    status = result_file.read_text().split()[0] if result_file.exists() else "MISSING"
    log = log_file.read_text(errors="replace") if log_file.exists() else ""
    return status, log, log_file


def run_row(row, timeout):
    tree = Path("build/mutants") / row["id"]
    source = Path(row["file"])
    if not source.exists():
        return row, "line gone", "file no longer exists"
    lines = source.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return row, "line gone", "the line no longer holds the old text"
    copy_tree(tree)
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    (tree / source).write_text("".join(lines))
    status, log, log_file = run_test(tree, row["test"], timeout)

    # Count only a testbench failure or a runtime assertion as a kill
    if status == "PASS":
        return row, "survived", str(log_file)
    if status == "TIMEOUT":
        return row, "timeout", str(log_file)
    if re.search(rf"^FAIL {re.escape(row['test'])}\b", log, re.MULTILINE) or \
            re.search(r"^\[\d+\] %(Error|Fatal)", log, re.MULTILINE):
        return row, "killed", str(log_file)
    return row, "no build", str(log_file)


def run(arguments):
    rows = read_table()
    due = [row for row in rows if row["due"] == "yes" and (not arguments.ids or row["id"] in arguments.ids)]
    waived = [row for row in rows if row["waiver"]]
    print(f"mutants: {len(rows)} rows, {len(due)} due, {len(waived)} waived")
    if len(waived) > MAX_WAIVED:
        print(f"mutants: {len(waived)} waived rows, more than {MAX_WAIVED}")
        return 1
    if not due:
        return 0
    if any(row["test"] == "unset" for row in due):
        print("mutants: a due row has no test")
        return 1

    # Check that every named test passes on the unchanged tree
    baseline = Path("build/mutants/baseline")
    copy_tree(baseline)
    for test in sorted({row["test"] for row in due}):
        status, _, log_file = run_test(baseline, test, arguments.timeout)
        print(f"mutants: baseline {test} {status}")
        if status != "PASS":
            print(f"mutants: baseline {test} does not pass, see {log_file}")
            return 1

    # Survivors still waiting for a test are listed with a reason, like known
    # failing tests, and reported without failing the run
    known = {}
    if KNOWN_SURVIVORS.exists():
        for line in KNOWN_SURVIVORS.read_text().splitlines():
            if not line.strip() or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            if not reason.strip():
                print(f"mutants: {KNOWN_SURVIVORS} lists {name} without a reason")
                return 1
            known[name] = reason.strip()

    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        jobs = [pool.submit(run_row, row, arguments.timeout) for row in due]
        for job in concurrent.futures.as_completed(jobs):
            row, outcome, detail = job.result()
            note = ""
            if outcome == "killed" and row["id"] in known:
                note = ", listed as a known survivor but now killed"
            if outcome != "killed":
                if row["waiver"]:
                    note = f", waived: {row['waiver']}"
                elif outcome == "survived" and row["id"] in known:
                    note = f", known survivor: {known[row['id']]}"
                else:
                    failures += 1
            print(f"{row['id']} {outcome} {row['file']}:{row['line']} {row['operator']} by {row['test']} "
                  f"({detail}){note}")
    print(f"mutants: {len(due) - failures} of {len(due)} due rows killed or waived")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--add", action="store_true")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=max(1, min(4, (os.cpu_count() or 2) // 2)))
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("ids", nargs="*")
    arguments = parser.parse_args()
    os.chdir(ROOT)
    if arguments.command == "draw":
        draw(arguments)
        return 0
    return run(arguments)


if __name__ == "__main__":
    sys.exit(main())
