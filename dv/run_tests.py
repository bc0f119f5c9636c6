#!/usr/bin/env python3
"""Run the tests of every dv/*/tests.list through tools/sim.sh."""

import argparse
import concurrent.futures
import glob
import json
import os
import shutil
import signal
import subprocess
import sys
import threading
import time

BUILD_ERROR = 3
KNOWN_ISSUES = "doc/known_issues.rst"
TOP_LIST = "dv/top/tests.list"
EXPECTED_SECONDS = "dv/expected_seconds.txt"

# Expected wall time of a run of a test that the table does not name
DEFAULT_SECONDS = 3
DEFAULT_TOP_SECONDS = 120

# A run's wall-clock limit must be this many times its expected seconds, because a loaded machine slows it
LIMIT_MARGIN = 3

# Seconds between reports of the runs still going
PROGRESS_INTERVAL = 60

# Files a run leaves beside its log: the verdict, and the cover points of a top-level test
RESULT_FILE = "result.txt"
COVER_FILE = "cover.txt"


def parse_lists(pattern):
    tests = []
    for path in sorted(glob.glob(pattern)):
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                words = line.split("#", 1)[0].split()
                if not words:
                    continue
                if len(words) < 4:
                    sys.exit(f"{path}:{number}: expected name, top, file list and seeds")
                name, top, file_list, seeds = words[:4]
                options = words[4:]
                known_fail = "known-fail" in options
                four_state = "four-state" in options
                options = [word for word in options if word not in ("known-fail", "four-state")]
                timeout = None
                for word in [word for word in options if word.startswith("timeout=")]:
                    timeout = int(word.split("=", 1)[1])
                    options.remove(word)
                for word in options:
                    if not word.startswith(("+", "-G")):
                        sys.exit(f"{path}:{number}: option {word} is neither +plusarg nor -GNAME=VALUE")
                tests.append({
                    "name": name,
                    "top": top,
                    "file_list": file_list,
                    "seeds": [int(seed) for seed in seeds.split(",")],
                    "options": options,
                    "known_fail": known_fail,
                    "four_state": four_state,
                    "timeout": timeout,
                    "source": f"{path}:{number}",
                })
    return tests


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


# The scripts that build and run every test, beside its own files
RUN_SCRIPTS = ["tools/sim.sh", __file__]


def run_inputs(test):
    """Newest change to the files a run depends on: its file list, testbench folder, test list and the
    scripts that run it."""
    folder = os.path.dirname(test["source"].split(":")[0])
    paths = list_files(test["file_list"]) + [os.path.join(folder, name) for name in os.listdir(folder)]
    paths += RUN_SCRIPTS
    return max(os.path.getmtime(path) for path in paths if os.path.isfile(path))


def stale_run(test, seed, runs):
    """Why a run of make test cannot stand for a new one, or an empty string when it can."""
    result = os.path.join(runs, f"{test['name']}_s{seed}", RESULT_FILE)
    if not os.path.exists(result):
        return "not run"
    if os.path.getmtime(result) < run_inputs(test):
        return "older than its sources"
    return ""


def read_expected_seconds(path):
    seconds = {}
    if not os.path.exists(path):
        return seconds
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) != 2 or not words[1].isdigit():
                sys.exit(f"{path}:{number}: expected a test name and whole seconds")
            seconds[words[0]] = int(words[1])
    return seconds


def expected_seconds(test, table):
    if test["name"] in table:
        return table[test["name"]]
    return DEFAULT_TOP_SECONDS if is_top_level(test) else DEFAULT_SECONDS


def limit_warnings(tests, table, default):
    """Name the tests whose expected seconds leave less than the margin to their wall-clock limit."""
    warnings = []
    for test in tests:
        limit = test["timeout"] or default
        seconds = expected_seconds(test, table)
        if seconds * LIMIT_MARGIN > limit:
            warnings.append(f"warning: {test['name']} is expected to take {seconds} s, over a third of its "
                            f"{limit} s limit; give it timeout={seconds * LIMIT_MARGIN} or more in {test['source']}")
    return warnings


def format_time(seconds):
    return f"{int(seconds) // 60}:{int(seconds) % 60:02d}"


def is_top_level(test):
    return test["source"].startswith(TOP_LIST + ":")


# Process groups of the runs still going, stopped when the runner itself is stopped
RUNNING_GROUPS = set()
GROUPS_LOCK = threading.Lock()


