#!/usr/bin/env python3
# Mutant draw and run

import argparse
import concurrent.futures
import glob
import math
import os
import re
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


def outcome_of(status):
    # A failed run is a kill, by the cycle watchdog too, but a build error or time-out is not
    return {"fail": "killed", "pass": "survived", "build-error": "no-build",
            "build-timeout": "no-build"}.get(status, status)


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

    # Make the faulty copies
    applied = [row for row in rows if apply_fault(row, os.path.join(args.build_dir, row["id"]))]
    print(f"mutants: {len(rows)} rows, {len(applied)} faulty copies, {args.jobs} jobs", flush=True)

    # Run each named test on the unchanged sources, one build for each configuration
    scheduler = run_tests.Scheduler(args.jobs)
    runtime = run_tests.RuntimeStore(os.path.join(args.build_dir, "runtime"))
    options = {"timeout": args.timeout, "build_jobs": args.build_jobs, "runtime": runtime,
               "discard": True}
    baseline = run_tests.Runner(".", os.path.join(args.build_dir, "baseline"),
                                label="mutants: baseline ", **options)
    baseline.schedule(scheduler, [tests[name] for name in sorted({r["test"] for r in applied})])

    # Build each copy alongside, with only the configuration that its test needs
    runners = {}
    for rank, row in enumerate(applied, 1):
        root = os.path.join(args.build_dir, row["id"])
        runner = run_tests.Runner(root, os.path.join(root, "build"),
                                  label=f"mutants: {row['id']} ", **options)
        mutant_tests = {test["name"]: test for test in run_tests.parse_list(TEST_LIST, root)}
        runner.schedule(scheduler, [mutant_tests[row["test"]]], rank=rank)
        runners[row["id"]] = runner
    scheduler.wait()

    # Judge each row against its baseline
    outcomes = []
    for row in rows:
        if row["id"] not in runners:
            outcome = "line-gone"
        elif baseline.results[row["test"]]["status"] != "pass":
            outcome = "baseline-" + baseline.results[row["test"]]["status"]
        else:
            outcome = outcome_of(runners[row["id"]].results[row["test"]]["status"])
        outcomes.append(outcome)
        print(f"mutants: {row['id']} {row['file']}:{row['line']} {row['operator']} "
              f"[{row['test']}]: {outcome}", flush=True)

    # Print the time table
    print(f"\n{'id':10} {'test':32} {'build':>7} {'run':>7}")
    for name, runner in [("baseline", baseline)] + list(runners.items()):
        for test in runner.tests:
            build = runner.builds[(test["filelist"], test["top"])]
            result = runner.results[test["name"]]
            print(f"{name:10} {test['name']:32} {build['verilate'] + build['compile']:7.0f} "
                  f"{result['seconds']:7.1f}")
    print(f"mutants: {time.monotonic() - started:.0f} s wall clock")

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
    print("mutants: " + ("failed" if failed else "passed"))
    return 1 if failed else 0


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
    equiv_parser = sub.add_parser("equiv")
    equiv_parser.add_argument("--ids", default="")
    equiv_parser.add_argument("--build-dir", default="build/equiv")
    equiv_parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()
    if args.command == "draw":
        return draw(args.unit, args.count, [path for path in args.exclude.split(",") if path])
    if args.command == "equiv":
        return equiv(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
