#!/usr/bin/env python3
# Coverage report of rtl/ and the cover points

import argparse
import json
import os
import re
import subprocess
import sys

LIMIT = 90.0
UNITS = ("hport", "qos", "decode", "dcm", "trk", "sf", "dbuf", "mport", "ras", "csr", "common",
         "top")
# Units whose code has no if, case or ?: and so no branch points
NO_BRANCH_UNITS = ("top",)

# Files of rtl/ that give Verilator no line point, with the reason
NO_POINT_FILES = {
    "rtl/slv_pkg.sv": "types and functions of a package, which Verilator does not instrument",
    "rtl/sf/slv_sf.sv": "instances and continuous assignments only",
    "rtl/trk/slv_trk.sv": "instances and continuous assignments only",
}
INFO_KEYS = ("TN", "SF", "DA", "BRDA", "BRF", "BRH", "LF", "LH", "FN", "FNDA", "FNF", "FNH")


def fail(text):
    print(f"coverage: {text}", flush=True)
    return False


def read_waivers(path):
    """Code waivers as (file, first, last, reason) and cover bin waivers as {bin: reason}."""
    code, bins = [], {}
    if not os.path.isfile(path):
        sys.exit(f"coverage: {path} not found")
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if line.startswith("#") or not line:
                continue
            match = re.match(r"cover\s+(\S+)\s+(\S.*)$", line)
            if match:
                bins[match.group(1)] = match.group(2)
                continue
            match = re.match(r"(rtl/\S+)\s+(\d+)(?:-(\d+))?\s+(\S.*)$", line)
            if not match:
                sys.exit(f"coverage: {path}:{number}: expected a file, a line or range and a "
                         "reason, or 'cover', a bin and a reason")
            first = int(match.group(2))
            code.append((match.group(1), first, int(match.group(3) or first), match.group(4)))
    return code, bins


def stopped_by_assertion(result):
    """Whether a failed test's log reports a failed assertion."""
    if result["status"] != "fail" or not os.path.isfile(result.get("log", "")):
        return False
    with open(result["log"], errors="replace") as handle:
        return any("Assertion failed" in line for line in handle)


def data_files(data_dir, results_path):
    """The data file of every test in the results, and the tests that left none."""
    if not os.path.isfile(results_path):
        sys.exit(f"coverage: {results_path} not found, so the tests to merge are unknown")
    with open(results_path) as handle:
        results = json.load(handle)
    if not results:
        sys.exit(f"coverage: {results_path} holds no test, so nothing was measured")
    files, missing = [], []
    for name, result in sorted(results.items()):
        path = os.path.join(data_dir, name + ".dat")
        if os.path.isfile(path):
            files.append(path)
        elif result.get("xfail") and stopped_by_assertion(result):
            # Verilator aborts on a failed assertion before it writes the data
            print(f"coverage: no data from {name}, a known issue stopped by an assertion, left out")
        else:
            missing.append(f"{name}, which ended as {result['status']}")
    return files, missing


def merge(files, output):
    print(f"coverage: merging {len(files)} data files", flush=True)
    merged = os.path.join(output, "merged.dat")
    info = os.path.join(output, "merged.info")
    for command in (["verilator_coverage", "--write", merged] + files,
                    ["verilator_coverage", "--write-info", info, merged]):
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            sys.exit(f"coverage: {' '.join(command[:3])} failed\n{result.stderr}")
    return merged, info


def rtl_files():
    """Every SystemVerilog file under rtl/, relative to the repository root."""
    found = []
    for folder, _, names in os.walk("rtl"):
        found += [os.path.join(folder, name) for name in names if name.endswith(".sv")]
    return found


def unit_of(path):
    parts = path.split("/")
    if len(parts) == 2:
        return "top"
    return parts[1]


def read_info(info):
    """Line points of rtl/, one a source line, with the largest hit count."""
    lines, unparsed = {}, []
    source = None
    with open(info) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line == "end_of_record":
                continue
            key, _, value = line.partition(":")
            if key not in INFO_KEYS:
                unparsed.append(f"{info}:{number}: {line[:80]}")
                continue
            if key == "SF":
                source = value[value.rfind("rtl/"):] if "/rtl/" in "/" + value else None
            elif source and key == "DA":
                fields = value.split(",")
                point = (source, int(fields[0]))
                lines[point] = max(lines.get(point, 0), int(fields[1]))
    return lines, unparsed


def read_data(merged):
    """Branch points of rtl/ and covergroup bins from the merged data.

    A branch point is one arm (if, else, case item, either side of ?:) at a line and column.
    Builds with other parameters repeat it under another hierarchy, and it counts as hit when
    any of them hit it.
    """
    branches, bins, unparsed = {}, {}, []
    with open(merged, encoding="latin-1") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.rstrip("\n")
            if number == 1 and text.startswith("# SystemC::Coverage"):
                continue
            match = re.match(r"C '(.*)' (\d+)$", text)
            if not match:
                unparsed.append(f"{merged}:{number}: {text[:80]!r}")
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")
                          if "\x02" in item)
            hits = int(match.group(2))
            if fields.get("t") == "covergroup":
                bins[fields["h"]] = bins.get(fields["h"], 0) + hits
            elif fields.get("page", "").startswith("v_branch/"):
                source = fields.get("f", "")
                if "/rtl/" not in "/" + source:
                    continue
                point = (source[source.rfind("rtl/"):], int(fields["l"]), fields.get("n", ""),
                         fields.get("o", ""))
                branches[point] = max(branches.get(point, 0), hits)
    return branches, bins, unparsed