def stop_runs(signal_number, _frame):
    with GROUPS_LOCK:
        for group in RUNNING_GROUPS:
            try:
                os.killpg(group, signal.SIGKILL)
            except ProcessLookupError:
                pass
    print(f"stopped by signal {signal_number}, {len(RUNNING_GROUPS)} runs killed", flush=True)
    os._exit(128 + signal_number)


def wait_run(process, timeout):
    """Wait for a run and return its exit code (None after a time-out) and its CPU seconds."""
    timed_out = threading.Event()

    def expire():
        timed_out.set()
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    with GROUPS_LOCK:
        RUNNING_GROUPS.add(process.pid)
    timer = threading.Timer(timeout, expire)
    timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    with GROUPS_LOCK:
        RUNNING_GROUPS.discard(process.pid)
    code = None if timed_out.is_set() else process.returncode
    return code, usage.ru_utime + usage.ru_stime


def run_one(test, seed, build, timeout):
    run_name = f"{test['name']}_s{seed}"
    out = os.path.join(build, run_name)
    shutil.rmtree(out, ignore_errors=True)
    os.makedirs(out)
    options = list(test["options"])
    if is_top_level(test):
        options.append("+cover_out=" + os.path.abspath(os.path.join(out, COVER_FILE)))
    # A four-state run starts the design from unknown values, so that $isunknown checks can see them
    command = ["tools/sim.sh", "--files", test["file_list"], "--top", test["top"],
               "--seed", str(seed), "--out", out]
    if not test.get("four_state"):
        command.append("--random-init")
    command += options
    start = time.monotonic()
    output_path = os.path.join(out, "runner.log")
    with open(output_path, "wb") as output_file:
        process = subprocess.Popen(command, stdout=output_file, stderr=subprocess.STDOUT,
                                   start_new_session=True)
    code, cpu = wait_run(process, timeout)
    seconds = time.monotonic() - start
    with open(output_path, "rb") as output_file:
        output = output_file.read()

    log_path = os.path.join(out, "sim.log")
    log = ""
    if os.path.exists(log_path):
        with open(log_path, errors="replace") as handle:
            log = handle.read()
    lines = [line.strip() for line in log.splitlines()]
    test_passed = any(line.startswith("TEST PASSED") for line in lines)
    test_failed = any("TEST FAILED" in line for line in lines)

    # Judge the run: a pass needs exit 0, a TEST PASSED line and no TEST FAILED line
    if code is None:
        reason = f"wall-clock time-out after {timeout} s"
    elif code == BUILD_ERROR:
        reason = "no-build"
    elif code != 0:
        reason = f"simulator exit {code}"
    elif test_failed:
        reason = "TEST FAILED"
    elif not test_passed:
        reason = "no TEST PASSED line"
    else:
        reason = ""
    if code is not None and not os.path.exists(log_path):
        reason = "no log: " + output.decode(errors="replace").strip()[-200:]

    # Record the verdict last, so that a run cut short leaves none
    with open(os.path.join(out, RESULT_FILE), "w") as handle:
        handle.write(f"FAIL {reason}\n" if reason else "PASS\n")
    return {"run": run_name, "test": test, "reason": reason, "seconds": seconds, "cpu": cpu, "log": log_path,
            "timeout": code is None, "build_error": code == BUILD_ERROR}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tests", default="", help="comma-separated test names (default: all)")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--build", default="build/test", help="folder for the runs")
    parser.add_argument("--lists", default="dv/*/tests.list")
    parser.add_argument("--timeout", type=int, default=int(os.environ.get("TEST_TIMEOUT", "900")),
                        help="wall-clock seconds a run")
    parser.add_argument("--first-seed", action="store_true", help="run each test's first seed only")
    parser.add_argument("--seeds", default="", help="comma-separated seeds that replace every test's own")
    parser.add_argument("--json", help="write the results to this file")
    parser.add_argument("--expected", default=EXPECTED_SECONDS, help="table of expected seconds a run")
    args = parser.parse_args()
    signal.signal(signal.SIGTERM, stop_runs)
    signal.signal(signal.SIGINT, stop_runs)

    tests = parse_lists(args.lists)
    if args.tests:
        wanted = [name for name in args.tests.split(",") if name]
        unknown = sorted(set(wanted) - {test["name"] for test in tests})
        if unknown:
            sys.exit("unknown test: " + ", ".join(unknown))
        tests = [test for test in tests if test["name"] in wanted]
    if args.seeds:
        for test in tests:
            test["seeds"] = [int(seed) for seed in args.seeds.split(",") if seed]

    # Every known failure must be explained in the known issues
    known_issues = ""
    if os.path.exists(KNOWN_ISSUES):
        with open(KNOWN_ISSUES) as handle:
            known_issues = handle.read()
    unexplained = sorted({test["name"] for test in tests
                          if test["known_fail"] and test["name"] not in known_issues})

    # Start the longest runs first, from the declared expected seconds, so that none starts late
    table = read_expected_seconds(args.expected)
    runs = [(test, seed) for test in tests for seed in (test["seeds"][:1] if args.first_seed else test["seeds"])]
    runs.sort(key=lambda run: -expected_seconds(run[0], table))
    total_expected = sum(expected_seconds(test, table) for test, _ in runs)
    print(f"running {len(runs)} runs of {len(tests)} tests on {args.jobs} jobs, "
          f"{format_time(total_expected)} of runs expected", flush=True)
    for test, seed in runs[:args.jobs]:
        print(f"  {test['name']}_s{seed}: {expected_seconds(test, table)} s expected", flush=True)
    for warning in limit_warnings(tests, table, args.timeout):
        print(warning, flush=True)

    passed = failed = known = 0
    results = []
    started = time.monotonic()
    running = {}
    lock = threading.Lock()

    def start_run(test, seed):
        with lock:
            running[f"{test['name']}_s{seed}"] = time.monotonic()
        try:
            return run_one(test, seed, args.build, test["timeout"] or args.timeout)
        finally:
            with lock:
                running.pop(f"{test['name']}_s{seed}", None)

    reported = started
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        pending = [pool.submit(start_run, test, seed) for test, seed in runs]
        while pending:
            done, waiting = concurrent.futures.wait(pending, timeout=PROGRESS_INTERVAL,
                                                    return_when=concurrent.futures.FIRST_COMPLETED)
            pending = [future for future in pending if future in waiting]
            now = time.monotonic()
            elapsed = format_time(now - started)

            # Name the runs still going once a minute
            if now - reported >= PROGRESS_INTERVAL:
                reported = now
                with lock:
                    going = ", ".join(f"{name} {now - begin:.0f} s" for name, begin in sorted(running.items()))
                print(f"[{elapsed}] {len(results) + len(done)} of {len(runs)} done, running: {going}", flush=True)

            for future in done:
                result = future.result()
                results.append(result)
                test = result["test"]
                count = f"[{elapsed} {len(results)}/{len(runs)}]"
                timing = f"({result['seconds']:.1f} s, {result['cpu']:.1f} s CPU)"

                # A time-out or a failed build is a failure even for a test marked known-fail
                if not result["reason"]:
                    passed += 1
                    note = "  [marked known-fail, now passes]" if test["known_fail"] else ""
                    print(f"{count} PASS       {result['run']} {timing}{note}", flush=True)
                elif (test["known_fail"] and test["name"] not in unexplained and not result["timeout"]
                      and not result["build_error"]):
                    known += 1
                    print(f"{count} KNOWN-FAIL {result['run']} {timing}: {result['reason']}", flush=True)
                else:
                    failed += 1
                    print(f"{count} FAIL       {result['run']} {timing}: {result['reason']}, see {result['log']}",
                          flush=True)

    if args.json:
        with open(args.json, "w") as handle:
            json.dump([{"run": result["run"], "test": result["test"]["name"], "reason": result["reason"],
                        "seconds": round(result["seconds"], 1), "cpu": round(result["cpu"], 1),
                        "timeout": result["timeout"], "build_error": result["build_error"]}
                       for result in results], handle, indent=1)
    for name in unexplained:
        print(f"{name} is marked known-fail but {KNOWN_ISSUES} does not name it")
    if known:
        print(f"{known} known failures, listed in the known issues")
    longest = sorted(results, key=lambda result: -result["seconds"])[:5]
    print("longest runs: " + ", ".join(f"{result['run']} {result['seconds']:.0f} s" for result in longest))
    print(f"CPU time of the runs {format_time(sum(result['cpu'] for result in results))}")
    print(f"test stage wall time {format_time(time.monotonic() - started)}")
    print(f"{passed} passed, {failed} failed")
    if failed or not runs:
        sys.exit(1)


if __name__ == "__main__":
    main()
