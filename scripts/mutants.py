#!/usr/bin/env python3
# Mutant draw, survey and run

import argparse
import concurrent.futures
import glob
import math
import os
import re
import resource
import shutil
import subprocess
import sys
import time

# Import the test runner without writing bytecode into scripts/
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

TABLE = "dv/mutants/mutants.tsv"
WAIVERS = "dv/mutants/waivers.tsv"
# Survivors still waiting for a test, each also in the known-issues list; they are reported, not waived
KNOWN_SURVIVORS = "dv/mutants/known_survivors.tsv"
RANDOM_SOURCE = "dv/mutants/random_source.bin"
# Equivalence proofs of survivors, one settings file per row
EQUIV_DIR = "formal/equiv"
TEST_LIST = "dv/tests.list"
# The compiler cache of one run, which every copy and the baseline share
CACHE_DIR = "ccache"
COLUMNS = ["id", "unit", "file", "line", "operator", "control", "old", "new", "test"]
MAX_WAIVERS = 2

DECLARATION = re.compile(
    r"^\s*(module|endmodule|package|endpackage|import|input|output|inout|parameter|"
    r"localparam|typedef|logic|wire|reg|bit|int|integer|genvar|function|endfunction|"
    r"task|endtask|struct|enum|union|`|\)|\(|\}|begin\b|end\b|endcase|endgenerate|"
    r"generate|for\b|return\b|default:\s*;|[A-Za-z_][\w:]*_t\s+\w|.*begin\s*:\s*g_)")
CONTROL = re.compile(
    r"\b(if|case|unique|priority)\b|\?|==|!=|&&|\|\||_(en|enable|we|valid|ready|req|gnt|"
    r"grant|state|stall|busy|full|empty|credit|avail\w*|kill|flush|hit|miss|done|start|sel)"
    r"\w*\b|\bstate\w*")


def swap_first(pattern, replacement):
    def apply(code):
        match = re.search(pattern, code)
        if not match:
            return None
        return code[:match.start()] + match.expand(replacement) + code[match.end():]
    return apply


