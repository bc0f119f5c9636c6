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
import time

BUILD_ERROR = 3
KNOWN_ISSUES = "doc/known_issues.rst"
TOP_LIST = "dv/top/tests.list"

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
                options = [word for word in options if word != "known-fail"]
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
                    "source": f"{path}:{number}",
                })
    return tests


def is_top_level(test):
    return test["source"].startswith(TOP_LIST + ":")


def run_one(test, seed, build, timeout):
    run_name = f"{test['name']}_s{seed}"
    out = os.path.join(build, run_name)
    shutil.rmtree(out, ignore_errors=True)
    os.makedirs(out)
    options = list(test["options"])
    if is_top_level(test):
        options.append("+cover_out=" + os.path.abspath(os.path.join(out, COVER_FILE)))
    command = ["tools/sim.sh", "--files", test["file_list"], "--top", test["top"],
               "--seed", str(seed), "--out", out, "--random-init"] + options
    start = time.monotonic()
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
        code = process.returncode
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        code = None
    seconds = time.monotonic() - start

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
    return {"run": run_name, "test": test, "reason": reason, "seconds": seconds, "log": log_path,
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
    parser.add_argument("--json", help="write the results to this file")
    args = parser.parse_args()

    tests = parse_lists(args.lists)
    if args.tests:
        wanted = [name for name in args.tests.split(",") if name]
        unknown = sorted(set(wanted) - {test["name"] for test in tests})
        if unknown:
            sys.exit("unknown test: " + ", ".join(unknown))
        tests = [test for test in tests if test["name"] in wanted]

    # Every known failure must be explained in the known issues
    known_issues = ""
    if os.path.exists(KNOWN_ISSUES):
        with open(KNOWN_ISSUES) as handle:
            known_issues = handle.read()
    unexplained = sorted({test["name"] for test in tests
                          if test["known_fail"] and test["name"] not in known_issues})

    runs = [(test, seed) for test in tests for seed in (test["seeds"][:1] if args.first_seed else test["seeds"])]
    print(f"running {len(runs)} runs of {len(tests)} tests on {args.jobs} jobs", flush=True)

    passed = failed = known = 0
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_one, test, seed, args.build, args.timeout) for test, seed in runs]
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            results.append(result)
            test = result["test"]
            timing = f"({result['seconds']:.1f} s)"
            if not result["reason"]:
                passed += 1
                note = "  [marked known-fail, now passes]" if test["known_fail"] else ""
                print(f"PASS       {result['run']} {timing}{note}", flush=True)
            elif test["known_fail"] and test["name"] not in unexplained:
                known += 1
                print(f"KNOWN-FAIL {result['run']} {timing}: {result['reason']}", flush=True)
            else:
                failed += 1
                print(f"FAIL       {result['run']} {timing}: {result['reason']}, see {result['log']}",
                      flush=True)

    if args.json:
        with open(args.json, "w") as handle:
            json.dump([{"run": result["run"], "test": result["test"]["name"], "reason": result["reason"],
                        "timeout": result["timeout"], "build_error": result["build_error"]}
                       for result in results], handle, indent=1)
    for name in unexplained:
        print(f"{name} is marked known-fail but {KNOWN_ISSUES} does not name it")
    if known:
        print(f"{known} known failures, listed in the known issues")
    print(f"{passed} passed, {failed} failed")
    if failed or not runs:
        sys.exit(1)


if __name__ == "__main__":
    main()
