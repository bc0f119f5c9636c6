#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants.tsv and run them against their tests."""

import argparse
import concurrent.futures
import csv
import fnmatch
import glob
import json
import os
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "dv"))
from run_tests import RESULT_FILE, parse_lists, stale_run  # noqa: E402

SEED = "scripts/mutants.seed"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "class", "waiver"]
HEADER = [
    "# Mutant table: deliberate one-line faults put into copies of the RTL, never into the product,",
    "# to check that the named test catches each one. Rows are only ever added. A survivor gets a new",
    "# test or a proof of equivalence, and at most two carry a waiver with its reason.",
]
MAX_WAIVERS = 2
COPIED = ["rtl", "dv", "tools", "scripts"]
GENERATED = os.path.join("dv", "tests", "cases")

# Operators in the order they are tried; the first that matches the line's logic is applied
OPERATORS = [
    ("== to !=", r"(?<![=!<>])==(?!=)", "!="),
    ("!= to ==", r"!=(?!=)", "=="),
    ("&& to ||", r"&&", "||"),
    ("|| to &&", r"\|\|", "&&"),
    ("< to <=", r"(?<![<])<(?![<=])", "<="),
    (">= to >", r">=", ">"),
    ("> to >=", r"(?<![->])>(?![>=])", ">="),
    ("+ to -", r"(?<![+])\+(?![+:=])", "-"),
    ("- to +", r"(?<![-])-(?![-:>=])", "+"),
    ("& to |", r"(?<![&])&(?![&=])", "|"),
    ("| to &", r"(?<![|])\|(?![|=])", "&"),
    ("~ removal", r"~", ""),
    ("! removal", r"!(?!=)", ""),
    ("1'b1 to 1'b0", r"1'b1", "1'b0"),
    ("1'b0 to 1'b1", r"1'b0", "1'b1"),
    ("'0 to '1", r"'0\b", "'1"),
    ("'1 to '0", r"'1\b", "'0"),
]

SKIPPED_STARTS = ("module", "endmodule", "input", "output", "inout", "parameter", "localparam",
                  "typedef", "import", "package", "endpackage", "function", "endfunction", "genvar",
                  "interface", "modport", "`", "logic", "bit", "int ", "case", "default:")
DATA_NAMES = re.compile(r"data|payload|word|slots|key|text|hash|crc|digest|leaves", re.IGNORECASE)


def code_spans(text):
    """Spans of text that may be mutated: outside comments, strings and [] selects."""
    code = text.split("//", 1)[0]
    spans, depth, start, quoted = [], 0, 0, False
    for position, character in enumerate(code):
        if character == '"':
            quoted = not quoted
        if quoted or character == '"':
            if depth == 0 and start < position:
                spans.append((start, position))
            start = position + 1
            continue
        if character == "[":
            if depth == 0 and start < position:
                spans.append((start, position))
            depth += 1
        elif character == "]":
            depth -= 1
            if depth == 0:
                start = position + 1
    if depth == 0 and start < len(code):
        spans.append((start, len(code)))
    return spans


def mutate(text):
    """Return (operator, new text) for the first operator that applies, or None."""
    stripped = text.strip()
    if not stripped or stripped.startswith("//") or stripped.startswith(SKIPPED_STARTS):
        return None
    if "genvar" in stripped or re.search(r"begin\s*:\s*g_", stripped) or "$" in stripped:
        return None
    for name, pattern, replacement in OPERATORS:
        for begin, end in code_spans(text):
            match = re.compile(pattern).search(text, begin, end)
            # Skip the assignment arrow of a nonblocking assignment
            if match and name == "< to <=" and text[match.start():match.start() + 2] == "<=":
                continue
            if match:
                return name, text[:match.start()] + replacement + text[match.end():]
    return None


def line_class(text):
    target = re.split(r"<=|=", text, maxsplit=1)[0] if "=" in text else text
    return "data" if DATA_NAMES.search(target) else "control"


