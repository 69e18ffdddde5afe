#!/usr/bin/env python3
# Verilator test runner

import argparse
import hashlib
import heapq
import json
import math
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
import traceback

VERILATE_FLAGS = ["--main", "--exe", "--timing", "--assert", "--x-assign", "unique",
                  "--x-initial", "unique", "-Wno-fatal"]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "dv/coverage_off.vlt"]
# Cover points are bound into the top-level testbench only, because they watch slv_top
COVER_POINT_LIST = "dv/cov/cov.f"
COVER_POINT_TOPS = ("slv_tb",)
# Most runs last seconds, so most models are compiled without optimisation. The top-level
# models that serve the long random and directed tests get -O1 on the code the simulation
# spends its time in. OBJCACHE is cleared so that no object compiled from other sources is
# ever reused.
MAKE_FLAGS = {"short": ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O0", "OBJCACHE="],
              "long": ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1", "OBJCACHE="]}
LONG_RUN_LISTS = ("dv/tb/tb_full_small.f", "dv/tb/tb_reduced_small.f", "dv/tb/tb_full.f")
# Generated C++ that one compiler process is given before a build asks for another
BYTES_PER_BUILD_JOB = 4_000_000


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


def read_tests(root, list_path, wanted=""):
    if not os.path.isfile(os.path.join(root, list_path)):
        sys.exit(f"error: {list_path} not found, so no test can run")
    tests = parse_list(list_path, root)
    names = [test["name"] for test in tests]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        sys.exit("error: tests listed twice: " + " ".join(duplicates))
    if wanted:
        wanted = [name for name in wanted.split(",") if name]
        missing = [name for name in wanted if name not in names]
        if missing:
            sys.exit("error: not in the test lists: " + " ".join(missing))
        tests = [test for test in tests if test["name"] in wanted]
    if not tests:
        sys.exit("error: the test lists hold no test")
    return tests


def source_bytes(filelist, root, seen=None):
    # Estimate Verilator's work from the size of the sources a file list names
    seen = set() if seen is None else seen
    path = os.path.join(root, filelist)
    if path in seen or not os.path.isfile(path):
        return 0
    seen.add(path)
    with open(path) as handle:
        tokens = handle.read().split()
    total = 0
    for index, token in enumerate(tokens):
        if token == "-f" and index + 1 < len(tokens):
            total += source_bytes(tokens[index + 1], root, seen)
        elif re.search(r"\.(sv|v|svh|vh)$", token) and os.path.isfile(os.path.join(root, token)):
            total += os.path.getsize(os.path.join(root, token))
    return total


def kill_group(process_id, expired):
    expired.set()
    try:
        os.killpg(process_id, signal.SIGKILL)
    except ProcessLookupError:
        pass


def run_logged(command, log_path, timeout, cwd, append=False, extra_env=None):
    """Return the exit code (None after a time-out), wall seconds and CPU seconds."""
    started = time.monotonic()
    env = dict(os.environ, **(extra_env or {}))
    with open(log_path, "a" if append else "w") as log:
        log.write("$ " + " ".join(command) + "\n")
        log.flush()

        # Kill the whole process group on a time-out, compilers included
        process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                   env=env, start_new_session=True)
        expired = threading.Event()
        timer = threading.Timer(timeout, kill_group, (process.pid, expired))
        timer.start()

        # Reap the child with wait4, whose CPU time includes every process it waited for
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
        code = None if expired.is_set() else process.returncode
    return code, time.monotonic() - started, usage.ru_utime + usage.ru_stime


class Scheduler:
    """Run tasks on a fixed number of slots, lowest priority value first."""

    def __init__(self, slots):
        self.slots = max(1, slots)
        self.free = self.slots
        self.queue = []
        self.running = 0
        self.count = 0
        self.errors = []
        self.condition = threading.Condition()

    def submit(self, priority, weight, function):
        with self.condition:
            heapq.heappush(self.queue, (priority, self.count, min(weight, self.slots), function))
            self.count += 1
            self.condition.notify_all()

    def _start(self, weight, function):
        def body():
            try:
                function()
            except BaseException:
                with self.condition:
                    self.errors.append(traceback.format_exc())
            finally:
                with self.condition:
                    self.free += weight
                    self.running -= 1
                    self.condition.notify_all()
        threading.Thread(target=body, daemon=True).start()

    def wait(self):
        with self.condition:
            while self.queue or self.running:
                if self.queue and self.queue[0][2] <= self.free and not self.errors:
                    _, _, weight, function = heapq.heappop(self.queue)
                    self.free -= weight
                    self.running += 1
                    self._start(weight, function)
                elif self.errors and not self.running:
                    break
                else:
                    self.condition.wait()
        if self.errors:
            sys.exit("error: the runner itself failed\n" + "\n".join(self.errors))