def waived(point, waivers):
    return any(point[0] == path and first <= point[1] <= last
               for path, first, last, _ in waivers)


def report_code(lines, branches, waivers, output):
    ok = True
    used = set()
    holes = []

    # Check that every file of rtl/ was measured and belongs to a unit
    measured = {point[0] for point in lines}
    for path in sorted(measured | {point[0] for point in branches}):
        if unit_of(path) not in UNITS:
            ok = fail(f"{path} belongs to no unit of the report")
    for path in sorted(rtl_files()):
        if path in measured and path in NO_POINT_FILES:
            ok = fail(f"{path} is listed as giving no point but was measured")
        elif path not in measured and path not in NO_POINT_FILES:
            ok = fail(f"{path} gave no line point, so it was not measured")
    print(f"\ncoverage: {'unit':8} {'lines':>18} {'branches':>18} {'waived':>8}  result")
    for unit in UNITS:
        figures = []
        waived_count = 0
        for points in (lines, branches):
            total = covered = 0
            for point, hits in points.items():
                if unit_of(point[0]) != unit:
                    continue
                if waived(point, waivers):
                    waived_count += 1
                    used.update(w for w in waivers
                                if w[0] == point[0] and w[1] <= point[1] <= w[2])
                    continue
                total += 1
                covered += hits > 0
                if hits == 0:
                    holes.append((point, "line" if points is lines else "branch"))
            figures.append((covered, total))
        if figures[0][1] == 0:
            ok = fail(f"{unit:8} no line points found, so the unit was not measured")
            continue

        cells = []
        passed = True
        if figures[1][1] == 0 and unit not in NO_BRANCH_UNITS:
            ok = fail(f"{unit:8} no branch points found, so its branches were not measured")
            passed = False
        for covered, total in figures:
            if total == 0:
                cells.append(f"{'no points':>18}")
                continue
            percent = 100.0 * covered / total
            passed &= percent >= LIMIT
            cells.append(f"{percent:5.1f}% {covered:5}/{total:<5}")
        ok &= passed
        print(f"coverage: {unit:8} {' '.join(cells)} {waived_count:8}  "
              f"{'passed' if passed else 'FAILED'}")

    # Unreached points by file, for test writing
    with open(os.path.join(output, "holes.txt"), "w") as handle:
        for (point, kind) in sorted(holes):
            detail = " ".join(str(part) for part in point[2:])
            handle.write(f"{point[0]}:{point[1]} {kind} {detail}\n")
    unused = [w for w in waivers if w not in used]
    for path, first, last, _ in unused:
        ok = fail(f"waiver {path} {first}-{last} matches no point")
    print(f"coverage: {len(holes)} unreached points listed in {output}/holes.txt")
    return ok


def report_bins(bins, waivers):
    ok = True
    if not bins:
        return fail("no cover point data found (the cover points are built into the "
                    "top-level tests only)")
    print(f"\ncoverage: {'cover point bin':58} {'hits':>10}  result")
    hit = missed = excused = 0
    for name in sorted(bins):
        count = bins[name]
        if name in waivers:
            if count:
                ok = fail(f"{name} is waived as unreachable but was hit {count} times")
            excused += 1
            result = "cannot occur: " + waivers[name]
        elif count:
            hit += 1
            result = "hit"
        else:
            missed += 1
            result = "MISSED"
        print(f"coverage: {name:58} {count:10}  {result}")
    for name in sorted(set(waivers) - set(bins)):
        ok = fail(f"waived bin {name} is not in the data")
    print(f"coverage: cover points {hit} of {hit + missed} bins hit, {missed} missed, "
          f"{excused} that cannot occur left out")
    if missed:
        ok = fail(f"{missed} cover point bins missed")
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", default="build/coverage/data")
    parser.add_argument("--results", default="build/coverage/results.json")
    parser.add_argument("--output", default="build/coverage")
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt")
    args = parser.parse_args()

    code_waivers, bin_waivers = read_waivers(args.waivers)
    files, missing = data_files(args.data, args.results)
    ok = True
    for test in missing:
        ok = fail(f"no data from {test}")
    if not files:
        sys.exit("coverage: no test left data, so nothing was measured")

    # Merge the data of every test and read the points
    merged, info = merge(files, args.output)
    lines, unparsed = read_info(info)
    branches, bins, unparsed_data = read_data(merged)
    for line in unparsed + unparsed_data:
        ok = fail(f"unparsed line {line}")

    ok &= report_code(lines, branches, code_waivers, args.output)
    ok &= report_bins(bins, bin_waivers)
    print(f"coverage: limit {LIMIT:.0f}% of lines and of branches in every unit")
    print("coverage: " + ("passed" if ok else "FAILED"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