def read_table(table):
    if not os.path.exists(table):
        return []
    with open(table) as handle:
        rows = [line for line in handle if not line.startswith("#")]
    reader = csv.DictReader(rows, delimiter="\t", quoting=csv.QUOTE_NONE)
    return [dict(row) for row in reader]


def write_rows(table, new_rows):
    exists = os.path.exists(table)
    with open(table, "a") as handle:
        if not exists:
            handle.write("\n".join(HEADER) + "\n")
            handle.write("\t".join(COLUMNS) + "\n")
        for row in new_rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")


def unit_files(unit):
    return sorted(glob.glob(f"rtl/{unit}/*.sv"))


def draw(args):
    tests = {}
    for entry in args.test:
        pattern, _, test = entry.rpartition("=")
        tests[pattern or "*"] = test

    def test_for(path):
        for pattern, test in tests.items():
            if fnmatch.fnmatch(os.path.basename(path), pattern):
                return test
        return None

    rows = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in rows}
    pool = []
    for path in unit_files(args.unit):
        if test_for(path) is None:
            continue
        with open(path) as handle:
            for number, text in enumerate(handle.read().splitlines(), 1):
                result = mutate(text)
                if result is None or (path, str(number)) in taken:
                    continue
                if args.cls and line_class(text) != args.cls:
                    continue
                pool.append(f"{path}:{number}")
    if len(pool) < args.count:
        sys.exit(f"only {len(pool)} lines to draw from in unit {args.unit}")

    picked = subprocess.run(["shuf", "-n", str(args.count), f"--random-source={SEED}"],
                            input="\n".join(pool) + "\n", capture_output=True, text=True,
                            check=True).stdout.split()
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    new_rows = []
    for entry in picked:
        path, number = entry.rsplit(":", 1)
        with open(path) as handle:
            text = handle.read().splitlines()[int(number) - 1]
        operator, new_text = mutate(text)
        row = {"id": f"M{next_id:03d}", "unit": args.unit, "file": path, "line": number,
               "old": text, "new": new_text, "test": test_for(path),
               "class": line_class(text), "waiver": ""}
        next_id += 1
        new_rows.append(row)
        print(f"{row['id']} {path}:{number} {operator}: {new_text.strip()}  [{row['class']}, {row['test']}]")
    write_rows(args.table, new_rows)
    print(f"{len(new_rows)} rows added to {args.table}")


def skip_generated(folder, names):
    """Leave out the case files that the generators write, which the runs write again."""
    if os.path.dirname(os.path.normpath(folder)) == GENERATED:
        return names
    return [name for name in names if name == "__pycache__"]


def run_copy(copy, tests, timeout, row=None, jobs=1):
    """Run tests in a fresh copy of the tree, with the row's fault applied; return the results."""
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for folder in COPIED:
        shutil.copytree(folder, os.path.join(copy, folder), ignore=skip_generated)

    if row is not None:
        path = os.path.join(copy, row["file"])
        with open(path) as handle:
            lines = handle.read().split("\n")

        # Follow a line that edits above it have moved, to the nearest line of the same text
        number = int(row["line"])
        if number > len(lines) or lines[number - 1] != row["old"]:
            matches = [index + 1 for index, text in enumerate(lines) if text == row["old"]]
            if not matches:
                return None
            number = min(matches, key=lambda match: abs(match - number))
        lines[number - 1] = row["new"]
        with open(path, "w") as handle:
            handle.write("\n".join(lines))

    with open(os.path.join(copy, "run.log"), "w") as log:
        subprocess.run([sys.executable, "dv/run_tests.py", "--tests", tests, "--jobs", str(jobs),
                        "--build", "build/test", "--timeout", str(timeout), "--json", "results.json"],
                       cwd=copy, stdout=log, stderr=subprocess.STDOUT)
    results_path = os.path.join(copy, "results.json")
    if not os.path.exists(results_path):
        return []
    with open(results_path) as handle:
        return json.load(handle)


