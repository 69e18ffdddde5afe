#!/usr/bin/env python3
# SymbiYosys job runner

import argparse
import concurrent.futures
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import time

# Start the longest tasks first. Seconds from the last measured run of each task on the build
# machine; a task not listed is taken as short.
EXPECTED_SECONDS = {
    # ABC's PDR under sby's anytime schedule times out each property by the clock, so these
    # two tasks vary with the load: 44 s to 539 s and 564 s to 3,515 s seen here (longest given)
    "slv_qos_progress/progress": 3515,
    "slv_qos_progress/reserve": 539,
    "slv_trk_order/prove": 1470,
    "slv_owner/prove": 1050,
    "slv_owner/cover": 630,
    "slv_hport_tags/prove": 470,
    "slv_owner/move": 220,
    "slv_owner/move_cover": 200,
    "slv_sf_inclusion/prove": 170,
    "slv_sf_inclusion/cover": 100,
}


def read_tasks(path):
    tasks, section = [], None
    with open(path) as handle:
        for raw in handle:
            line = raw.strip()
            heading = re.fullmatch(r"\[(\w+)\]", line)
            if heading:
                section = heading.group(1)
            elif section == "tasks" and line and not line.startswith("#"):
                tasks.append(line.split()[0])
    return tasks or [None]


def run_task(job_path, task, build_dir, timeout):
    job = os.path.splitext(os.path.basename(job_path))[0]
    name = f"{job}_{task}" if task else job
    workdir = os.path.join(build_dir, name)
    log_path = os.path.join(build_dir, f"{name}.log")
    shutil.rmtree(workdir, ignore_errors=True)
    command = ["sby", "-f", "-j", "1", "--prefix", os.path.join(build_dir, job), job_path]
    if task:
        command.append(task)

    # Give the task its own process group, so a time-out ends its solvers too
    started = time.monotonic()
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
            note = ""
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code, note = None, f"timed out after {timeout} s"
    seconds = time.monotonic() - started

    # Pass only on exit 0 with PASS in the task's status file
    status = ""
    status_path = os.path.join(workdir, "status")
    if os.path.exists(status_path):
        with open(status_path) as handle:
            words = handle.read().split()
            status = words[0] if words else ""
    passed = code == 0 and status == "PASS"
    if not note:
        note = f"status {status or 'missing'}, exit {code}"
    summary = []
    with open(log_path, errors="replace") as handle:
        for line in handle:
            if re.search(r"summary: (engine|Elapsed|successful|counterexample|failed|cover)"
                         r"|Reached cover|Unreached cover|Assert failed|ERROR", line):
                summary.append(line.rstrip())
    return {"name": name, "passed": passed, "seconds": seconds, "note": note,
            "summary": summary[-8:], "log": log_path}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--build-dir", default="build/formal")
    parser.add_argument("--only", default="", help="comma-separated job or job/task names")
    args = parser.parse_args()

    for tool in ("sby", "yosys", "yosys-abc", "yices-smt2", "bitwuzla"):
        if shutil.which(tool) is None:
            sys.exit(f"formal: {tool} not found on PATH, so nothing was proved")
    jobs = sorted(glob.glob("formal/*.sby"))
    if not jobs:
        sys.exit("formal: no formal/*.sby job found, so nothing was proved")

    # List every task, longest expected first
    wanted = [item for item in args.only.split(",") if item]
    work = []
    for job_path in jobs:
        job = os.path.splitext(os.path.basename(job_path))[0]
        for task in read_tasks(job_path):
            key = f"{job}/{task}" if task else job
            if wanted and job not in wanted and key not in wanted:
                continue
            work.append((EXPECTED_SECONDS.get(key, 0), job_path, task))
    if not work:
        sys.exit(f"formal: no task matches {args.only}")
    work.sort(key=lambda item: -item[0])
    os.makedirs(args.build_dir, exist_ok=True)
    print(f"formal: {len(work)} tasks of {len(jobs)} jobs, {args.jobs} at a time, "
          f"{args.timeout} s limit each", flush=True)

    # Run the tasks, one core each
    started = time.monotonic()
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = []
        for _, job_path, task in work:
            futures.append(pool.submit(run_task, job_path, task, args.build_dir, args.timeout))
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            results.append(result)
            label = "PASS" if result["passed"] else "FAIL"
            print(f"formal: {result['name']} {label} in {result['seconds']:.0f} s", flush=True)
            if not result["passed"]:
                print(f"formal: {result['name']} {result['note']}, log {result['log']}")
                for line in result["summary"]:
                    print(f"  {line}")

    # Summarize
    print(f"\n{'task':32} {'result':6} {'seconds':>8}")
    for result in sorted(results, key=lambda item: item["name"]):
        label = "PASS" if result["passed"] else "FAIL"
        print(f"{result['name']:32} {label:6} {result['seconds']:8.0f}")
    failed = sum(not result["passed"] for result in results)
    print(f"formal: {len(results) - failed} passed, {failed} failed, "
          f"{time.monotonic() - started:.0f} s wall clock")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
