#!/usr/bin/env python3
# Line and branch coverage of rtl/

import re
import sys

LIMIT = 90.0


def read_waivers(path):
    waivers = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = re.match(r"(\S+)\s+(\d+)(?:-(\d+))?\s+(\S.*)$", line.strip())
            if not match:
                sys.exit(f"coverage: {path}:{number}: expected file, line or range, and a reason")
            first = int(match.group(2))
            last = int(match.group(3) or first)
            waivers.append((match.group(1), first, last))
    return waivers


def main():
    info, waiver_path = sys.argv[1], sys.argv[2]
    waivers = read_waivers(waiver_path)
    totals = {}
    source = None

    # Collect rtl/ points from the lcov data
    with open(info) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("SF:"):
                source = line[3:]
                source = source[source.find("rtl/"):] if "rtl/" in source else None
            elif source and (line.startswith("DA:") or line.startswith("BRDA:")):
                kind = "line" if line.startswith("DA:") else "branch"
                fields = line.split(":", 1)[1].split(",")
                number, hits = int(fields[0]), fields[-1]
                if any(source == path and first <= number <= last for path, first, last in waivers):
                    kind += " waived"
                key = (source, kind)
                points, covered = totals.get(key, (0, 0))
                totals[key] = (points + 1, covered + (hits not in ("0", "-")))

    # Report per file and in total
    failed = False
    for kind in ("line", "branch"):
        points = sum(value[0] for (path, name), value in totals.items() if name == kind)
        covered = sum(value[1] for (path, name), value in totals.items() if name == kind)
        waived = sum(value[0] for (path, name), value in totals.items() if name == kind + " waived")
        if points == 0:
            print(f"coverage: no {kind} points found in rtl/")
            failed = True
            continue
        for (path, name), (file_points, file_covered) in sorted(totals.items()):
            if name == kind:
                print(f"coverage: {kind:6} {100 * file_covered / file_points:6.1f}%  {path}")
        percent = 100 * covered / points
        print(f"coverage: {kind} total {percent:.1f}% of {points} points "
              f"({waived} waived), limit {LIMIT:.0f}%")
        failed |= percent < LIMIT
    print("coverage: " + ("FAILED" if failed else "passed"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
