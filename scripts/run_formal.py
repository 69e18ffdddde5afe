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

# Task table: the forms that run the task, its limit and its expected time
# "full" is make formal and "ci" is make formal-ci. The expected time is the CPU seconds of the
# task and its solvers, measured two tasks at a time on the 8-core build machine at a load
# average of about 19 (the tracker prove task at 12 to 14), and orders the tasks longest first.
# The limit is wall-clock seconds, about three times the expected time rounded up to a minute and
# at least 120 s, and a task that reaches it fails. The two PDR tasks of the grant stage keep the
# hour they had before, and the two of the token bucket have ten minutes, because their time
# follows the machine's load.
TASKS = {
    # task                                 forms            limit  expected
    "slv_qos_progress/progress":           (("full",),       3600,   219),
    "slv_qos_progress/reserve":            (("full",),       3600,    30),
    "slv_qos_progress/progress_induction": (("full", "ci"),   120,    14),
    "slv_qos_progress/reserve_induction":  (("full", "ci"),   120,     3),
    "slv_qos_progress/cover":              (("full", "ci"),   120,     2),
    "slv_qos_bucket/refill":               (("full", "ci"),   600,    35),
    "slv_qos_bucket/bound":                (("full", "ci"),   600,     4),
    "slv_qos_bucket/tracker":              (("full", "ci"),   180,    29),
    "slv_qos_bucket/cover":                (("full", "ci"),   120,     1),
    "slv_trk_order/prove":                 (("full", "ci"),  3360,  1121),
    "slv_trk_order/cover":                 (("full", "ci"),   120,    14),
    "slv_owner/prove":                     (("full", "ci"),  3240,  1062),
    "slv_owner/move":                      (("full", "ci"),   360,   118),
    "slv_owner/move_cover":                (("full", "ci"),   300,    97),
    "slv_owner/cover":                     (("full", "ci"),   840,   265),
    "slv_hport_tags/prove":                (("full", "ci"),   660,   204),
    "slv_hport_tags/cover":                (("full", "ci"),   120,     8),
    "slv_sf_inclusion/prove":              (("full", "ci"),   240,    76),
    "slv_sf_inclusion/narrow":             (("full", "ci"),   120,    39),
    "slv_sf_inclusion/cover":              (("full", "ci"),   180,    60),
    "slv_sf_inclusion/narrow_cover":       (("full", "ci"),   120,    31),
    "slv_sf_walk/prove":                   (("full", "ci"),   120,     1),
    "slv_sf_walk/sets8":                   (("full", "ci"),   120,     1),
    "slv_sf_walk/cover":                   (("full", "ci"),   120,     2),
    "slv_sf_walk/reset":                   (("full", "ci"),   120,     1),
    "slv_sf_walk/reset_sets8":             (("full",),        720,   125),
    "slv_sf_walk/reset_cover":             (("full", "ci"),   120,     3),
    "slv_sf_walk/sets8_induction":         (("full", "ci"),   120,     2),
    "slv_sf_walk/reset_induction":         (("full", "ci"),   120,     2),
    "slv_sf_walk/reset_sets8_induction":   (("full", "ci"),   120,     8),
    "slv_sf_walk/reset_sets16_induction":  (("full", "ci"),   120,    25),
    "slv_dbuf_slots/prove":                (("full", "ci"),   120,     8),
    "slv_dbuf_slots/cover":                (("full", "ci"),   120,     3),
    "slv_rr_bound/n2":                     (("full", "ci"),   120,     1),
    "slv_rr_bound/n3":                     (("full", "ci"),   120,     1),
    "slv_rr_bound/n4":                     (("full", "ci"),   120,     1),
    "slv_rr_bound/n12":                    (("full", "ci"),   120,     1),
    "slv_pick_equiv/n4":                   (("full", "ci"),   120,     1),
    "slv_pick_equiv/n8":                   (("full", "ci"),   120,     1),
    "slv_pick_equiv/n16":                  (("full", "ci"),   120,     1),
    "slv_pick_equiv/n32":                  (("full", "ci"),   120,     1),
    "slv_pick_equiv/n64":                  (("full", "ci"),   120,     2),
    "slv_pick_equiv/n128":                 (("full", "ci"),   120,     3),
}

TOOLS = ("sby", "yosys", "yosys-abc", "yices-smt2", "bitwuzla")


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


def wait_with_limit(process, limit):
    # Reap the task with wait4, so that its rusage includes every solver that sby waited for
    deadline = time.monotonic() + limit
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, usage.ru_utime + usage.ru_stime
        if time.monotonic() >= deadline:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None, None
        time.sleep(0.5)