class RuntimeStore:
    """Objects of the Verilator run-time library, shared by models compiled the same way.

    The library is built from the Verilator installation alone, never from the design, so a
    model may link the copy that another model compiled with the identical command.
    """

    def __init__(self, directory):
        self.directory = os.path.abspath(directory)
        self.lock = threading.Lock()

    @staticmethod
    def objects(build_dir, top):
        names, collecting = [], False
        with open(os.path.join(build_dir, f"V{top}_classes.mk")) as handle:
            for line in handle:
                if re.match(r"VM_GLOBAL_(FAST|SLOW) \+=", line):
                    collecting = True
                elif collecting and line.strip().endswith("\\"):
                    names.append(line.strip().rstrip("\\").strip() + ".o")
                else:
                    collecting = False
        return names

    def signature(self, build_dir, top, make_flags):
        names = self.objects(build_dir, top)
        if not names:
            return None, names
        dry_run = subprocess.run(["make", "--no-print-directory", "-n", "-B", "-f", f"V{top}.mk"]
                                 + make_flags + names, cwd=build_dir, capture_output=True,
                                 text=True, env=dict(os.environ, MAKEFLAGS=""))
        if dry_run.returncode != 0:
            return None, names
        commands = [line for line in dry_run.stdout.splitlines() if line.strip()]
        return hashlib.sha1("\n".join(commands).encode()).hexdigest()[:10], names

    def fetch(self, signature, names, build_dir):
        # Copy in with a fresh time stamp, so that make takes the objects as up to date
        source = os.path.join(self.directory, signature)
        if signature is None or not os.path.isdir(source):
            return False
        for name in names:
            shutil.copy(os.path.join(source, name), os.path.join(build_dir, name))
        return True

    def store(self, signature, names, build_dir):
        with self.lock:
            target = os.path.join(self.directory, signature)
            if signature is None or os.path.isdir(target):
                return
            staging = target + ".staging"
            shutil.rmtree(staging, ignore_errors=True)
            os.makedirs(staging)
            for name in names:
                shutil.copy(os.path.join(build_dir, name), os.path.join(staging, name))
            os.rename(staging, target)