def invert_if(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    depth, index = 1, match.end()
    while index < len(code) and depth:
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        index += 1
    if depth:
        return None
    return code[:match.end()] + "!(" + code[match.end():index - 1] + "))" + code[index:]


def off_by_one(code):
    match = re.search(r"(\d+)'d(\d+)\b", code)
    if match:
        value = int(match.group(2)) + 1
        return code[:match.start()] + f"{match.group(1)}'d{value}" + code[match.end():]
    match = re.search(r"(?<![\w'\[:])(\d+)(?![\w'\]:])", code)
    if match:
        return code[:match.start()] + str(int(match.group(1)) + 1) + code[match.end():]
    return None


# Fault operators, first match wins
OPERATORS = [
    ("swap_eq_ne", swap_first(r"(?<![=!<>])==(?!=)", "!=")),
    ("swap_ne_eq", swap_first(r"!=(?!=)", "==")),
    ("swap_land_lor", swap_first(r"&&", "||")),
    ("swap_lor_land", swap_first(r"\|\|", "&&")),
    ("swap_lt_le", swap_first(r"(\s)<(\s)", r"\1<=\2")),
    ("swap_gt_ge", swap_first(r"(\s)>(\s)", r"\1>=\2")),
    ("swap_ge_gt", swap_first(r"(\s)>=(\s)", r"\1>\2")),
    ("invert_condition", invert_if),
    ("drop_negation", swap_first(r"!(?!=)\s*(?=[\w(])", "")),
    ("swap_bit_0_1", swap_first(r"1'b0", "1'b1")),
    ("swap_bit_1_0", swap_first(r"1'b1", "1'b0")),
    ("enable_high", swap_first(r"(?<=[=(&|?:]\s)[A-Za-z_]\w*_(?:en|enable|we|valid)(?:_[a-z0-9]+)?\b(?!\s*\[)", "1'b1")),
    ("swap_and_or", swap_first(r"(\s)&(\s)", r"\1|\2")),
    ("swap_or_and", swap_first(r"(\s)\|(\s)", r"\1&\2")),
    ("swap_plus_minus", swap_first(r"(\s)\+(\s)", r"\1-\2")),
    ("swap_minus_plus", swap_first(r"(\s)-(\s)", r"\1+\2")),
    ("drop_invert", swap_first(r"~\s*(?=[\w(])", "")),
    ("off_by_one", off_by_one),
]


def read_table():
    if not os.path.isfile(TABLE):
        sys.exit(f"mutants: {TABLE} not found")
    header, rows, columns = [], [], False
    with open(TABLE) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if line.startswith("#") or not line.strip():
                header.append(line)
                continue
            fields = line.split("\t")
            if fields[0] == "id":
                columns = fields == COLUMNS
                continue
            fields += [""] * (len(COLUMNS) - len(fields))
            rows.append(dict(zip(COLUMNS, fields)))
    if not columns:
        sys.exit(f"mutants: {TABLE} lacks its column header")
    return header, rows


def code_lines(path):
    in_block = in_function = False
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            stripped = text.strip()

            # Skip comments and blank lines
            if in_block:
                if "*/" in stripped:
                    in_block = False
                continue
            if stripped.startswith("/*"):
                in_block = "*/" not in stripped
                continue
            # Skip constant functions, enum members and declarations
            if re.match(r"(\w+\s+)?function\b", stripped):
                in_function = True
            if in_function:
                in_function = not stripped.startswith("endfunction")
                continue
            if not stripped or stripped.startswith("//") or DECLARATION.match(stripped):
                continue
            if re.match(r"[A-Z][A-Z0-9_]*\s*=", stripped) or "rst_n" in stripped:
                continue
            yield number, stripped


def mutate(stripped):
    code = stripped.split("//")[0].rstrip()
    for name, operator in OPERATORS:
        changed = operator(code)
        if changed is not None and changed != code:
            return name, changed
    return None, None


def draw(unit, count, exclude=()):
    header, rows = read_table()
    files = sorted(glob.glob(f"rtl/{unit}/*.sv")) if unit != "top" else ["rtl/slv_top.sv"]
    files = [path for path in files if path not in exclude]
    if not files:
        sys.exit(f"mutants: no rtl files for unit {unit}")
    if not os.path.isfile(RANDOM_SOURCE):
        sys.exit(f"mutants: {RANDOM_SOURCE} not found")

    # Shuffle every candidate line with a fixed random source
    candidates = [f"{path}:{number}" for path in files for number, _ in code_lines(path)]
    shuffled = subprocess.run(["shuf", f"--random-source={RANDOM_SOURCE}"],
                              input="\n".join(candidates) + "\n", text=True,
                              capture_output=True, check=True).stdout.split()

    # Split the unit's share between control and data lines
    unit_rows = [row for row in rows if row["unit"] == unit]
    total = len(unit_rows) + count
    control_need = max(0, math.ceil(total / 2) - sum(r["control"] == "yes" for r in unit_rows))
    control_need = min(control_need, count)
    need = {"yes": control_need, "no": count - control_need}
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = 1 + max([int(row["id"][1:]) for row in rows if row["id"][1:].isdigit()] or [0])

    # Take lines until both shares are met
    added = []
    lines = {path: open(path).read().split("\n") for path in files}
    for candidate in shuffled:
        if not any(need.values()):
            break
        path, number = candidate.rsplit(":", 1)
        if (path, number) in taken:
            continue
        stripped = lines[path][int(number) - 1].strip()
        code = stripped.split("//")[0].rstrip()
        control = "yes" if CONTROL.search(code) else "no"
        if not need[control]:
            continue
        operator, new = mutate(stripped)
        if operator is None:
            continue
        need[control] -= 1
        added.append({"id": f"M{next_id:03d}", "unit": unit, "file": path, "line": number,
                      "operator": operator, "control": control, "old": code, "new": new,
                      "test": ""})
        next_id += 1
    if any(need.values()):
        print(f"mutants: unit {unit} ran out of lines, short by "
              f"{need['yes']} control and {need['no']} data rows")

    # Append the rows
    with open(TABLE, "a") as handle:
        for row in added:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
            print(f"mutants: added {row['id']} {row['file']}:{row['line']} "
                  f"{row['operator']} control={row['control']}")
    print(f"mutants: {len(added)} rows added for {unit}; fill in the test column by hand")
    return 0 if not any(need.values()) else 1


def read_waivers(path=WAIVERS):
    waivers = {}
    if os.path.isfile(path):
        with open(path) as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                fields = line.rstrip("\n").split("\t")
                if fields[0] == "id":
                    continue
                reason = fields[1].strip() if len(fields) > 1 else ""
                waivers[fields[0]] = reason
    return waivers


def apply_fault(row, root):
    # Copy the sources
    shutil.rmtree(root, ignore_errors=True)
    for folder in ("rtl", "dv", "include"):
        if os.path.isdir(folder):
            shutil.copytree(folder, os.path.join(root, folder))

    # Apply the one-line change
    path = os.path.join(root, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        return False
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


# Line forms whose fault a copy can carry behind a run-time selection
ASSIGN = re.compile(r"assign\s+(.+?)\s=\s(.+);$")
CONDITION = re.compile(r"((?:end\s+else\s+)?if)\s*\((.+)\)\s*begin$")
STATEMENT = re.compile(r"([A-Z][A-Z0-9_]*:\s*)?"
                       r"([A-Za-z_]\w*(\[[^;=]*\]|\.\w+)*\s*(<=|[|&^+-]?=)\s.+;)$")


def selected(row, package):
    old, new = row["old"], row["new"]
    chosen = f"{package}::mutant_select == {int(row['id'][1:])}"
    match, changed = ASSIGN.match(old), ASSIGN.match(new)
    if match and changed and match.group(1) == changed.group(1):
        return f"assign {match.group(1)} = ({chosen}) ? ({changed.group(2)}) : ({match.group(2)});"
    match, changed = CONDITION.match(old), CONDITION.match(new)
    if match and changed and match.group(1) == changed.group(1):
        return f"{match.group(1)} (({chosen}) ? ({changed.group(2)}) : ({match.group(2)})) begin"
    match, changed = STATEMENT.match(old), STATEMENT.match(new)
    if match and changed and match.group(1) == changed.group(1):
        return (f"{match.group(1) or ''}begin if ({chosen}) {changed.group(2)} "
                f"else {match.group(2)} end")
    return None


def apply_selected(rows, root):
    # Copy the sources
    shutil.rmtree(root, ignore_errors=True)
    for folder in ("rtl", "dv", "include"):
        if os.path.isdir(folder):
            shutil.copytree(folder, os.path.join(root, folder))

    # Put each fault that fits a known form behind its own selection value
    carried, edits = [], {}
    for row in rows:
        if row["file"] not in edits:
            with open(os.path.join(root, row["file"])) as handle:
                edits[row["file"]] = handle.read().split("\n")
        lines = edits[row["file"]]
        index = int(row["line"]) - 1
        package = "slv_mutant_" + os.path.basename(row["file"])[:-3] + "_pkg"
        if index < len(lines) and lines[index].split("//")[0].strip() == row["old"]:
            change = selected(row, package)
            if change:
                lines[index] = lines[index].replace(row["old"], change, 1)
                carried.append(row)

    # Read the selection from +mutant in a package at the head of each changed file
    for name, lines in edits.items():
        package = "slv_mutant_" + os.path.basename(name)[:-3] + "_pkg"
        head = [f"package {package};", "  function automatic int select_of();", "    int value;",
                '    if (!$value$plusargs("mutant=%d", value)) value = 0;', "    return value;",
                "  endfunction", "  int mutant_select = select_of();", "endpackage", ""]
        with open(os.path.join(root, name), "w") as handle:
            handle.write("\n".join(head + lines))
    return carried


def outcome_of(status):
    # A failed run is a kill, by the cycle watchdog too, but a build error or time-out is not
    return {"fail": "killed", "pass": "survived", "build-error": "no-build",
            "build-timeout": "no-build"}.get(status, status)


class MutantRunner(run_tests.Runner):
    """The runner of make test, with every C++ file compiled through ccache."""

    def make_flags(self, key):
        return [flag if flag != "OBJCACHE=" else "OBJCACHE=ccache"
                for flag in super().make_flags(key)]


def start_cache(build_dir):
    # Start each run with an empty cache, so that only objects of this run's sources are reused
    if shutil.which("ccache") is None:
        sys.exit("mutants: ccache not found, so no copy was built")
    directory = os.path.abspath(os.path.join(build_dir, CACHE_DIR))
    shutil.rmtree(directory, ignore_errors=True)
    os.makedirs(directory)
    os.environ.update(CCACHE_DIR=directory, CCACHE_BASEDIR=os.path.abspath(build_dir),
                      CCACHE_SLOPPINESS="pch_defines,time_macros", CCACHE_MAXSIZE="20G")


def cache_summary():
    stats = subprocess.run(["ccache", "--print-stats"], capture_output=True, text=True).stdout
    counts = dict(line.split("\t") for line in stats.splitlines() if "\t" in line)
    hits = int(counts.get("direct_cache_hit", 0)) + int(counts.get("preprocessed_cache_hit", 0))
    total = hits + int(counts.get("cache_miss", 0))
    return f"{hits} of {total} compiles found in the cache"


def runner_options(args):
    return {"timeout": args.timeout, "build_jobs": args.build_jobs, "discard": True,
            "runtime": run_tests.RuntimeStore(os.path.join(args.build_dir, "runtime"))}


def cpu_of(runner, test):
    build = runner.builds[(test["filelist"], test["top"])]
    return build["cpu"], runner.results[test["name"]]["cpu"]


def run(args):
    header, rows = read_table()
    if not rows:
        print(f"mutants: {TABLE} holds no rows yet, so nothing was run")
        return 0
    waivers = read_waivers()
    known = read_waivers(KNOWN_SURVIVORS)
    failed = False
    if len(waivers) > MAX_WAIVERS:
        print(f"mutants: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
        failed = True
    for name, reason in waivers.items():
        if not reason:
            print(f"mutants: waiver {name} has no reason")
            failed = True
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split(",")]
    untested = [row["id"] for row in rows if not row["test"]]
    if untested:
        print("mutants: rows without a test: " + " ".join(untested))
        failed = True
    rows = [row for row in rows if row["test"]]
    tests = {test["name"]: test for test in run_tests.read_tests(".", TEST_LIST)}
    unknown = sorted({row["test"] for row in rows if row["test"] not in tests})
    if unknown:
        print("mutants: tests not in the test lists: " + " ".join(unknown))
        failed = True
    rows = [row for row in rows if row["test"] in tests]
    started = time.monotonic()
    start_cache(args.build_dir)

    # Carry the faults of each test model's rows in one copy, selected at run time
    models = {}
    for row in rows:
        if not has_proof(row["id"]):
            test = tests[row["test"]]
            models.setdefault((test["filelist"], test["top"]), []).append(row)
    groups = {}
    for index, (key, members) in enumerate(sorted(models.items()), 1):
        root = os.path.join(args.build_dir, f"group{index}_{key[1]}")
        carried = apply_selected(members, root) if len(members) > 1 else []
        if len(carried) > 1:
            groups[root] = carried
        else:
            shutil.rmtree(root, ignore_errors=True)
    grouped = {row["id"]: root for root, members in groups.items() for row in members}

    # Give every other row a copy of its own
    singles = [row for row in rows if row["id"] not in grouped
               and apply_fault(row, os.path.join(args.build_dir, row["id"]))]
    print(f"mutants: {len(rows)} rows, {len(grouped)} in {len(groups)} shared copies selected at "
          f"run time, {len(singles)} in copies of their own, {args.jobs} jobs", flush=True)

    # Run each shared copy with no fault selected, then once for each of its rows
    scheduler = run_tests.Scheduler(args.jobs)
    runners = {}
    for rank, (root, members) in enumerate(groups.items(), 1):
        runner = MutantRunner(root, os.path.join(root, "build"),
                              label=f"mutants: {os.path.basename(root)} ", **runner_options(args))
        listed = {test["name"]: test for test in run_tests.parse_list(TEST_LIST, root)}
        batch = [listed[name] for name in sorted({row["test"] for row in members})]
        batch += [dict(listed[row["test"]], name=row["id"],
                       plusargs=listed[row["test"]]["plusargs"] + [f"+mutant={int(row['id'][1:])}"])
                  for row in members]
        runner.schedule(scheduler, batch, rank=rank)
        runners[root] = runner

    # Run the unchanged sources beside them, so that the cache holds their objects
    baseline = MutantRunner(".", os.path.join(args.build_dir, "baseline"),
                            label="mutants: baseline ", **runner_options(args))
    baseline.schedule(scheduler, [tests[name] for name in sorted({r["test"] for r in singles})])
    scheduler.wait()
    runners["baseline"] = baseline

    # Build each single copy with only the configuration that its test needs
    for rank, row in enumerate(singles, len(groups) + 1):
        root = os.path.join(args.build_dir, row["id"])
        runner = MutantRunner(root, os.path.join(root, "build"), label=f"mutants: {row['id']} ",
                              **runner_options(args))
        listed = {test["name"]: test for test in run_tests.parse_list(TEST_LIST, root)}
        runner.schedule(scheduler, [listed[row["test"]]], rank=rank)
        runners[row["id"]] = runner
    scheduler.wait()

    # Judge each row against its baseline
    outcomes = []
    for row in rows:
        if row["id"] in grouped:
            runner = runners[grouped[row["id"]]]
            base, result = runner.results[row["test"]], runner.results[row["id"]]
        elif row["id"] in runners:
            base, result = baseline.results[row["test"]], runners[row["id"]].results[row["test"]]
        else:
            base = result = None
        if result is None:
            outcome = "line-gone"
        elif base["status"] != "pass":
            outcome = "baseline-" + base["status"]
        else:
            outcome = outcome_of(result["status"])
        outcomes.append(outcome)
        print(f"mutants: {row['id']} {row['file']}:{row['line']} {row['operator']} "
              f"[{row['test']}]: {outcome}", flush=True)

    # Print the CPU time of each build and run
    print(f"\n{'copy':24} {'test':32} {'build CPU':>9} {'run CPU':>8}")
    totals = [0.0, 0.0]
    for name, runner in runners.items():
        for build in runner.builds.values():
            totals[0] += build["cpu"]
        for test in runner.tests:
            build_cpu, run_cpu = cpu_of(runner, test)
            totals[1] += run_cpu
            print(f"{os.path.basename(name):24} {test['name']:32} {build_cpu:9.1f} {run_cpu:8.1f}")
    print(f"mutants: {time.monotonic() - started:.0f} s wall clock, {totals[0]:.0f} s CPU of "
          f"builds and {totals[1]:.0f} s CPU of runs, {cache_summary()}")

    # Prove the survivors that have proof settings, a few at a time
    # The proof reads the faulty copy that the test ran on.
    proofs = [row for row, outcome in zip(rows, outcomes)
              if outcome == "survived" and has_proof(row["id"])]
    verdicts = {}
    missing = tools_missing() if proofs else []
    if missing:
        print(f"mutants: {' and '.join(missing)} not found, so no survivor was proved")
        verdicts = {row["id"]: "not proved, the tools are missing" for row in proofs}
    elif proofs:
        print(f"\nmutants: proving {len(proofs)} survivors, {args.proof_jobs} at a time", flush=True)
        with concurrent.futures.ThreadPoolExecutor(args.proof_jobs) as pool:
            futures = {row["id"]: pool.submit(prove, row,
                                              os.path.join(args.build_dir, "equiv", row["id"]),
                                              args.proof_timeout,
                                              os.path.join(args.build_dir, row["id"]))
                       for row in proofs}
        verdicts = {mutant: future.result() for mutant, future in futures.items()}

    # Print the summary
    print(f"\n{'id':6} {'unit':8} {'control':8} {'test':32} result")
    counts = {}
    for row, outcome in zip(rows, outcomes):
        mutant = row["id"]
        label = outcome
        if outcome == "killed" and has_proof(mutant):
            # A test that kills a row proved equivalent points at a false check or a wrong proof
            label = "killed, against its equivalence proof"
            failed = True
        elif outcome == "survived" and has_proof(mutant):
            label = "proved equivalent" if verdicts[mutant] == "proved equivalent" else \
                f"survived, {verdicts[mutant]}"
            failed = failed or label != "proved equivalent"
        elif outcome in ("line-gone", "no-build") or outcome.startswith("baseline-"):
            failed = True
        elif has_proof(mutant):
            # A row with a proof must survive its test and be proved, or it is not decided
            failed = True
        elif outcome != "killed":
            if mutant in waivers and waivers[mutant]:
                label = outcome + " (waived)"
            elif mutant in known and known[mutant]:
                label = outcome + " (known issue)"
            else:
                failed = True
        counts[label] = counts.get(label, 0) + 1
        print(f"{mutant:6} {row['unit']:8} {row['control']:8} {row['test']:32} {label}")
    print(f"\nmutants: {len(rows)} rows: " +
          ", ".join(f"{count} {label}" for label, count in sorted(counts.items())))
    if "line-gone" in outcomes or "no-build" in outcomes:
        print("mutants: a line-gone row needs its fault on the line that now does the same job, "
              "and a no-build row is no kill")
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"mutants: {usage.ru_utime + usage.ru_stime:.0f} s CPU in all, proofs included")
    print("mutants: " + ("failed" if failed else "passed"))
    return 1 if failed else 0


def list_of(test):
    return test["where"].rsplit(":", 1)[0]


def set_tests(changes):
    # Rewrite only the test field of the changed rows, leaving every other line as it is
    with open(TABLE) as handle:
        lines = handle.read().split("\n")
    for index, line in enumerate(lines):
        fields = line.split("\t")
        if fields[0] in changes and len(fields) == len(COLUMNS):
            fields[-1] = changes[fields[0]]
            lines[index] = "\t".join(fields)
    with open(TABLE, "w") as handle:
        handle.write("\n".join(lines))


def first_kill(row, names, args):
    # Try the candidates in order of cost and stop at the first that fails
    root = os.path.join(args.build_dir, row["id"])
    if not apply_fault(row, root):
        return None, None, []
    listed = {test["name"]: test for test in run_tests.parse_list(TEST_LIST, root)}
    tried = []
    for index, name in enumerate(names):
        runner = MutantRunner(root, os.path.join(root, "build", str(index)),
                              label=f"survey: {row['id']} ", **runner_options(args))
        scheduler = run_tests.Scheduler(1)
        runner.schedule(scheduler, [listed[name]])
        scheduler.wait()
        tried.append(name)
        if runner.results[name]["status"] == "fail":
            return name, sum(cpu_of(runner, listed[name])), tried
    return None, None, tried


def survey(args):
    header, rows = read_table()
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split(",")]
    tests = {test["name"]: test for test in run_tests.read_tests(".", TEST_LIST)}
    rows = [row for row in rows if row["test"] in tests and not has_proof(row["id"])]
    lists = {}
    for test in tests.values():
        if not test["xfail"]:
            lists.setdefault(list_of(test), []).append(test["name"])

    # Take the tests of the row's unit and of the unit of its named test
    candidates = {row["id"]: sorted(set(lists.get(f"dv/unit/{row['unit']}/tests.list", []))
                                    | set(lists[list_of(tests[row["test"]])])) for row in rows}
    start_cache(args.build_dir)

    # Compile the run-time library once beforehand, so that no baseline build is charged for it
    scheduler = run_tests.Scheduler(args.jobs)
    everything = sorted(set().union(*candidates.values()))
    smallest = min(everything,
                   key=lambda name: run_tests.source_bytes(tests[name]["filelist"], "."))
    MutantRunner(".", os.path.join(args.build_dir, "warmup"), label="survey: warm-up ",
                 **runner_options(args)).schedule(scheduler, [tests[smallest]])
    scheduler.wait()

    # Measure every candidate on the unchanged sources
    baseline = MutantRunner(".", os.path.join(args.build_dir, "baseline"),
                            label="survey: baseline ", **runner_options(args))
    baseline.schedule(scheduler, [tests[name] for name in everything])
    scheduler.wait()
    cost = {name: sum(cpu_of(baseline, tests[name])) for name in baseline.results
            if baseline.results[name]["status"] == "pass"}
    print(f"\n{'test':32} {'build CPU':>9} {'run CPU':>8}")
    for name in sorted(cost, key=cost.get):
        build_cpu, run_cpu = cpu_of(baseline, tests[name])
        print(f"{name:32} {build_cpu:9.1f} {run_cpu:8.1f}")

    # Try each row's candidates that cost a second less than its named test, cheapest first
    # The margin keeps a row on its test when another differs from it by no more than noise.
    orders = {}
    for row in rows:
        if row["test"] not in cost:
            print(f"survey: {row['id']} skipped, {row['test']} fails on the unchanged sources")
            continue
        cheaper = [name for name in candidates[row["id"]] if name in cost
                   and cost[name] <= cost[row["test"]] - 1.0]
        orders[row["id"]] = sorted(cheaper, key=cost.get) + [row["test"]]
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = {row["id"]: pool.submit(first_kill, row, orders[row["id"]], args)
                   for row in rows if row["id"] in orders}
    found = {mutant: future.result() for mutant, future in futures.items()}

    # Report the first test in cost order that kills each row
    changes = {}
    print(f"\n{'id':6} {'named test':32} {'cost':>6}  {'cheapest killing test':32} "
          f"{'CPU':>6}  tried")
    for row in rows:
        if row["id"] not in found:
            continue
        name, cpu, tried = found[row["id"]]
        if name and name != row["test"]:
            changes[row["id"]] = name
        print(f"{row['id']:6} {row['test']:32} {cost[row['test']]:6.1f}  {name or 'none':32} "
              f"{cpu if cpu is not None else -1:6.1f}  {len(tried)}")
    print(f"survey: {len(changes)} rows would move: " +
          " ".join(f"{mutant}->{test}" for mutant, test in sorted(changes.items())))
    if args.write and changes:
        set_tests(changes)
        print(f"survey: wrote the test column of {len(changes)} rows in {TABLE}")
    return 0


