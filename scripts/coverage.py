#!/usr/bin/env python3
"""Line and branch coverage of the RTL in Verilator, and the test plan's cover points."""

import argparse
import collections
import concurrent.futures
import fnmatch
import hashlib
import os
import resource
import shlex
import shutil
import signal
import subprocess
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "dv"))
from run_tests import (COVER_FILE, EXPECTED_SECONDS, RESULT_FILE, TOP_LIST, expected_seconds,  # noqa: E402
                       is_top_level, list_files, parse_lists, read_expected_seconds, run_one, stale_run)

TARGET = 90.0
EXCLUDE_FILE = "dv/coverage_exclude.txt"
DESIGN = "rtl/mcx_top.f"
TOP_BENCH = "tb_top"

# Compile the C++ at -O0, because builds outweigh runs here. Verilator turns the main initial block of
# a testbench into one coroutine of up to 90,000 lines, which gcc needs many minutes to optimize.
VERILATOR_OPTIONS = [
    "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-CFLAGS", "-O0",
    "-MAKEFLAGS", "OPT_FAST=-O0", "-MAKEFLAGS", "OPT_SLOW=-O0", "-MAKEFLAGS", "OPT_GLOBAL=-O0",
]

STARTED = time.monotonic()


def log(message):
    print(f"[{time.monotonic() - STARTED:6.0f} s] {message}", flush=True)


def verilator_version():
    try:
        result = subprocess.run(["verilator", "--version"], capture_output=True, text=True)
    except FileNotFoundError:
        sys.exit("coverage: verilator is not on PATH")
    return result.stdout.strip()


class Build:
    def __init__(self, top, file_list, parameters, root):
        self.top = top
        self.file_list = file_list
        self.parameters = parameters
        unit = os.path.basename(os.path.dirname(file_list))
        self.label = "_".join([unit, top] + [word[2:].replace("=", "") for word in parameters])
        self.directory = os.path.join(root, "obj", self.label)
        self.binary = os.path.join(self.directory, "V" + top)
        self.error = ""
        self.cached = False
        self.seconds = 0.0
        self.cpu = 0.0

    def command(self, threads):
        return (["verilator"] + VERILATOR_OPTIONS + ["-j", str(threads), "--Mdir", self.directory,
                "--top-module", self.top] + self.parameters + ["-f", self.file_list])

    def digest(self, version):
        hasher = hashlib.sha256()
        hasher.update(version.encode())
        hasher.update(" ".join(VERILATOR_OPTIONS + [self.top] + self.parameters).encode())
        for path in list_files(self.file_list):
            hasher.update(path.encode())
            with open(path, "rb") as handle:
                hasher.update(handle.read())
        return hasher.hexdigest()

    def run(self, version, threads):
        start = time.monotonic()
        stamp = os.path.join(self.directory, "build.stamp")
        try:
            digest = self.digest(version)
        except OSError as error:
            self.error = f"file list: {error}"
            return self
        if os.path.exists(self.binary) and os.path.exists(stamp):
            with open(stamp) as handle:
                if handle.read().strip() == digest:
                    self.cached = True
                    return self

        # Build from scratch so a stale object never survives a failed build
        shutil.rmtree(self.directory, ignore_errors=True)
        os.makedirs(self.directory)
        build_log = os.path.join(self.directory, "build.log")
        with open(build_log, "w") as handle:
            handle.write(shlex.join(self.command(threads)) + "\n")
            handle.flush()
            process = subprocess.Popen(self.command(threads), stdout=handle, stderr=subprocess.STDOUT)
            _, status, usage = os.wait4(process.pid, 0)
        code = os.waitstatus_to_exitcode(status)
        self.seconds = time.monotonic() - start
        self.cpu = usage.ru_utime + usage.ru_stime
        if code != 0 or not os.path.exists(self.binary):
            self.error = f"Verilator exit {code}, see {build_log}"
            return self
        with open(stamp, "w") as handle:
            handle.write(digest + "\n")
        return self


def judge(code, lines, timeout):
    if code is None:
        return f"wall-clock time-out after {timeout} s"
    if code != 0:
        return f"exit {code}"
    if any("TEST FAILED" in line for line in lines):
        return "TEST FAILED"
    if not any(line.startswith("TEST PASSED") for line in lines):
        return "no TEST PASSED line"
    return ""


