#!/usr/bin/env python3
"""Line and branch coverage of the RTL in Verilator."""

import argparse
import collections
import concurrent.futures
import fnmatch
import glob
import hashlib
import os
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "dv"))
from run_tests import parse_lists  # noqa: E402

TARGET = 90.0
EXCLUDE_FILE = "dv/coverage_exclude.txt"

# Keep the C++ at -O1, because builds outweigh runs here and -march=native is never safe
VERILATOR_OPTIONS = [
    "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-CFLAGS", "-O1",
    "-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_SLOW=-O1", "-MAKEFLAGS", "OPT_GLOBAL=-O1",
]


def log(message):
    print(message, flush=True)


def list_files(file_list, seen=None):
    seen = set() if seen is None else seen
    files = [file_list]
    with open(file_list) as handle:
        words = handle.read().split()
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F"):
            index += 1
            if words[index] not in seen:
                seen.add(words[index])
                files += list_files(words[index], seen)
        elif not word.startswith(("-", "+", "//")):
            files.append(word)
        index += 1
    return files


def verilator_version():
    result = subprocess.run(["verilator", "--version"], capture_output=True, text=True)
    return result.stdout.strip()


class Build:
    def __init__(self, top, file_list, parameters, root):
        self.top = top
        self.file_list = file_list
        self.parameters = parameters
        unit = os.path.basename(os.path.dirname(file_list))
        label = "_".join([unit, top] + [word[2:].replace("=", "") for word in parameters])
        self.directory = os.path.join(root, "obj", label)
        self.binary = os.path.join(self.directory, "V" + top)
        self.error = ""
        self.cached = False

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
            code = subprocess.run(self.command(threads), stdout=handle, stderr=subprocess.STDOUT).returncode
        if code != 0 or not os.path.exists(self.binary):
            self.error = f"Verilator exit {code}, see {build_log}"
            return self
        with open(stamp, "w") as handle:
            handle.write(digest + "\n")
        return self


def run_test(build, test, seed, root, timeout, lock):
    name = f"{test['name']}_s{seed}"
    out = os.path.join(root, "runs", name)
    shutil.rmtree(out, ignore_errors=True)
    os.makedirs(out)
    data = os.path.join(out, "coverage.dat")
    plusargs = [word for word in test["options"] if word.startswith("+")]
    command = [build.binary, f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
               f"+verilator+coverage+file+{data}"] + plusargs
    run_log = os.path.join(out, "sim.log")

    # Tests of one top and seed draw the same case file names, so they take turns
    start = time.monotonic()
    with lock, open(run_log, "w") as handle:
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
    if code is None:
        reason = f"wall-clock time-out after {timeout} s"
    elif code != 0:
        reason = f"exit {code}"
    elif any("TEST FAILED" in line for line in lines):
        reason = "TEST FAILED"
    elif not any(line.startswith("TEST PASSED") for line in lines):
        reason = "no TEST PASSED line"
    elif not os.path.exists(data):
        reason = "no coverage data"
    else:
        reason = ""
    return {"name": name, "test": test, "reason": reason, "seconds": seconds, "log": run_log, "data": data}


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split(None, 1)
            if not words:
                continue
            if len(words) < 2:
                sys.exit(f"{path}:{number}: an exclusion needs a reason")
            pattern, _, lines = words[0].partition(":")
            first, _, last = lines.partition("-")
            span = (int(first), int(last or first)) if first else None
            rules.append((pattern, span))
    return rules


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


def unmeasured_files(points, rules, design="rtl/mcx_top.f"):
    """List the design's own files that no build placed a point in."""
    if not os.path.exists(design):
        return []
    seen = {place[0] for place in points}
    return [path for path in list_files(design)
            if path.endswith(".sv") and path not in seen and not excluded(rules, path)
            and not path.startswith(("rtl/if/", "rtl/pkg/")) and not path.endswith("_pkg.sv")]


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "(rtl)"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(line_hits, branches, user, out):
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
    table = [f"{'unit':<10} {'lines':>16} {'line %':>7} {'branches':>16} {'branch %':>8}"]
    for unit in sorted(units):
        hit, count, branch_hit, branch_count = units[unit]
        table.append(f"{unit:<10} {hit:>7} of {count:<5} {percent(hit, count):>7.1f} "
                     f"{branch_hit:>7} of {branch_count:<5} {percent(branch_hit, branch_count):>8.1f}")
    table.append(f"{'total':<10} {total[0]:>7} of {total[1]:<5} {percent(total[0], total[1]):>7.1f} "
                 f"{total[2]:>7} of {total[3]:<5} {percent(total[2], total[3]):>8.1f}")

    # List the files with the most missed lines, with the lines themselves
    holes = ["", "largest uncovered areas (missed lines, missed branches, file)"]
    for missed, missed_branches, path, numbers in sorted(gaps, reverse=True)[:15]:
        holes.append(f"{missed:>6} {missed_branches:>6}  {path}  {ranges(numbers)}")

    covers = ["", f"cover points: {sum(1 for count in user.values() if count)} of {len(user)} hit"]
    for (path, line, comment), count in sorted(user.items()):
        if not count:
            covers.append(f"  never hit: {path}:{line} {comment}")

    text = "\n".join(table + holes + covers) + "\n"
    with open(os.path.join(out, "summary.txt"), "w") as handle:
        handle.write(text)
    log(text)
    return percent(total[0], total[1]), percent(total[2], total[3])


