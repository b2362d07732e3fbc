#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# cov_report.py : sums verilator_coverage output per unit
# -----------------------------------------------------------------------------
"""Sum the merged lcov file per rtl/ folder and the cover points per run.

Every figure is a sum over records written by verilator_coverage. A missing
file, a line that does not parse or a plan point without hits fails.
"""

import argparse
import os
import re
import sys
from collections import defaultdict

POINT = re.compile(r"``(u_cov_[A-Za-z0-9_.\[\]]+)``")
RECORD = re.compile(r"^C '(.*)' (\d+)$")


def fail(message):
    print(f"coverage: FAIL: {message}")
    sys.exit(1)


def unit_of(path, rtl):
    rel = os.path.relpath(os.path.realpath(path), rtl)
    if rel.startswith(".."):
        return None
    parts = rel.split(os.sep)
    return parts[0] if len(parts) > 1 else os.path.splitext(parts[0])[0]


def read_info(path, rtl):
    lines = defaultdict(lambda: [0, 0])
    branches = defaultdict(lambda: [0, 0])
    files = set()
    unit = None
    with open(path) as info:
        for number, text in enumerate(info, 1):
            text = text.strip()
            key, _, value = text.partition(":")
            if key == "SF":
                unit = unit_of(value, rtl)
                if unit is not None:
                    files.add(os.path.relpath(os.path.realpath(value), rtl))
            elif key == "DA" and unit is not None:
                hits = int(value.split(",")[1])
                lines[unit][0] += hits > 0
                lines[unit][1] += 1
            elif key == "BRDA" and unit is not None:
                hits = value.split(",")[3]
                branches[unit][0] += hits not in ("0", "-")
                branches[unit][1] += 1
            elif key in ("TN", "DA", "BRDA", "BRF", "BRH", "LF", "LH") or text == "end_of_record":
                pass
            else:
                fail(f"{path}:{number}: unparsed line: {text}")
    return lines, branches, files


def read_points(path):
    points = defaultdict(int)
    with open(path) as dat:
        for number, text in enumerate(dat, 1):
            text = text.rstrip("\n")
            if text.startswith("#"):
                continue
            match = RECORD.match(text)
            if not match:
                fail(f"{path}:{number}: unparsed line")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            hier = fields.get("h", "")
            if fields.get("t") == "user" and "u_cov_" in hier:
                point = hier[hier.index("u_cov_"):]
                for mangled, plain in (("__BRA__", "["), ("__KET__", "]"), ("__DOT__", ".")):
                    point = point.replace(mangled, plain)
                points[point] += int(match.group(2))
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--info", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--min", type=float, required=True)
    parser.add_argument("--known", default="", help="points without a hit listed as known issues")
    parser.add_argument("runs", nargs="+", help="test=coverage.dat")
    args = parser.parse_args()
    rtl = os.path.realpath(args.rtl)

    for run in args.runs:
        test, _, path = run.partition("=")
        if not path or not os.path.isfile(path):
            fail(f"{test}: no coverage file {path}")

    # Lines and branches per unit
    lines, branches, files = read_info(args.info, rtl)
    if not lines:
        fail(f"{args.info}: no rtl/ records")
    # A file of instances and assigns alone has no records, a folder always has
    folders = {unit_of(os.path.join(root, name), rtl)
               for root, _, names in os.walk(rtl) for name in names if name.endswith(".sv")}
    for folder in sorted(folders - {unit_of(os.path.join(rtl, name), rtl) for name in files}):
        if folder not in ("gdb_pkg", "gdb_top"):
            fail(f"rtl/{folder} has no coverage records")

    print(f"{'Unit':<10} {'Lines':>15} {'%':>7} {'Branches':>15} {'%':>7}")
    total_lines, total_branches = [0, 0], [0, 0]
    for unit in sorted(lines):
        line_hit, line_all = lines[unit]
        branch_hit, branch_all = branches[unit]
        total_lines = [total_lines[0] + line_hit, total_lines[1] + line_all]
        total_branches = [total_branches[0] + branch_hit, total_branches[1] + branch_all]
        print(f"{unit:<10} {line_hit:>7}/{line_all:<7} {percent(line_hit, line_all):>6.1f}% "
              f"{branch_hit:>7}/{branch_all:<7} {percent(branch_hit, branch_all):>6.1f}%")
    line_pct = percent(*total_lines)
    branch_pct = percent(*total_branches)
    print(f"{'design':<10} {total_lines[0]:>7}/{total_lines[1]:<7} {line_pct:>6.1f}% "
          f"{total_branches[0]:>7}/{total_branches[1]:<7} {branch_pct:>6.1f}%")

    # Cover points of the test plan, with the tests that hit them
    with open(args.plan) as plan:
        planned = list(dict.fromkeys(POINT.findall(plan.read())))
    if not planned:
        fail(f"{args.plan}: no cover points named")
    hits = defaultdict(int)
    tests = defaultdict(list)
    for run in args.runs:
        test, _, path = run.partition("=")
        for point, count in read_points(path).items():
            hits[point] += count
            if count and test not in tests[point]:
                tests[point].append(test)

    known = set(args.known.split())
    errors = []
    print(f"\n{'Cover point':<44} {'Hits':>10}  Tests")
    for point in planned:
        print(f"{point:<44} {hits.get(point, 0):>10}  {' '.join(tests[point]) or '-'}")
        if point not in hits:
            errors.append(f"{point} is not in any coverage file")
        elif hits[point] == 0 and point in known:
            print(f"coverage: {point} has no hit (known issue in the README)")
        elif hits[point] == 0:
            errors.append(f"{point} has no hit")
        elif point in known:
            print(f"coverage: {point} is hit now, take it off COV_KNOWN")
    for point in sorted(set(hits) - set(planned)):
        errors.append(f"{point} is not named in the test plan")

    zero = sum(1 for point in planned if hits.get(point, 0) == 0)
    print(f"\n{len(planned)} cover points, {zero} without a hit")
    if line_pct < args.min:
        errors.append(f"line coverage {line_pct:.1f}% is below {args.min:.0f}%")
    if branch_pct < args.min:
        errors.append(f"branch coverage {branch_pct:.1f}% is below {args.min:.0f}%")
    for error in errors:
        print(f"coverage: FAIL: {error}")
    if errors:
        sys.exit(1)
    print("coverage: PASS")


if __name__ == "__main__":
    main()
