#!/usr/bin/env python3
"""Draw and run one-line RTL mutants.

Each mutant is a deliberate test bug. It is applied only to a copy of the
tree under build/mutants/<id>/ and never to the sources.

  mutants.py draw [--count 30] [--add] [--unit U] [--file F [--lines A-B]]
                                         add rows to dv/mutants.tsv, drawn
                                         from the lines of rtl/U, of file F
                                         or of its lines A to B alone if given
  mutants.py relocate                    follow rows whose line has moved
  mutants.py run [--jobs N] [id ...]     run the rows marked due
"""

import argparse
import concurrent.futures
import difflib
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
REQUIRED_ROWS = 30
CONTEXT_LINES = 4
CONTEXT_SCORE = 1.0
HISTORY_DEPTH = 50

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
    first, last = (int(bound) for bound in arguments.lines.split("-")) if arguments.lines else (0, 0)
    pool = [entry for entry in candidates() if (entry[0], str(entry[1])) not in taken
            and (not arguments.unit or Path(entry[0]).parent.name == arguments.unit)
            and (not arguments.file or entry[0] == arguments.file)
            and (not arguments.lines or first <= entry[1] <= last)]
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


def read_lines(path):
    try:
        return path.read_text().splitlines()
    except OSError:
        return None


def context_window(lines, number):
    before = [text.strip() for text in lines[max(0, number - 1 - CONTEXT_LINES):number - 1]]
    after = [text.strip() for text in lines[number:number + CONTEXT_LINES]]
    return before, after


def drawn_context(row):
    """Return the lines around the row in the newest committed file that still held its old text."""
    try:
        history = subprocess.run(["git", "log", f"-{HISTORY_DEPTH}", "--format=%H", "--", row["file"]],
                                 capture_output=True, text=True)
    except OSError:
        return None
    number = int(row["line"])
    for commit in history.stdout.split() if history.returncode == 0 else []:
        shown = subprocess.run(["git", "show", f"{commit}:{row['file']}"], capture_output=True, text=True)
        if shown.returncode != 0:
            continue
        lines = shown.stdout.splitlines()
        if number <= len(lines) and lines[number - 1].strip() == row["old"]:
            return context_window(lines, number)
    return None


def pick_by_context(row, found):
    """Choose the one match whose neighbours clearly resemble the drawn line's, or None."""
    context = drawn_context(row)
    if context is None:
        return None
    scores = []
    for path, number in found:
        before, after = context_window(read_lines(path), number)
        score = difflib.SequenceMatcher(None, context[0], before).ratio() + \
            difflib.SequenceMatcher(None, context[1], after).ratio()
        scores.append((score, path, number))
    scores.sort(key=lambda entry: entry[0], reverse=True)
    if scores[0][0] >= CONTEXT_SCORE and (len(scores) == 1 or scores[0][0] > scores[1][0]):
        return scores[0][1], scores[0][2]
    return None


def locate(row):
    """Find the row's old text: (status, file, line, detail), status one of in place, moved, gone, ambiguous."""
    source = Path(row["file"])
    number = int(row["line"])
    lines = read_lines(source)
    if lines is not None and number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return "in place", row["file"], number, ""
    in_file = [(source, index) for index, text in enumerate(lines or [], 1) if text.strip() == row["old"]]
    in_folder = []
    for path in sorted(source.parent.glob("*.sv")):
        in_folder += [(path, index) for index, text in enumerate(read_lines(path) or [], 1)
                      if text.strip() == row["old"]]

    # Prefer the match whose neighbours match the drawn line's, because a
    # common line such as a reset branch can stay behind in the file after
    # its own copy moved to a new file of the unit
    if in_folder:
        picked = pick_by_context(row, in_folder)
        if picked:
            detail = f"chosen by context among {len(in_folder)} matches" if len(in_folder) > 1 else "found once"
            return "moved", str(picked[0]), picked[1], detail + " in the folder"

    # Otherwise take a unique match in the file, then in the folder
    for scope, found in (("file", in_file), ("folder", in_folder)):
        if len(found) == 1:
            return "moved", str(found[0][0]), found[0][1], f"found once in the {scope}"
        if found:
            places = ", ".join(f"{path}:{index}" for path, index in found)
            return "ambiguous", row["file"], number, f"{len(found)} matches in the {scope}: {places}"
    return "gone", row["file"], number, "the old text is in neither the file nor its folder"