def prove(row, out, timeout, gate=None):
    started = time.monotonic()
    verdict = attempt_proof(row, out, timeout, gate)
    print(f"mutants: {row['id']}: {verdict} in {time.monotonic() - started:.0f} s (logs in {out})",
          flush=True)
    return verdict


def attempt_proof(row, out, timeout, gate):
    # Make the faulty copy as make mutants does, unless one is given
    mutant = row["id"]
    if gate is None:
        gate = os.path.join(out, "gate")
        if not apply_fault(row, gate):
            return f"line-gone, the old text is no longer on line {row['line']}"
    os.makedirs(out, exist_ok=True)
    print(f"mutants: {mutant}: proving {row['file']}:{row['line']} {row['operator']}", flush=True)
    if os.path.exists(os.path.join(out, "miter.aig")):
        os.remove(os.path.join(out, "miter.aig"))
    environment = dict(os.environ, EQUIV_ID=mutant, EQUIV_OUT=out, EQUIV_GATE=gate)
    try:
        with open(os.path.join(out, "yosys.log"), "w") as log:
            status = subprocess.run(["yosys", "-c", os.path.join(EQUIV_DIR, "equiv.tcl")],
                                    env=environment, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        return f"undecided, the miter was not built within {timeout} s"
    text = open(os.path.join(out, "yosys.log")).read()
    for line in text.splitlines():
        if "equiv: " in line:
            print(f"mutants: {line[line.index('equiv: ') + len('equiv: '):]}", flush=True)

    # Prove the miter's output constant with ABC, and count only that verdict
    if status != 0 or not os.path.isfile(os.path.join(out, "miter.aig")):
        return "not proved, the miter was not built"
    try:
        with open(os.path.join(out, "abc.log"), "w") as log:
            subprocess.run(["yosys-abc", "-c", f"read_aiger {out}/miter.aig; print_stats; dprove"],
                           stdout=log, stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        return f"undecided, ABC ran past {timeout} s"
    abc_text = open(os.path.join(out, "abc.log")).read()
    if "Networks are equivalent" in abc_text:
        verdict = "proved equivalent"
    elif "networks are not equivalent" in abc_text.lower():
        verdict = "not equivalent, a counterexample was found"
    else:
        verdict = "undecided"
    return verdict


def has_proof(mutant):
    return os.path.isfile(os.path.join(EQUIV_DIR, mutant + ".tcl"))


def tools_missing():
    return [tool for tool in ("yosys", "yosys-abc") if shutil.which(tool) is None]


def equiv(args):
    header, rows = read_table()
    rows = {row["id"]: row for row in rows}
    settings = sorted(glob.glob(os.path.join(EQUIV_DIR, "M*.tcl")))
    ids = args.ids.split(",") if args.ids else [os.path.basename(path)[:-4] for path in settings]
    if not ids:
        print(f"mutants: no proofs in {EQUIV_DIR}, so nothing was proved")
        return 1
    missing = tools_missing()
    if missing:
        print(f"mutants: {' and '.join(missing)} not found, so nothing was proved")
        return 1
    failed = []
    for mutant in ids:
        row = rows.get(mutant)
        if row is None or not has_proof(mutant):
            print(f"mutants: {mutant}: no table row or no proof settings")
            failed.append(mutant)
            continue
        if prove(row, os.path.join(args.build_dir, mutant), args.timeout) != "proved equivalent":
            failed.append(mutant)
    print("mutants: equivalence " + ("failed for " + " ".join(failed) if failed else "proved"))
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("unit")
    draw_parser.add_argument("count", type=int)
    draw_parser.add_argument("--exclude", default="",
                             help="comma-separated RTL files to leave out of the draw")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--ids", default="")
    run_parser.add_argument("--jobs", type=int, default=2)
    run_parser.add_argument("--build-jobs", type=int, default=2)
    run_parser.add_argument("--build-dir", default="build/mutants")
    run_parser.add_argument("--timeout", type=int, default=1200)
    run_parser.add_argument("--proof-jobs", type=int, default=2)
    run_parser.add_argument("--proof-timeout", type=int, default=1800)
    survey_parser = sub.add_parser("survey")
    survey_parser.add_argument("--ids", default="")
    survey_parser.add_argument("--jobs", type=int, default=2)
    survey_parser.add_argument("--build-jobs", type=int, default=1)
    survey_parser.add_argument("--build-dir", default="build/survey")
    survey_parser.add_argument("--timeout", type=int, default=1200)
    survey_parser.add_argument("--write", action="store_true")
    equiv_parser = sub.add_parser("equiv")
    equiv_parser.add_argument("--ids", default="")
    equiv_parser.add_argument("--build-dir", default="build/equiv")
    equiv_parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()
    if args.command == "draw":
        return draw(args.unit, args.count, [path for path in args.exclude.split(",") if path])
    if args.command == "equiv":
        return equiv(args)
    if args.command == "survey":
        return survey(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