def reuse_baseline(tests, runs):
    """Take the verdicts of current make test runs as the fault-free runs; return them and the tests left."""
    if not runs:
        return [], tests
    listed = {test["name"]: test for test in parse_lists("dv/*/tests.list")}
    reused = []
    fresh = []
    for name in tests:
        test = listed.get(name)
        if test is None or any(stale_run(test, seed, runs) for seed in test["seeds"]):
            fresh.append(name)
            continue
        for seed in test["seeds"]:
            with open(os.path.join(runs, f"{name}_s{seed}", RESULT_FILE)) as handle:
                verdict = handle.read().strip()
            reason = "" if verdict == "PASS" else verdict.removeprefix("FAIL").strip() or "failed"
            reused.append({"run": f"{name}_s{seed}", "test": name, "reason": reason})
    return reused, fresh


def run_row(row, build, timeout):
    results = run_copy(os.path.join(build, row["id"]), row["test"], timeout, row)
    if results is None:
        return row, "line-gone"
    if not results:
        return row, "no-result"
    if any(result["build_error"] for result in results):
        return row, "no-build"
    if any(result["reason"] and not result["timeout"] for result in results):
        return row, "killed"
    if any(result["timeout"] for result in results):
        return row, "time-out"
    return row, "survived"


def run(args):
    units = list(args.units)
    if args.units_file:
        with open(args.units_file) as handle:
            units += [word for line in handle for word in line.split("#", 1)[0].split()]
    if not units:
        sys.exit("no units named")
    rows = [row for row in read_table(args.table) if row["unit"] in units]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split(",")]
    if not rows:
        sys.exit("no mutant rows for units " + " ".join(units))
    print(f"running {len(rows)} mutants of {' '.join(units)} on {args.jobs} jobs", flush=True)

    # A kill counts only where the test passes without the fault
    tests = sorted({test for row in rows for test in row["test"].split(",")})
    reused, fresh = reuse_baseline(tests, args.baseline_runs)
    baseline = list(reused)
    if fresh:
        baseline += run_copy(os.path.join(args.build, "baseline"), ",".join(fresh), args.timeout,
                             jobs=args.jobs)
    broken = {result["test"] for result in baseline if result["reason"]}
    missing = set(tests) - {result["test"] for result in baseline}
    if broken or missing:
        print("mutants: the tests fail without a fault: " + " ".join(sorted(broken | missing)))
        sys.exit(1)
    source = f", {len(reused)} of them from {args.baseline_runs}" if reused else ""
    print(f"baseline: {len(baseline)} runs of {len(tests)} tests pass{source}", flush=True)

    counts = {}
    failures = 0
    waivers = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_row, row, args.build, args.timeout) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, outcome = future.result()
            note = ""
            if outcome == "survived" and row.get("waiver"):
                waivers += 1
                note = f" (waived: {row['waiver']})"
            elif outcome != "killed":
                failures += 1
            counts[outcome] = counts.get(outcome, 0) + 1
            print(f"{outcome:9s} {row['id']} {row['file']}:{row['line']} [{row['test']}]{note}",
                  flush=True)

    summary = ", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items()))
    print(f"mutants: {summary}")
    if waivers > MAX_WAIVERS:
        print(f"mutants: {waivers} waived survivors, at most {MAX_WAIVERS} allowed")
        failures += 1
    if failures:
        sys.exit(1)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw", help="draw lines and add rows to the table")
    draw_parser.add_argument("unit")
    draw_parser.add_argument("count", type=int)
    draw_parser.add_argument("--test", action="append", required=True,
                             help="TEST, or FILE_GLOB=TEST[,TEST] by file name; lines of files "
                             "that no entry names are not drawn")
    draw_parser.add_argument("--class", dest="cls", choices=["control", "data"])

    run_parser = commands.add_parser("run", help="run the rows of some units")
    run_parser.add_argument("units", nargs="*")
    run_parser.add_argument("--units-file")
    run_parser.add_argument("--ids", help="comma-separated row ids")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    run_parser.add_argument("--build", default="build/mutants")
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--baseline-runs", default="",
                            help="folder of make test runs whose current passing verdicts stand for the baseline")

    for sub in (draw_parser, run_parser):
        sub.add_argument("--table", default="dv/mutants.tsv")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
    else:
        run(args)


if __name__ == "__main__":
    main()