def run_test(build, test, seed, root, timeout):
    name = f"{test['name']}_s{seed}"
    out = os.path.join(root, "runs", name)
    shutil.rmtree(out, ignore_errors=True)
    os.makedirs(out)
    data = os.path.join(out, "coverage.dat")
    plusargs = [word for word in test["options"] if word.startswith("+")]
    command = [build.binary, f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
               f"+verilator+coverage+file+{data}"] + plusargs
    run_log = os.path.join(out, "sim.log")

    start = time.monotonic()
    with open(run_log, "w") as handle:
        handle.write(shlex.join(command) + "\n")
        handle.flush()
        process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    seconds = time.monotonic() - start

    with open(run_log, errors="replace") as handle:
        lines = [line.strip() for line in handle]
    reason = judge(code, lines, timeout)
    if not reason and not os.path.exists(data):
        reason = "no coverage data"
    return {"kind": "line", "name": name, "test": test, "reason": reason, "seconds": seconds,
            "log": run_log, "data": data}


def read_run(test, seed, runs, seconds=None):
    """Read the verdict and the cover points that a run of make test left in its folder."""
    name = f"{test['name']}_s{seed}"
    folder = os.path.join(runs, name)
    with open(os.path.join(folder, RESULT_FILE)) as handle:
        verdict = handle.read().strip()
    hits = {}
    path = os.path.join(folder, COVER_FILE)
    if verdict != "PASS":
        reason = verdict.removeprefix("FAIL").strip() or "failed"
    elif not os.path.exists(path):
        reason = f"no cover output {path}"
    else:
        hits, reason = read_cover(path)
    return {"kind": "cover", "name": name, "test": test, "reason": reason, "seconds": seconds,
            "log": os.path.join(folder, "sim.log"), "hits": hits}


def run_cover(test, seed, runs, timeout):
    """Run a top-level test as make test does, because no current run of it is there."""
    result = run_one(test, seed, runs, test["timeout"] or timeout)
    return read_run(test, seed, runs, result["seconds"])


def collect_cover(cover_runs, runs, root):
    """Sum the cover points of finished make test runs, and name each run that cannot give them."""
    hits = {}
    failures = []
    for test, seed in cover_runs:
        name = f"{test['name']}_s{seed}"
        why = stale_run(test, seed, runs)
        if why:
            failures.append(f"cover-{name}: {why} in {runs}")
            log(f"COVER-FAIL {name}: {why} in {runs}")
            continue
        result = read_run(test, seed, runs)
        if result["reason"]:
            failures.append(f"cover-{name}: {result['reason']}")
            log(f"COVER-FAIL {name}: {result['reason']}, see {result['log']}")
            continue
        for bin_name, count in result["hits"].items():
            hits[bin_name] = hits.get(bin_name, 0) + count
    log(f"coverage: cover points of {len(cover_runs) - len(failures)} of {len(cover_runs)} runs read from {runs}")
    write_cover(root, hits)
    return hits, failures


def write_cover(root, hits):
    with open(os.path.join(root, "cover", "merged.txt"), "w") as handle:
        handle.write("".join(f"cover {name} {count}\n" for name, count in sorted(hits.items())))


def read_cover(path):
    hits = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            if len(words) != 3 or words[0] != "cover" or not words[2].isdigit() or words[1].count(".") < 2:
                return hits, f"{path}:{number}: not a cover line"
            hits[words[1]] = hits.get(words[1], 0) + int(words[2])
    if not hits:
        return hits, f"{path} is empty"
    return hits, ""


def read_exclusions(path):
    rules = []
    bins = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split(None, 1)
            if not words:
                continue
            if len(words) < 2:
                sys.exit(f"{path}:{number}: an exclusion needs a reason")
            if words[0].startswith("cover:"):
                bins.append((words[0][len("cover:"):], words[1].strip()))
                continue
            pattern, _, lines = words[0].partition(":")
            first, _, last = lines.partition("-")
            if first and not (first.isdigit() and (last == "" or last.isdigit())):
                sys.exit(f"{path}:{number}: expected PATH[:FIRST[-LAST]] or cover:BIN")
            span = (int(first), int(last or first)) if first else None
            rules.append((pattern, span))
    return rules, bins