class Runner:
    """Build each filelist and top once, then run the tests that use it."""

    def __init__(self, root, build_dir, seed=1, timeout=1200, build_timeout=1800,
                 build_jobs=2, coverage=False, label="", runtime=None, discard=False):
        self.root = root
        # Discarding keeps only the executable and build.log of a model once it is linked, and
        # deletes the executable once its last test has run, so that many models fit the disk
        self.discard = discard
        self.build_dir = os.path.abspath(build_dir)
        self.log_dir = os.path.join(self.build_dir, "logs")
        self.seed = seed
        self.timeout = timeout
        self.build_timeout = build_timeout
        self.build_jobs = max(1, build_jobs)
        self.coverage = coverage
        self.label = label
        self.runtime = runtime or RuntimeStore(os.path.join(self.build_dir, "runtime"))
        self.builds = {}
        self.results = {}
        self.lock = threading.Lock()
        os.makedirs(self.log_dir, exist_ok=True)

    def say(self, text):
        print(f"{self.label}{text}", flush=True)

    def flags(self):
        return VERILATE_FLAGS + (COVERAGE_FLAGS if self.coverage else [])

    def cover_points(self, top):
        return ["-f", COVER_POINT_LIST] if self.coverage and top in COVER_POINT_TOPS else []

    def make_flags(self, key):
        return MAKE_FLAGS["long" if os.path.normpath(key[0]) in LONG_RUN_LISTS else "short"]

    def build_path(self, key):
        filelist, top = key
        digest = hashlib.sha1(" ".join([filelist, top] + self.flags() + self.cover_points(top)
                               + self.make_flags(key))
                              .encode()).hexdigest()[:10]
        return os.path.join(self.build_dir, f"{top}_{digest}")

    def data_path(self, test):
        return os.path.join(self.build_dir, "data", test["name"] + ".dat")

    def schedule(self, scheduler, tests, rank=0):
        self.tests = tests
        for test in tests:
            # Remove the data of an earlier run, so that a test that writes none is noticed
            if self.coverage:
                os.makedirs(os.path.dirname(self.data_path(test)), exist_ok=True)
                if os.path.exists(self.data_path(test)):
                    os.remove(self.data_path(test))

            key = (test["filelist"], test["top"])
            if key not in self.builds:
                self.builds[key] = {"dir": self.build_path(key), "tests": [], "status": "waiting",
                                    "verilate": 0.0, "compile": 0.0, "cpu": 0.0, "bytes": 0,
                                    "jobs": 0}
            self.builds[key]["tests"].append(test)

        # Queue every Verilator run ahead of compiles and test runs, largest sources first
        for key in self.builds:
            size = source_bytes(key[0], self.root)
            scheduler.submit((0, -size, rank), 1,
                             lambda key=key: self.verilate(scheduler, key, rank))

    # Generate the C++ model
    def verilate(self, scheduler, key, rank):
        filelist, top = key
        build = self.builds[key]
        os.makedirs(build["dir"], exist_ok=True)
        log_path = os.path.join(build["dir"], "build.log")
        # The cover points follow the file list, which compiles the packages they import
        command = (["verilator"] + self.flags()
                   + ["--top-module", top, "-f", filelist] + self.cover_points(top)
                   + ["-Mdir", build["dir"], "-o", "V" + top])
        self.say(f"verilate {top} from {filelist}")
        code, build["verilate"], build["cpu"] = run_logged(command, log_path, self.build_timeout,
                                                           self.root)
        if code != 0:
            self.finish_build(key, "build-timeout" if code is None else "build-error")
            return

        # Give large models more compiler processes
        build["bytes"] = sum(os.path.getsize(os.path.join(build["dir"], name))
                             for name in os.listdir(build["dir"]) if name.endswith(".cpp"))
        build["jobs"] = max(1, min(self.build_jobs,
                                   math.ceil(build["bytes"] / BYTES_PER_BUILD_JOB)))
        scheduler.submit((1, -build["bytes"], rank), build["jobs"],
                         lambda: self.compile(scheduler, key, rank))

    # Compile and link the model
    def compile(self, scheduler, key, rank):
        filelist, top = key
        build = self.builds[key]
        log_path = os.path.join(build["dir"], "build.log")
        command = (["make", "-C", build["dir"], "-f", f"V{top}.mk", "-j", str(build["jobs"])]
                   + self.make_flags(key) + [f"V{top}"])
        started = time.monotonic()
        signature, runtime = self.runtime.signature(build["dir"], top, self.make_flags(key))
        shared = self.runtime.fetch(signature, runtime, build["dir"])
        self.say(f"compile {top} from {filelist}: {build['bytes'] / 1e6:.1f} MB of C++, "
                 f"{build['jobs']} jobs, run-time library {'shared' if shared else 'compiled'}")
        remaining = max(1, self.build_timeout - build["verilate"])
        code, _, cpu = run_logged(command, log_path, remaining, self.root, append=True,
                                  extra_env={"MAKEFLAGS": ""})
        build["compile"] = time.monotonic() - started
        build["cpu"] += cpu
        if code is None:
            self.finish_build(key, "build-timeout")
        elif code != 0:
            self.finish_build(key, "build-error")
        else:
            if not shared:
                self.runtime.store(signature, runtime, build["dir"])
            if self.discard:
                self.discard_files(build["dir"], keep=("build.log", f"V{top}"))
            self.finish_build(key, "built")
            for index, test in enumerate(build["tests"]):
                scheduler.submit((2, -build["bytes"], rank, index), 1,
                                 lambda test=test: self.run_one(test))

    @staticmethod
    def discard_files(directory, keep):
        for name in os.listdir(directory):
            if name not in keep:
                path = os.path.join(directory, name)
                if os.path.isdir(path) and not os.path.islink(path):
                    shutil.rmtree(path, ignore_errors=True)
                else:
                    os.remove(path)

    def finish_build(self, key, status):
        filelist, top = key
        build = self.builds[key]
        build["status"] = status
        seconds = build["verilate"] + build["compile"]
        self.say(f"build {top} from {filelist}: {status} ({seconds:.0f} s, "
                 f"{build['cpu']:.0f} s CPU)")
        if status != "built":
            for test in build["tests"]:
                self.record(test, {"status": status, "seconds": 0, "cpu": 0,
                                   "reason": "see build.log",
                                   "log": os.path.join(build["dir"], "build.log")})

    def record(self, test, result):
        # Tell the caller whether this result was its model's last, decided under the lock
        # so that exactly one of the model's tests is told so
        build = self.builds[(test["filelist"], test["top"])]
        with self.lock:
            self.results[test["name"]] = result
            done = len(self.results)
            last = all(other["name"] in self.results for other in build["tests"])
        note = f" {result['reason']}" if result["reason"] else ""
        self.say(f"[{done}/{len(self.tests)}] {test['name']}: {result['status']} "
                 f"({result['seconds']:.1f} s, {result['cpu']:.1f} s CPU){note}")
        return last

    def run_one(self, test):
        build = self.builds[(test["filelist"], test["top"])]
        log_path = os.path.join(self.log_dir, test["name"] + ".log")
        command = [os.path.join(build["dir"], "V" + test["top"]),
                   "+verilator+rand+reset+2", f"+verilator+seed+{self.seed}"]
        if self.coverage:
            command.append(f"+verilator+coverage+file+{self.data_path(test)}")
        command += test["plusargs"]
        code, seconds, cpu = run_logged(command, log_path, self.timeout, self.root)

        # Judge the run by its exit code and its PASS and FAIL lines
        with open(log_path, errors="replace") as log:
            output = log.read()
        has_pass = re.search(r"^PASS", output, re.MULTILINE) is not None
        has_fail = re.search(r"^FAIL", output, re.MULTILINE) is not None
        if code is None:
            status, reason = "timeout", f"no exit after {self.timeout} s"
        elif code < 0 and not has_fail and re.search(r"%(Error|Fatal)", output) is None:
            # A signal with no error line is a crash of the run, such as an out-of-memory kill
            status, reason = "crash", f"killed by signal {-code} with no FAIL, %Error or %Fatal line"
        elif code != 0:
            status, reason = "fail", f"exit code {code}"
        elif has_fail or not has_pass:
            status, reason = "fail", "FAIL printed" if has_fail else "no PASS line"
        else:
            status, reason = "pass", ""
        last = self.record(test, {"status": status, "reason": reason,
                                  "seconds": round(seconds, 1), "cpu": round(cpu, 1),
                                  "log": log_path})
        if self.discard and last:
            self.discard_files(build["dir"], keep=("build.log",))

    def print_builds(self):
        print(f"\n{'build':26} {'file list':34} {'verilate':>8} {'compile':>8} {'CPU':>8} "
              f"{'C++ MB':>7} {'jobs':>4} {'C++ opt':>7}  result")
        for key, build in sorted(self.builds.items(), key=lambda item: -item[1]["compile"]):
            filelist, top = key
            optimisation = self.make_flags(key)[0].split("=")[1]
            print(f"{top:26} {filelist:34} {build['verilate']:8.1f} {build['compile']:8.1f} "
                  f"{build['cpu']:8.1f} {build['bytes'] / 1e6:7.1f} {build['jobs']:4} "
                  f"{optimisation:>7}  "
                  f"{build['status']}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--tests", default="")
    parser.add_argument("--build-dir", default="build/test")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--build-timeout", type=int, default=1800)
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--results", default="")
    args = parser.parse_args()
    started = time.monotonic()

    # Read the test lists
    tests = read_tests(args.root, args.list, args.tests)

    # Build every configuration and run its tests as soon as it is built
    runner = Runner(args.root, args.build_dir, seed=args.seed, timeout=args.timeout,
                    build_timeout=args.build_timeout, build_jobs=args.build_jobs,
                    coverage=args.coverage)
    scheduler = Scheduler(args.jobs)
    print(f"{len(tests)} tests in {len(set((t['filelist'], t['top']) for t in tests))} "
          f"builds, {scheduler.slots} jobs, up to {runner.build_jobs} compiler processes "
          f"a build", flush=True)
    runner.schedule(scheduler, tests)
    scheduler.wait()
    results = runner.results
    missing = [test["name"] for test in tests if test["name"] not in results]
    if missing:
        sys.exit("error: no result for " + " ".join(missing))

    # Print the time tables and the summary
    runner.print_builds()
    passed = failed = xfailed = xpassed = 0
    print(f"\n{'test':40} {'result':14} {'seconds':>8} {'CPU':>8}  note")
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
        print(f"{test['name']:40} {label:14} {result['seconds']:>8} {result['cpu']:>8}  "
              f"{result['reason']}")
    builds = runner.builds.values()
    print(f"\ntime: {time.monotonic() - started:.0f} s wall clock, "
          f"{sum(b['verilate'] + b['compile'] for b in builds):.0f} s of builds and "
          f"{sum(r['seconds'] for r in results.values()):.0f} s of runs")
    print(f"CPU: {sum(b['cpu'] for b in builds):.0f} s of builds and "
          f"{sum(r['cpu'] for r in results.values()):.0f} s of runs")
    print(f"known issues: {xfailed} still failing, {xpassed} now passing")
    if xpassed:
        print("note: a known issue that passes can be taken off the xfail list")
    if args.results:
        with open(args.results, "w") as handle:
            json.dump(results, handle, indent=1)
    print(f"tests: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
