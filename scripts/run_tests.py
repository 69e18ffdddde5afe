#!/usr/bin/env python3
# Verilator test runner

import argparse
import hashlib
import json
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

BUILD_FLAGS = ["--binary", "--assert", "--timing", "--x-assign", "unique",
               "--x-initial", "unique", "-Wno-fatal"]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]


def parse_list(path, root, seen=None):
    seen = set() if seen is None else seen
    real = os.path.realpath(os.path.join(root, path))
    if real in seen:
        sys.exit(f"error: {path} is included twice")
    seen.add(real)
    tests = []
    with open(real) as handle:
        for number, raw in enumerate(handle, 1):
            fields = raw.split()
            if not fields or fields[0].startswith("#"):
                continue

            # Follow an include
            if fields[0] == "include":
                if len(fields) != 2:
                    sys.exit(f"error: {path}:{number}: include takes one path")
                tests += parse_list(fields[1], root, seen)
                continue

            if len(fields) < 3:
                sys.exit(f"error: {path}:{number}: expected name, filelist and top")
            name, xfail = fields[0], fields[0].startswith("xfail:")
            if xfail:
                name = name[len("xfail:"):]
            tests.append({"name": name, "filelist": fields[1], "top": fields[2],
                          "plusargs": fields[3:], "xfail": xfail,
                          "where": f"{path}:{number}"})
    return tests


def build_dir(args, test):
    key = " ".join([test["filelist"], test["top"]] + BUILD_FLAGS
                   + (COVERAGE_FLAGS if args.coverage else []))
    digest = hashlib.sha1(key.encode()).hexdigest()[:10]
    return os.path.join(args.build_dir, f"{test['top']}_{digest}")


def run_logged(command, log_path, timeout, cwd):
    started = time.monotonic()
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(command) + "\n")
        log.flush()
        try:
            process = subprocess.run(command, cwd=cwd, stdout=log,
                                     stderr=subprocess.STDOUT, timeout=timeout)
            code = process.returncode
        except subprocess.TimeoutExpired:
            code = None
    return code, time.monotonic() - started


def build(args, key, directory):
    filelist, top = key
    log_path = os.path.join(directory, "build.log")
    os.makedirs(directory, exist_ok=True)
    command = (["verilator"] + BUILD_FLAGS
               + (COVERAGE_FLAGS if args.coverage else [])
               + ["-j", "1", "--top-module", top, "-f", filelist,
                  "-Mdir", directory, "-o", "V" + top])
    print(f"build {top} from {filelist} -> {directory}", flush=True)
    code, seconds = run_logged(command, log_path, args.build_timeout, args.root)
    if code == 0:
        status = "built"
    elif code is None:
        status = "build-timeout"
    else:
        status = "build-error"
    print(f"build {top} from {filelist}: {status} ({seconds:.0f} s)", flush=True)
    return status


def run_one(args, test, directory, index, total):
    log_path = os.path.join(args.log_dir, test["name"] + ".log")
    command = [os.path.abspath(os.path.join(directory, "V" + test["top"])),
               "+verilator+rand+reset+2", f"+verilator+seed+{args.seed}"]
    if args.coverage:
        data = os.path.abspath(os.path.join(args.build_dir, "data", test["name"] + ".dat"))
        os.makedirs(os.path.dirname(data), exist_ok=True)
        command.append(f"+verilator+coverage+file+{data}")
    command += test["plusargs"]
    code, seconds = run_logged(command, log_path, args.timeout, args.root)
    with open(log_path, errors="replace") as log:
        output = log.read()
    has_pass = re.search(r"^PASS", output, re.MULTILINE) is not None
    has_fail = re.search(r"^FAIL", output, re.MULTILINE) is not None
    if code is None:
        status, reason = "timeout", f"no exit after {args.timeout} s"
    elif code != 0:
        status, reason = "fail", f"exit code {code}"
    elif has_fail or not has_pass:
        status, reason = "fail", "FAIL printed" if has_fail else "no PASS line"
    else:
        status, reason = "pass", ""
    print(f"[{index}/{total}] {test['name']}: {status} ({seconds:.1f} s) {reason}",
          flush=True)
    return {"status": status, "reason": reason, "seconds": round(seconds, 1),
            "log": log_path}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--tests", default="")
    parser.add_argument("--build-dir", default="build/test")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--build-timeout", type=int, default=1800)
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--results", default="")
    args = parser.parse_args()
    args.build_dir = os.path.abspath(args.build_dir)
    args.log_dir = os.path.join(args.build_dir, "logs")
    os.makedirs(args.log_dir, exist_ok=True)

    # Read the test lists
    if not os.path.isfile(os.path.join(args.root, args.list)):
        sys.exit(f"error: {args.list} not found, so no test can run")
    tests = parse_list(args.list, args.root)
    names = [test["name"] for test in tests]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        sys.exit("error: tests listed twice: " + " ".join(duplicates))
    if args.tests:
        wanted = [name for name in args.tests.split(",") if name]
        missing = [name for name in wanted if name not in names]
        if missing:
            sys.exit("error: not in the test lists: " + " ".join(missing))
        tests = [test for test in tests if test["name"] in wanted]
    if not tests:
        sys.exit("error: the test lists hold no test")

    # Build each filelist and top once
    builds = {}
    for test in tests:
        builds.setdefault((test["filelist"], test["top"]), build_dir(args, test))
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {key: pool.submit(build, args, key, directory)
                   for key, directory in builds.items()}
        build_status = {key: future.result() for key, future in futures.items()}

    # Run every test
    results = {}
    runnable = []
    for test in tests:
        status = build_status[(test["filelist"], test["top"])]
        if status != "built":
            results[test["name"]] = {"status": status, "seconds": 0,
                                     "reason": "see build.log",
                                     "log": os.path.join(builds[(test["filelist"], test["top"])], "build.log")}
        else:
            runnable.append(test)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {test["name"]: pool.submit(run_one, args, test,
                                             builds[(test["filelist"], test["top"])],
                                             index, len(runnable))
                   for index, test in enumerate(runnable, 1)}
        for name, future in futures.items():
            results[name] = future.result()

    # Print the summary
    passed = failed = xfailed = xpassed = 0
    print(f"\n{'test':40} {'result':14} {'seconds':>8}  note")
    for test in tests:
        result = results[test["name"]]
        result["xfail"] = test["xfail"]
        ok = result["status"] == "pass"
        if test["xfail"]:
            label = "xpass" if ok else "xfail"
            xpassed += ok
            xfailed += not ok
        else:
            label = result["status"]
            passed += ok
            failed += not ok
        print(f"{test['name']:40} {label:14} {result['seconds']:>8}  {result['reason']}")
    print(f"\nknown issues: {xfailed} still failing, {xpassed} now passing")
    if xpassed:
        print("note: a known issue that passes can be taken off the xfail list")
    if args.results:
        with open(args.results, "w") as handle:
            json.dump(results, handle, indent=1)
    print(f"tests: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
