#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# cov_report.py : line and branch coverage per unit, cover points
# -----------------------------------------------------------------------------
"""Sum the merged coverage file per rtl/ unit and the cover points per run.

A line or branch of the source counts once, and it is hit when any instance
in any run hits it. A missing file, a line that does not parse, a stale
exclusion or a plan point without hits fails.
"""

import argparse
import os
import re
import sys
from collections import defaultdict

POINT = re.compile(r"``(u_cov_[A-Za-z0-9_.\[\]]+)``")
RECORD = re.compile(r"^C '(.*)' (\d+)$")
EXCLUDE_KEYS = ("file", "match", "point", "reason")


def fail(message):
    print(f"coverage: FAIL: {message}")
    sys.exit(1)


def unit_of(path, rtl):
    rel = os.path.relpath(os.path.realpath(path), rtl)
    if rel.startswith(".."):
        return None
    parts = rel.split(os.sep)
    return parts[0] if len(parts) > 1 else os.path.splitext(parts[0])[0]


def read_dat(path):
    """Yield the fields and count of every record of a coverage data file."""
    try:
        dat = open(path, encoding="latin-1")
    except OSError as error:
        fail(f"{path}: {error.strerror}")
    with dat:
        for number, text in enumerate(dat, 1):
            text = text.rstrip("\n")
            if text.startswith("#"):
                continue
            match = RECORD.match(text)
            if not match:
                fail(f"{path}:{number}: unparsed line")
            try:
                fields = dict(item.split("\x02", 1)
                              for item in match.group(1).split("\x01") if item)
            except ValueError:
                fail(f"{path}:{number}: unparsed record")
            yield number, fields, int(match.group(2))