def excluded(rules, path, line=None):
    for pattern, span in rules:
        if fnmatch.fnmatch(path, pattern):
            if span is None or (line is not None and span[0] <= line <= span[1]):
                return True
    return False


def parse_lines(text):
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        if first.isdigit():
            lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path):
    """Sum the points of every instance and parameter set by their place in the source."""
    points = collections.Counter()
    with open(path, errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, _, count = line.rstrip("\n").rpartition("' ")
            fields = dict(item.split("\x02", 1) for item in key[3:].split("\x01") if "\x02" in item)
            place = (fields.get("f", ""), int(fields.get("l", 0)), fields.get("n", ""), fields.get("t", ""),
                     fields.get("o", ""), fields.get("S", ""), fields.get("page", "").split("/")[0])
            points[place] += int(count)
    return points


def summarize(points, rules):
    line_hits = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    user = {}
    for (path, line, column, kind, comment, lines, page), count in points.items():
        if page == "v_user" or kind not in ("line", "branch"):
            if path.startswith("rtl/") or path.startswith("dv/"):
                user[(path, line, comment)] = user.get((path, line, comment), 0) + count
            continue
        if not path.startswith("rtl/") or excluded(rules, path):
            continue
        for number in parse_lines(lines) or {line}:
            if not excluded(rules, path, number):
                line_hits[path][number] = line_hits[path].get(number, 0) + count
        if kind == "branch" and not excluded(rules, path, line):
            place = (line, column, comment)
            branches[path][place] = branches[path].get(place, 0) + count
    return line_hits, branches, user


def design_files():
    if not os.path.exists(DESIGN):
        sys.exit(f"coverage: {DESIGN} is missing")
    return [path for path in list_files(DESIGN)
            if path.endswith(".sv") and not path.startswith(("rtl/if/", "rtl/pkg/"))]


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "(rtl)"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def ranges(numbers):
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    text = ",".join(f"{first}" if first == last else f"{first}-{last}" for first, last in spans)
    return text if len(text) < 100 else text[:97] + "..."


def line_table(line_hits, branches):
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    gaps = []
    for path in sorted(set(line_hits) | set(branches)):
        lines = line_hits.get(path, {})
        points = branches.get(path, {})
        row = units[unit_of(path)]
        row[0] += sum(1 for count in lines.values() if count)
        row[1] += len(lines)
        row[2] += sum(1 for count in points.values() if count)
        row[3] += len(points)
        missed = sorted(number for number, count in lines.items() if not count)
        missed_branches = sum(1 for count in points.values() if not count)
        if missed or missed_branches:
            gaps.append((len(missed), missed_branches, path, missed))

    total = [sum(row[index] for row in units.values()) for index in range(4)]
    text = [f"{'unit':<10} {'lines':>16} {'line %':>7} {'branches':>16} {'branch %':>8}"]
    for unit, (hit, count, branch_hit, branch_count) in sorted(units.items()) + [("total", total)]:
        text.append(f"{unit:<10} {hit:>7} of {count:<5} {percent(hit, count):>7.1f} "
                    f"{branch_hit:>7} of {branch_count:<5} {percent(branch_hit, branch_count):>8.1f}")

    # List the files with the most missed lines, with the lines themselves
    text += ["", "largest uncovered areas (missed lines, missed branches, file)"]
    for missed, missed_branches, path, numbers in sorted(gaps, reverse=True)[:15]:
        text.append(f"{missed:>6} {missed_branches:>6}  {path}  {ranges(numbers)}")
    return text, percent(total[0], total[1]), percent(total[2], total[3])


def property_table(user):
    text = ["", f"checker cover properties: {sum(1 for count in user.values() if count)} of {len(user)} hit"]
    for (path, line, comment), count in sorted(user.items()):
        if not count:
            text.append(f"  never hit: {path}:{line} {comment}")
    return text


def cover_table(hits, bin_rules):
    """Group the planned bins by cover point and name every bin left unhit."""
    points = collections.defaultdict(lambda: [0, 0, 0])
    missing = []
    waived = []
    for name in sorted(hits):
        point = name.rsplit(".", 1)[0]
        row = points[point]
        row[0] += 1
        if hits[name]:
            row[1] += 1
            continue
        reason = next((text for pattern, text in bin_rules if fnmatch.fnmatch(name, pattern)), "")
        if reason:
            row[2] += 1
            waived.append(f"  excluded: {name}  {reason}")
        else:
            missing.append(f"  never hit: {name}")
    text = ["", f"{'cover point':<32} {'bins':>5} {'hit':>5} {'excluded':>9}"]
    for point, (count, hit, skip) in sorted(points.items()):
        text.append(f"{point:<32} {count:>5} {hit:>5} {skip:>9}")
    total = [sum(row[index] for row in points.values()) for index in range(3)]
    text.append(f"{'total':<32} {total[0]:>5} {total[1]:>5} {total[2]:>9}")
    return text + missing + waived, len(missing)


def measure(root, rules, built_files):
    """Read the merged data and return the summary text and the line and branch figures."""
    merged = os.path.join(root, "merged.dat")
    if not os.path.exists(merged):
        return ["line and branch coverage: no merged data"], 0.0, 0.0, []
    points = read_points(merged)

    # Count the points of failing runs as missed, so a unit that only failing runs reach is not left out
    failed = os.path.join(root, "failed_data.txt")
    if os.path.exists(failed):
        with open(failed) as handle:
            for path in handle.read().split():
                if os.path.exists(path):
                    for place in read_points(path):
                        points.setdefault(place, 0)

    line_hits, branches, user = summarize(points, rules)
    text, line_percent, branch_percent = line_table(line_hits, branches)
    text += property_table(user)

    # Every design file must be built by some testbench or be excluded with its reason
    seen = {place[0] for place in points}
    unbuilt = [] if built_files is None else [path for path in design_files()
                                              if not excluded(rules, path) and path not in built_files]
    pointless = [path for path in design_files()
                 if not excluded(rules, path) and path in (built_files or ()) and path not in seen]
    if pointless:
        text += ["", "built, with no line or branch point: " + " ".join(pointless)]
    if unbuilt:
        text += ["", "no testbench builds these design files: " + " ".join(unbuilt)]
    return text, line_percent, branch_percent, unbuilt


def report(root, rules, bin_rules, built_files, with_cover, failures):
    """Write summary.txt from the merged data and give the verdict."""
    text, line_percent, branch_percent, unbuilt = measure(root, rules, built_files)
    missing = 0
    merged = os.path.join(root, "cover", "merged.txt")
    hits, problem = read_cover(merged) if with_cover and os.path.exists(merged) else ({}, "no cover data")
    if with_cover and not problem:
        cover_text, missing = cover_table(hits, bin_rules)
        text += cover_text
    elif with_cover:
        text += ["", f"test plan cover points: {problem}"]
        missing = 1
    else:
        text += ["", "test plan cover points: no top-level test selected"]
    with open(os.path.join(root, "summary.txt"), "w") as handle:
        handle.write("\n".join(text) + "\n")
    print("\n".join(text), flush=True)

    verdict = (not failures and not unbuilt and not missing
               and line_percent >= TARGET and branch_percent >= TARGET)
    log(f"coverage: lines {line_percent:.1f} %, branches {branch_percent:.1f} %, target {TARGET:.0f} %, "
        f"{len(failures)} failed runs, {len(unbuilt)} unmeasured files, {missing} planned bins unhit: "
        f"{'PASS' if verdict else 'FAIL'}")
    return verdict


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--build", default="build/coverage", help="folder for builds, runs and reports")
    parser.add_argument("--lists", default="dv/*/tests.list")
    parser.add_argument("--tests", default="", help="comma-separated test names (default: all)")
    parser.add_argument("--timeout", type=int, default=int(os.environ.get("TEST_TIMEOUT", "900")),
                        help="wall-clock seconds a run")
    parser.add_argument("--top-in-verilator", default="", metavar="TESTS",
                        help=f"comma-separated tests of {TOP_LIST} also run in Verilator, on their first seed")
    parser.add_argument("--test-runs", default="build/test",
                        help="folder of the make test runs whose cover points are read, and where missing ones run")
    phase = parser.add_mutually_exclusive_group()
    phase.add_argument("--lines-only", action="store_true",
                       help="build, run and merge in Verilator only, and leave the verdict to --report-only")
    phase.add_argument("--report-only", action="store_true",
                       help="judge the last merged data with the cover points of the make test runs, "
                       "all of which must be there")
    args = parser.parse_args()

    root = args.build
    os.makedirs(os.path.join(root, "cover"), exist_ok=True)
    rules, bin_rules = read_exclusions(EXCLUDE_FILE)

    # Find the generators' venv when run outside make
    venv = os.path.abspath("build/venv/bin")
    if os.path.isdir(venv) and venv not in os.environ["PATH"].split(os.pathsep):
        os.environ["PATH"] = venv + os.pathsep + os.environ["PATH"]

    tests = parse_lists(args.lists)
    if args.tests:
        wanted = {name for name in args.tests.split(",") if name}
        unknown = sorted(wanted - {test["name"] for test in tests})
        if unknown:
            sys.exit("unknown test: " + ", ".join(unknown))
        tests = [test for test in tests if test["name"] in wanted]
    top_tests = [test for test in tests if is_top_level(test)]
    verilator_top = {name for name in args.top_in_verilator.split(",") if name}
    unknown = sorted(verilator_top - {test["name"] for test in top_tests})
    if unknown and not args.tests:
        sys.exit("not a top-level test: " + ", ".join(unknown))
    line_tests = [test for test in tests if test not in top_tests]
    line_tests += [dict(test, seeds=test["seeds"][:1]) for test in top_tests
                   if test["name"] in verilator_top]
    cover_tests = [test for test in top_tests if not test["known_fail"]]

    # Group the tests by the build they need
    builds = {}
    for test in line_tests:
        parameters = tuple(word for word in test["options"] if word.startswith("-G"))
        key = (test["top"], test["file_list"], parameters)
        if key not in builds:
            builds[key] = Build(test["top"], test["file_list"], list(parameters), root)
        test["build"] = builds[key]
    # A subset of the tests cannot tell which design files go unmeasured
    built_files = None
    if not args.tests:
        built_files = set()
        for build in builds.values():
            built_files.update(list_files(build.file_list))
    failed_runs = os.path.join(root, "failed_runs.txt")
    cover_runs = [(test, seed) for test in cover_tests for seed in test["seeds"]]
    if args.report_only:
        if line_tests and not os.path.exists(failed_runs):
            log(f"coverage: no Verilator results in {root}, run with --lines-only first")
            sys.exit(1)
        failures = []
        if os.path.exists(failed_runs):
            with open(failed_runs) as handle:
                failures = [line.strip() for line in handle if line.strip()]
        hits, cover_failures = collect_cover(cover_runs, args.test_runs, root)
        verdict = report(root, rules, bin_rules, built_files, bool(cover_tests), failures + cover_failures)
        sys.exit(0 if verdict else 1)

    # Drop the results of the last run, so that a run cut short leaves none to judge
    for path in (failed_runs, os.path.join(root, "merged.dat")):
        if os.path.exists(path):
            os.remove(path)

    # Cover points come from the runs of make test; a run that is missing or older than its sources runs here
    to_run = []
    if args.lines_only:
        cover_runs = []
    for test, seed in cover_runs:
        why = stale_run(test, seed, args.test_runs)
        if why:
            log(f"coverage: {test['name']}_s{seed} in {args.test_runs} is {why}, so it runs here")
            to_run.append((test, seed))
    runs = sum(len(test["seeds"]) for test in line_tests)
    log(f"coverage: {len(builds)} Verilator builds, {runs} runs of {len(line_tests)} tests, {args.jobs} jobs")
    if args.lines_only:
        log(f"coverage: the cover points of {TOP_LIST} are read later with --report-only")
    else:
        log(f"coverage: cover points of {len(cover_runs)} runs of {len(cover_tests)} top-level tests, "
            f"{len(cover_runs) - len(to_run)} of them from {args.test_runs}")
    if not args.lines_only and top_tests and len(verilator_top) < len(top_tests):
        log(f"coverage: the other tests of {TOP_LIST} run in the simulator only, for their cover points")

    version = verilator_version()
    failures = []
    known = []
    results = []
    shapes = []
    hits = {}
    build_pool = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs))
    run_pool = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs))
    top_pool = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(verilator_top)))

    # Start the simulator runs first, the longest first, because the longest of them outlasts most builds
    table = read_expected_seconds(EXPECTED_SECONDS)
    to_run.sort(key=lambda run: -expected_seconds(run[0], table))
    pending = {run_pool.submit(run_cover, test, seed, args.test_runs, args.timeout) for test, seed in to_run}
    pending |= {run_pool.submit(read_run, test, seed, args.test_runs)
                for test, seed in cover_runs if (test, seed) not in to_run}

    # Build the largest file lists first, the largest on every core, and start each build's runs once it is ready.
    # Most of a small build is Verilator's own single thread, so as many builds run as jobs.
    order = sorted(builds.values(), key=lambda build: -len(list_files(build.file_list)))
    pending |= {build_pool.submit(build.run, version, args.jobs if index == 0 else 2)
                for index, build in enumerate(order)}
    while pending:
        done, pending = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
        for future in done:
            outcome = future.result()
            if isinstance(outcome, Build):
                build = outcome
                mine = [test for test in line_tests if test["build"] is build]
                if build.error:
                    log(f"NO-BUILD   {build.label}: {build.error}")
                    failures += [f"{test['name']}_s{seed}: no build" for test in mine for seed in test["seeds"]]
                    continue
                timing = "cached" if build.cached else f"{build.seconds:.0f} s, {build.cpu:.0f} s of CPU"
                log(f"BUILT      {build.label} ({timing})")
                # Start the top-level runs at once, ahead of the queued unit runs, because they are the longest
                pool = top_pool if build.top == TOP_BENCH else run_pool
                for test in mine:
                    limit = test["timeout"] or args.timeout
                    for seed in test["seeds"]:
                        pending.add(pool.submit(run_test, build, test, seed, root, limit))
                continue

            result = outcome
            timing = "(from make test)" if result["seconds"] is None else f"({result['seconds']:.1f} s)"
            label = "COVER-" if result["kind"] == "cover" else ""
            if result["kind"] == "line" and result["reason"] and os.path.exists(result["data"]):
                shapes.append(result)
            if not result["reason"]:
                log(f"{label}PASS {result['name']} {timing}")
                if result["kind"] == "line":
                    results.append(result)
                else:
                    for name, count in result["hits"].items():
                        hits[name] = hits.get(name, 0) + count
            elif result["kind"] == "line" and result["test"]["known_fail"]:
                known.append(result["name"])
                log(f"KNOWN-FAIL {result['name']} {timing}: {result['reason']}, not merged")
            else:
                failures.append(f"{label.lower()}{result['name']}: {result['reason']}")
                log(f"{label}FAIL {result['name']} {timing}: {result['reason']}, see {result['log']}")
    build_pool.shutdown()
    run_pool.shutdown()
    top_pool.shutdown()

    if line_tests and not results:
        log("coverage: no Verilator run passed, nothing to merge")
        sys.exit(1)

    # Merge the passing runs and write annotated sources beside the data
    merged = os.path.join(root, "merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    if results:
        log(f"coverage: merging {len(results)} runs")
        data = sorted(result["data"] for result in results)
        subprocess.run(["verilator_coverage", "--write", merged] + data, check=True)
        subprocess.run(["verilator_coverage", "--write-info", os.path.join(root, "merged.info"), merged],
                       check=True)
        annotated = os.path.join(root, "annotated")
        shutil.rmtree(annotated, ignore_errors=True)
        subprocess.run(["verilator_coverage", "--annotate", annotated, "--annotate-min", "1", merged],
                       check=True, stdout=subprocess.DEVNULL)
    with open(os.path.join(root, "failed_data.txt"), "w") as handle:
        handle.write("".join(result["data"] + "\n" for result in shapes))
    if not args.lines_only:
        write_cover(root, hits)
    with open(failed_runs, "w") as handle:
        handle.write("".join(failure + "\n" for failure in failures if not failure.startswith("cover-")))

    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    log(f"coverage: {sum(build.cpu for build in builds.values()):.0f} s of CPU in builds, "
        f"{usage.ru_utime + usage.ru_stime:.0f} s in all")
    if known:
        log(f"{len(known)} known-fail runs failed and were left out of the merge")
    for failure in failures:
        log(f"failed: {failure}")
    if args.lines_only:
        log(f"coverage: {len(results)} Verilator runs merged, {len(failures)} failed; "
            "the verdict follows with --report-only")
        sys.exit(1 if failures else 0)
    sys.exit(0 if report(root, rules, bin_rules, built_files, bool(cover_tests), failures) else 1)


if __name__ == "__main__":
    main()