def relocate(arguments):
    rows = read_table()
    kept = []
    ambiguous = 0
    for row in rows:
        status, file_name, number, detail = locate(row)
        if status == "moved":
            print(f"relocate: {row['id']} {row['file']}:{row['line']} moved to {file_name}:{number} ({detail})")
            row["file"], row["line"] = file_name, str(number)
        elif status == "gone":
            print(f"relocate: {row['id']} {row['file']}:{row['line']} line gone, row removed ({detail})")
            continue
        elif status == "ambiguous":
            print(f"relocate: {row['id']} {row['file']}:{row['line']} is ambiguous, row kept as it was ({detail})")
            ambiguous += 1
        kept.append(row)
    write_table(kept)
    print(f"relocate: {len(kept)} rows kept of {len(rows)}, {ambiguous} ambiguous")
    return 1 if ambiguous else 0


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    shutil.copytree(".", destination, symlinks=True,
                    ignore=lambda directory, names: [name for name in names
                                                     if Path(directory).resolve() == ROOT and name in ("build", ".git")])


def run_test(tree, test, arguments):
    """Build and run one test in a tree: (status, built, log text, log file)."""
    command = ["make", "-C", str(tree), "--no-print-directory", f"build/tests/{test}.result",
               f"TEST_TIMEOUT={arguments.timeout}"] + arguments.make_vars

    # Share the compiler cache of the unchanged tree, so that a mutant
    # compiles only the C++ files that its changed line touches
    environment = dict(os.environ)
    environment.setdefault("CCACHE_DIR", str(ROOT / "build/ccache"))
    subprocess.run(command, capture_output=True, text=True, env=environment)
    result_file = tree / "build/tests" / f"{test}.result"
    log_file = tree / "build/tests" / f"{test}.log"
    status = result_file.read_text().split()[0] if result_file.exists() else "MISSING"
    log = log_file.read_text(errors="replace") if log_file.exists() else ""
    built = any(path.is_file() for path in (tree / "build/tests").glob("**/obj/Vtb"))

    # Keep the log and drop the generated C++ and objects
    for obj in (tree / "build/tests").glob("**/obj"):
        shutil.rmtree(obj, ignore_errors=True)
    return status, built, log, log_file


def judge(test, status, built, log):
    """Turn a test run into killed, survived, timed out, not built or no verdict."""
    if status == "PASS":
        return "survived"
    if status == "TIMEOUT":
        return "timed out"
    if not built:
        return "not built"

    # Count only a testbench failure, its watchdog or a runtime assertion as a kill
    if re.search(rf"^FAIL {re.escape(test)}\b", log, re.MULTILINE) or \
            re.search(r"^\[\d+\] %(Error|Fatal)", log, re.MULTILINE):
        return "killed"
    return "no verdict"


def fresh_result(test):
    """Return PASS if make test passed this test after the last change to any source."""
    result_file = Path("build/tests") / f"{test}.result"
    if not result_file.exists() or result_file.read_text().split()[:1] != ["PASS"]:
        return None
    stamp = result_file.stat().st_mtime
    sources = [Path("Makefile")] + [path for folder in ("rtl", "dv", "syn/lint", "scripts")
                                    for path in Path(folder).rglob("*") if path.is_file()]
    return "PASS" if all(path.stat().st_mtime < stamp for path in sources) else None


def run_baseline(test, arguments):
    if fresh_result(test):
        return test, "PASS", "taken from make test, which ran after the last source change"
    tree = Path("build/mutants/baseline") / test
    copy_tree(tree)
    status, built, log, log_file = run_test(tree, test, arguments)
    return test, status, f"log {log_file}"


def run_row(row, arguments):
    status, file_name, number, detail = locate(row)
    if status in ("gone", "ambiguous"):
        return row, "line gone" if status == "gone" else status, detail
    tree = Path("build/mutants") / row["id"]
    copy_tree(tree)
    lines = Path(file_name).read_text().splitlines(keepends=True)
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    (tree / file_name).write_text("".join(lines))
    where = f"{file_name}:{number}" + (f", moved from {row['file']}:{row['line']}" if status == "moved" else "")
    test_status, built, log, log_file = run_test(tree, row["test"], arguments)
    return row, judge(row["test"], test_status, built, log), f"{where}, log {log_file}"


def read_known_survivors():
    known = {}
    if not KNOWN_SURVIVORS.exists():
        return known
    for line in KNOWN_SURVIVORS.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        if not reason.strip():
            sys.exit(f"mutants: {KNOWN_SURVIVORS} lists {name} without a reason")
        known[name] = reason.strip()
    return known