def span(fields):
    """Source lines of a point: its own line and its S list of lines and ranges."""
    lines = {int(fields["l"])}
    for part in (fields.get("S") or fields["l"]).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_design(path, rtl):
    """Hits per source line and per source branch of every rtl/ file.

    Branches are both arms of every if and conditional operator (type branch)
    and every case item. Instances and runs of one source point are merged.
    """
    lines = defaultdict(int)
    branches = defaultdict(int)
    for number, fields, count in read_dat(path):
        kind = fields.get("t")
        if kind not in ("line", "branch"):
            continue
        if "f" not in fields or "l" not in fields:
            fail(f"{path}:{number}: record without file or line")
        rel = os.path.relpath(os.path.realpath(fields["f"]), rtl)
        if rel.startswith(".."):
            continue
        try:
            covered = span(fields)
        except ValueError:
            fail(f"{path}:{number}: unparsed line span")
        for line in covered:
            lines[(rel, line)] += count
        if kind == "branch" or fields.get("o") == "case":
            key = (rel, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
            branches[key] += count
    return lines, branches


def read_exclusions(path, rtl):
    """Blocks of file, match, point and reason lines, separated by blank lines."""
    blocks, block = [], {}
    if not os.path.isfile(path):
        fail(f"{path}: no exclusion file")
    with open(path) as text:
        for number, raw in enumerate(text, 1):
            raw = raw.rstrip("\n")
            if raw.startswith("#"):
                continue
            if not raw.strip():
                if block:
                    blocks.append(block)
                block = {}
                continue
            key, sep, value = raw.partition(":")
            if raw[0] == " " and block.get("last") == "reason":
                block["reason"] += " " + raw.strip()
                continue
            if not sep or key not in EXCLUDE_KEYS or key in block:
                fail(f"{path}:{number}: unparsed line: {raw}")
            block[key] = value.strip()
            block["last"] = key
            block.setdefault("at", number)
    if block:
        blocks.append(block)
    for block in blocks:
        for key in ("file", "match", "reason"):
            if not block.get(key):
                fail(f"{path}:{block['at']}: exclusion without {key}")
        source = os.path.join(rtl, os.path.relpath(block["file"], "rtl"))
        if not os.path.isfile(source):
            fail(f"{path}:{block['at']}: no file {block['file']}")
        with open(source) as sv:
            found = [n for n, text in enumerate(sv, 1) if block["match"] in text]
        if len(found) != 1:
            fail(f"{path}:{block['at']}: '{block['match']}' is on {len(found)} lines "
                 f"of {block['file']}, not one")
        block["rel"] = os.path.relpath(source, rtl)
        block["line"] = found[0]
    return blocks


def apply_exclusions(blocks, lines, branches):
    """Drop excluded points, return the errors of exclusions that do not hold.

    An exclusion with a point drops the branches of that comment on its line,
    one without drops the line and every branch on it.
    """
    errors = []
    for block in blocks:
        where = (block["rel"], block["line"])
        what = f"exclusion {block['file']}:{block['line']} {block.get('point') or 'line'}"
        keys = [key for key in branches
                if key[:2] == where and block.get("point") in (None, "", key[3])]
        found = [branches.pop(key) for key in keys]
        if not block.get("point") and where in lines:
            found.append(lines.pop(where))
        if not found:
            errors.append(f"{what} has no point")
        elif any(found):
            errors.append(f"{what} is hit")
    return errors


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dat", required=True, help="merged coverage data file")
    parser.add_argument("--plan", required=True)
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--exclude", required=True, help="exclusions with their reasons")
    parser.add_argument("--min", type=float, required=True)
    parser.add_argument("--known", default="", help="points without a hit listed as known issues")
    parser.add_argument("runs", nargs="+", help="test=coverage.dat")
    args = parser.parse_args()
    rtl = os.path.realpath(args.rtl)

    for run in args.runs:
        test, _, path = run.partition("=")
        if not path or not os.path.isfile(path):
            fail(f"{test}: no coverage file {path}")

    # Lines and branches per unit, after exclusions
    lines, branches = read_design(args.dat, rtl)
    if not lines:
        fail(f"{args.dat}: no rtl/ records")
    exclusions = read_exclusions(args.exclude, rtl)
    errors = apply_exclusions(exclusions, lines, branches)
    units = defaultdict(lambda: [0, 0, 0, 0])
    for column, table in ((0, lines), (2, branches)):
        for (rel, *_), hits in table.items():
            figures = units[unit_of(os.path.join(rtl, rel), rtl)]
            figures[column] += hits > 0
            figures[column + 1] += 1
    excluded = defaultdict(int)
    for block in exclusions:
        excluded[unit_of(os.path.join(rtl, block["rel"]), rtl)] += 1

    # A file of instances and assigns alone has no records, a folder always has
    folders = {unit_of(os.path.join(root, name), rtl)
               for root, _, names in os.walk(rtl) for name in names if name.endswith(".sv")}
    for folder in sorted(folders - set(units) - {"gdb_pkg", "gdb_top"}):
        errors.append(f"rtl/{folder} has no coverage records")

    print(f"{'Unit':<10} {'Lines':>15} {'%':>7} {'Branches':>15} {'%':>7} {'Excluded':>9}")
    total = [0, 0, 0, 0]
    for unit in sorted(units):
        line_hit, line_all, branch_hit, branch_all = units[unit]
        total = [sum(pair) for pair in zip(total, units[unit])]
        line_pct = percent(line_hit, line_all)
        branch_pct = percent(branch_hit, branch_all)
        print(f"{unit:<10} {line_hit:>7}/{line_all:<7} {line_pct:>6.1f}% "
              f"{branch_hit:>7}/{branch_all:<7} {branch_pct:>6.1f}% {excluded[unit]:>9}")
        if line_pct < args.min:
            errors.append(f"{unit} line coverage {line_pct:.1f}% is below {args.min:.0f}%")
        if branch_pct < args.min:
            errors.append(f"{unit} branch coverage {branch_pct:.1f}% is below {args.min:.0f}%")
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    print(f"{'design':<10} {total[0]:>7}/{total[1]:<7} {line_pct:>6.1f}% "
          f"{total[2]:>7}/{total[3]:<7} {branch_pct:>6.1f}% {len(exclusions):>9}")

    # Cover points of the test plan, with the tests that hit them
    with open(args.plan) as plan:
        planned = list(dict.fromkeys(POINT.findall(plan.read())))
    if not planned:
        fail(f"{args.plan}: no cover points named")
    hits = defaultdict(int)
    tests = defaultdict(list)
    for run in args.runs:
        test, _, path = run.partition("=")
        for _, fields, count in read_dat(path):
            hier = fields.get("h", "")
            if fields.get("t") != "user" or "u_cov_" not in hier:
                continue
            point = hier[hier.index("u_cov_"):]
            for mangled, plain in (("__BRA__", "["), ("__KET__", "]"), ("__DOT__", ".")):
                point = point.replace(mangled, plain)
            hits[point] += count
            if count and test not in tests[point]:
                tests[point].append(test)

    known = set(args.known.split())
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
    for error in errors:
        print(f"coverage: FAIL: {error}")
    if errors:
        sys.exit(1)
    print("coverage: PASS")


if __name__ == "__main__":
    main()
