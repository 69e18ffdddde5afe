#!/usr/bin/env python3
# Murphi model runner

import argparse
import glob
import os
import re
import shutil
import subprocess
import sys
import time


def check_model(source, build_dir, threads, timeout):
    name = os.path.splitext(os.path.basename(source))[0]
    generated = os.path.join(build_dir, f"{name}.c")
    binary = os.path.join(build_dir, name)
    log_path = os.path.join(build_dir, f"{name}.log")
    started = time.monotonic()

    # Translate and compile
    steps = [["rumur", "--threads", str(threads), "--output", generated, source],
             ["gcc", "-O2", "-mcx16", "-o", binary, generated, "-lpthread"]]
    with open(log_path, "w") as log:
        for command in steps:
            if subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode != 0:
                return False, f"{command[0]} failed", time.monotonic() - started, log_path

    # Check, and pass only on the checker's own verdict
    with open(log_path, "a") as log:
        try:
            code = subprocess.run([binary], stdout=log, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return False, f"timed out after {timeout} s", time.monotonic() - started, log_path
    seconds = time.monotonic() - started
    with open(log_path, errors="replace") as handle:
        text = handle.read()
    states = re.findall(r"^\s*(\d+) states", text, re.MULTILINE)
    if code != 0 or "No error found" not in text:
        return False, f"exit {code}, no 'No error found' line", seconds, log_path

    # Fail on a cover point that was never hit
    with open(source) as handle:
        declared = len(re.findall(r"^\s*cover\b", handle.read(), re.MULTILINE))
    hits = [int(count) for count in re.findall(r"cover \".*\" hit (\d+) times", text)]
    if len(hits) != declared or 0 in hits:
        return False, f"{hits.count(0)} of {declared} cover points never hit", seconds, log_path
    return True, f"{states[-1] if states else 'unknown'} states", seconds, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--threads", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--build-dir", default="build/model")
    args = parser.parse_args()

    for tool in ("rumur", "gcc"):
        if shutil.which(tool) is None:
            sys.exit(f"model: {tool} not found on PATH, so nothing was checked")
    models = sorted(glob.glob("model/*.m"))
    if not models:
        sys.exit("model: no model/*.m found, so nothing was checked")
    os.makedirs(args.build_dir, exist_ok=True)

    # Check the models one after the other
    failed = 0
    started = time.monotonic()
    for source in models:
        name = os.path.splitext(os.path.basename(source))[0]
        print(f"model: {name} running with {args.threads} threads", flush=True)
        passed, note, seconds, log_path = check_model(source, args.build_dir, args.threads,
                                                      args.timeout)
        print(f"model: {name} {'PASS' if passed else 'FAIL'} in {seconds:.0f} s, {note}",
              flush=True)
        if not passed:
            failed += 1
            with open(log_path, errors="replace") as handle:
                for line in handle.readlines()[-12:]:
                    print(f"  {line.rstrip()}")
    print(f"model: {len(models) - failed} passed, {failed} failed, "
          f"{time.monotonic() - started:.0f} s wall clock")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