def run(arguments):
    rows = read_table()
    selected = [row for row in rows if not arguments.ids or row["id"] in arguments.ids]
    due = [row for row in selected if row["due"] == "yes"]
    waived = [row for row in due if row["waiver"]]
    active = [row for row in due if not row["waiver"]]
    known = read_known_survivors()
    print(f"mutants: {len(rows)} rows, {len(due)} due, {len(waived)} of them waived, {arguments.jobs} at a time")
    if len([row for row in rows if row["waiver"]]) > MAX_WAIVED:
        print(f"mutants: more than {MAX_WAIVED} rows are waived")
        return 1
    if any(row["test"] == "unset" for row in active):
        print("mutants: a due row has no test")
        return 1
    for name in known:
        if name not in {row["id"] for row in rows}:
            print(f"mutants: {KNOWN_SURVIVORS} lists {name}, which is not in {TABLE}")
            return 1

    # Run the unchanged tests first, so that their builds fill the compiler
    # cache that the mutants then draw on, and skip the rows of a test whose
    # baseline fails
    outcomes = {}
    baselines = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        jobs = [pool.submit(run_baseline, test, arguments) for test in sorted({row["test"] for row in active})]
        for job in concurrent.futures.as_completed(jobs):
            test, status, detail = job.result()
            baselines[test] = status
            print(f"baseline {test} {status} ({detail})", flush=True)
        for row in active:
            if baselines[row["test"]] != "PASS":
                outcomes[row["id"]] = "no verdict"
                print(f"{row['id']} not run, because its baseline {row['test']} does not pass", flush=True)
        jobs = [pool.submit(run_row, row, arguments) for row in active if row["id"] not in outcomes]
        for job in concurrent.futures.as_completed(jobs):
            row, outcome, detail = job.result()
            outcomes[row["id"]] = outcome
            note = ""
            if outcome == "survived":
                note = f", listed: {known[row['id']]}" if row["id"] in known else ", not listed"
            elif outcome == "killed" and row["id"] in known:
                note = f", listed in {KNOWN_SURVIVORS} but now killed, so take it off the list"
            print(f"{row['id']} {outcome} {row['operator']} by {row['test']} ({detail}){note}", flush=True)

    # Count each outcome and fail on anything but a kill, a listed survivor or a waiver
    failures = []
    for test, status in sorted(baselines.items()):
        if status != "PASS":
            failures.append(f"baseline {test} does not pass ({status}), so its rows have no verdict")
    counts = {}
    for row in active:
        outcome = outcomes[row["id"]]
        if outcome == "survived" and row["id"] in known:
            outcome = "surviving (listed)"
        counts[outcome] = counts.get(outcome, 0) + 1
        if outcome == "survived":
            failures.append(f"{row['id']} survived and is not listed in {KNOWN_SURVIVORS}")
        elif outcome in ("timed out", "no verdict", "ambiguous"):
            failures.append(f"{row['id']} {outcome}")
    for row in waived:
        print(f"{row['id']} waived, not run: {row['waiver']}")
    order = ["killed", "surviving (listed)", "survived", "timed out", "no verdict", "not built", "line gone",
             "ambiguous"]
    summary = [f"{counts.get('killed', 0)} killed", f"{counts.get('surviving (listed)', 0)} surviving (listed)",
               f"{len(waived)} waived"]
    summary += [f"{counts[name]} {name}" for name in order[2:] if counts.get(name)]
    print(f"mutants: {len(due)} due rows: " + ", ".join(summary))
    for name in ("not built", "line gone"):
        if counts.get(name):
            print(f"mutants: rows that are {name} leave the table; mutants.py relocate drops rows whose line is gone")
    ran = counts.get("killed", 0) + counts.get("surviving (listed)", 0) + counts.get("survived", 0)
    if ran + len(waived) < REQUIRED_ROWS and not arguments.ids:
        print(f"mutants: only {ran + len(waived)} rows ran or are waived, fewer than {REQUIRED_ROWS}; "
              "draw more with mutants.py draw --add")
    for failure in failures:
        print(f"mutants: failed: {failure}")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--add", action="store_true")
    draw_parser.add_argument("--unit")
    draw_parser.add_argument("--file", help="draw from the lines of this file alone")
    draw_parser.add_argument("--lines", metavar="FIRST-LAST", help="draw from this line range of --file alone")
    commands.add_parser("relocate")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=max(1, os.cpu_count() or 2))
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--set", dest="make_vars", action="append", default=[], metavar="NAME=VALUE",
                            help="make variable for every build, for example VL_JOBS=1")
    run_parser.add_argument("ids", nargs="*")
    arguments = parser.parse_args()
    os.chdir(ROOT)
    if arguments.command == "draw":
        draw(arguments)
        return 0
    if arguments.command == "relocate":
        return relocate(arguments)
    return run(arguments)


if __name__ == "__main__":
    sys.exit(main())