def run_task(job_path, job, task, build_dir, limit):
    name = f"{job}_{task}" if task else job
    workdir = os.path.join(build_dir, name)
    log_path = os.path.join(build_dir, f"{name}.log")
    shutil.rmtree(workdir, ignore_errors=True)

    # Give each task its own folder and status database
    # Tasks of one job that share sby's default database can fail at start-up with an SQLite
    # I/O error when they open it at the same moment.
    command = ["sby", "-f", "-j", "1", "-d", workdir, job_path]
    if task:
        command.append(task)

    # Run in a new process group, so that a time-out ends the solvers too
    print(f"formal: {name} started, limit {limit} s", flush=True)
    started = time.monotonic()
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        code, cpu = wait_with_limit(process, limit)
    seconds = time.monotonic() - started

    # Pass only on exit 0 with PASS in the task's status file
    status = ""
    status_path = os.path.join(workdir, "status")
    if os.path.exists(status_path):
        with open(status_path) as handle:
            words = handle.read().split()
            status = words[0] if words else ""
    passed = code == 0 and status == "PASS"
    if code is None:
        note = f"reached its limit of {limit} s"
    else:
        note = f"status {status or 'missing'}, exit {code}"
    summary = []
    with open(log_path, errors="replace") as handle:
        for line in handle:
            if re.search(r"summary: (engine|Elapsed|successful|counterexample|failed|cover)"
                         r"|Reached cover|Unreached cover|Assert failed|ERROR", line):
                summary.append(line.rstrip())
    return {"name": name, "passed": passed, "seconds": seconds, "cpu": cpu, "limit": limit,
            "note": note, "summary": summary[-8:], "log": log_path}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--form", choices=("full", "ci"), default="full")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--build-dir", default="build/formal")
    parser.add_argument("--only", default="", help="comma-separated job or job/task names")
    args = parser.parse_args()

    for tool in TOOLS:
        if shutil.which(tool) is None:
            sys.exit(f"formal: {tool} not found on PATH, so nothing was proved")
    jobs = sorted(glob.glob("formal/*.sby"))
    if not jobs:
        sys.exit("formal: no formal/*.sby job found, so nothing was proved")

    # Match the jobs' tasks against the table
    found = set()
    unlisted = []
    for job_path in jobs:
        job = os.path.splitext(os.path.basename(job_path))[0]
        for task in read_tasks(job_path):
            key = f"{job}/{task}" if task else job
            found.add(key)
            if key not in TASKS:
                unlisted.append(key)
    missing = sorted(set(TASKS) - found)
    if unlisted or missing:
        for key in unlisted:
            print(f"formal: {key} has no limit in the task table")
        for key in missing:
            print(f"formal: {key} is in the task table but in no job")
        sys.exit("formal: the task table and formal/*.sby disagree, so nothing was proved")

    # List the tasks of the form, longest expected first
    wanted = [item for item in args.only.split(",") if item]
    known = set(TASKS) | {key.partition("/")[0] for key in TASKS}
    unknown = [item for item in wanted if item not in known]
    if unknown:
        sys.exit(f"formal: no job or task named {', '.join(unknown)}")
    work = []
    for key, (forms, limit, expected) in TASKS.items():
        job, _, task = key.partition("/")
        if args.form not in forms:
            continue
        if wanted and job not in wanted and key not in wanted:
            continue
        work.append((expected, limit, os.path.join("formal", f"{job}.sby"), job, task or None))
    if not work:
        sys.exit(f"formal: no {args.form} task matches {args.only}")
    work.sort(key=lambda item: -item[0])
    os.makedirs(args.build_dir, exist_ok=True)
    print(f"formal: {len(work)} tasks of the {args.form} form, {args.jobs} at a time, "
          f"expected {sum(item[0] for item in work)} CPU seconds", flush=True)

    # Run the tasks, one core each
    started = time.monotonic()
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = []
        for expected, limit, job_path, job, task in work:
            futures.append(pool.submit(run_task, job_path, job, task, args.build_dir, limit))
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            results.append(result)
            label = "PASS" if result["passed"] else "FAIL"
            cpu = "-" if result["cpu"] is None else f"{result['cpu']:.0f}"
            print(f"formal: {result['name']} {label} in {result['seconds']:.0f} s, "
                  f"{cpu} CPU s, limit {result['limit']} s", flush=True)
            if not result["passed"]:
                print(f"formal: {result['name']} {result['note']}, log {result['log']}")
                for line in result["summary"]:
                    print(f"  {line}")

    # Summarize
    print(f"\n{'task':38} {'result':6} {'seconds':>8} {'CPU s':>8} {'limit':>6}")
    for result in sorted(results, key=lambda item: item["name"]):
        label = "PASS" if result["passed"] else "FAIL"
        cpu = "-" if result["cpu"] is None else f"{result['cpu']:.0f}"
        print(f"{result['name']:38} {label:6} {result['seconds']:8.0f} {cpu:>8} "
              f"{result['limit']:6}")
    failed = sum(not result["passed"] for result in results)
    cpu_total = sum(result["cpu"] or 0 for result in results)
    print(f"formal: {len(results) - failed} passed, {failed} failed, "
          f"{time.monotonic() - started:.0f} s wall clock, {cpu_total:.0f} CPU s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