def ranges(numbers):
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    text = ",".join(f"{first}" if first == last else f"{first}-{last}" for first, last in spans)
    return text if len(text) < 100 else text[:97] + "..."


def summary(root, rules):
    points = read_points(os.path.join(root, "merged.dat"))

    # Count the points of failing runs as missed, so a unit that only failing runs reach is not left out
    failed = os.path.join(root, "failed_data.txt")
    if os.path.exists(failed):
        with open(failed) as handle:
            for path in handle.read().split():
                if os.path.exists(path):
                    for place in read_points(path):
                        points.setdefault(place, 0)

    line_percent, branch_percent = report(*summarize(points, rules), root)
    unmeasured = unmeasured_files(points, rules)
    if unmeasured:
        log(f"{len(unmeasured)} design files have no coverage point: " + " ".join(unmeasured))
    return line_percent, branch_percent


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--build", default="build/coverage", help="folder for builds, runs and reports")
    parser.add_argument("--lists", default="dv/*/tests.list")
    parser.add_argument("--tests", default="", help="comma-separated test names (default: all)")
    parser.add_argument("--timeout", type=int, default=int(os.environ.get("TEST_TIMEOUT", "900")),
                        help="wall-clock seconds a run")
    parser.add_argument("--report-only", action="store_true", help="summarize the last merged data again")
    args = parser.parse_args()

    root = args.build
    merged = os.path.join(root, "merged.dat")
    rules = read_exclusions(EXCLUDE_FILE)
    if args.report_only:
        line_percent, branch_percent = summary(root, rules)
        sys.exit(0 if min(line_percent, branch_percent) >= TARGET else 1)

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

    # Group the tests by the build they need
    builds = {}
    for test in tests:
        parameters = tuple(word for word in test["options"] if word.startswith("-G"))
        key = (test["top"], test["file_list"], parameters)
        if key not in builds:
            builds[key] = Build(test["top"], test["file_list"], list(parameters), root)
        test["build"] = builds[key]
    runs = sum(len(test["seeds"]) for test in tests)
    log(f"coverage: {len(builds)} builds, {runs} runs of {len(tests)} tests on {args.jobs} jobs")

    version = verilator_version()
    locks = collections.defaultdict(threading.Lock)
    failures = []
    known = []
    results = []
    shapes = []
    build_pool = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2))
    run_pool = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs))

    # Build the largest file lists first, the largest on every core, and start each build's runs once it is ready
    order = sorted(builds.values(), key=lambda build: -len(list_files(build.file_list)))
    pending = {build_pool.submit(build.run, version, args.jobs if index == 0 else 2)
               for index, build in enumerate(order)}
    while pending:
        done, pending = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
        for future in done:
            outcome = future.result()
            if isinstance(outcome, Build):
                build = outcome
                mine = [test for test in tests if test["build"] is build]
                label = os.path.basename(build.directory)
                if build.error:
                    log(f"NO-BUILD   {label}: {build.error}")
                    failures += [f"{test['name']}_s{seed}: no build" for test in mine for seed in test["seeds"]]
                    continue
                log(f"BUILT      {label}{' (cached)' if build.cached else ''}")
                for test in mine:
                    for seed in test["seeds"]:
                        lock = locks[(build.top, build.file_list, seed)]
                        pending.add(run_pool.submit(run_test, build, test, seed, root, args.timeout, lock))
                continue

            result = outcome
            if result["reason"] and os.path.exists(result["data"]):
                shapes.append(result)
            timing = f"({result['seconds']:.1f} s)"
            if not result["reason"]:
                results.append(result)
                log(f"PASS       {result['name']} {timing}")
            elif result["test"]["known_fail"]:
                known.append(result["name"])
                log(f"KNOWN-FAIL {result['name']} {timing}: {result['reason']}, not merged")
            else:
                failures.append(f"{result['name']}: {result['reason']}")
                log(f"FAIL       {result['name']} {timing}: {result['reason']}, see {result['log']}")
    build_pool.shutdown()
    run_pool.shutdown()

    if not results:
        log("coverage: no run passed, nothing to merge")
        sys.exit(1)

    # Merge the passing runs and write annotated sources beside the data
    log(f"coverage: merging {len(results)} runs")
    data = sorted(result["data"] for result in results)
    subprocess.run(["verilator_coverage", "--write", merged] + data, check=True)
    subprocess.run(["verilator_coverage", "--write-info", os.path.join(root, "merged.info"), merged], check=True)
    annotated = os.path.join(root, "annotated")
    shutil.rmtree(annotated, ignore_errors=True)
    subprocess.run(["verilator_coverage", "--annotate", annotated, "--annotate-min", "1", merged],
                   check=True, stdout=subprocess.DEVNULL)

    with open(os.path.join(root, "failed_data.txt"), "w") as handle:
        handle.write("".join(result["data"] + "\n" for result in shapes))
    line_percent, branch_percent = summary(root, rules)
    if known:
        log(f"{len(known)} known-fail runs failed and were left out of the merge")
    for failure in failures:
        log(f"failed: {failure}")
    verdict = failures == [] and line_percent >= TARGET and branch_percent >= TARGET
    log(f"coverage: lines {line_percent:.1f} %, branches {branch_percent:.1f} %, target {TARGET:.0f} %, "
        f"{len(failures)} failed runs: {'PASS' if verdict else 'FAIL'}")
    sys.exit(0 if verdict else 1)


if __name__ == "__main__":
    main()
