#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# check_plan.py : test targets and cover points against the test plan
# -----------------------------------------------------------------------------
"""Fail when a test target, formal task, check or cover point has no line.

The targets come from the make database of the repository. Every test-*
target, every check of CHECKS and every task of formal/*.sby must head a row
of a list-table in doc/test_plan.rst. A row may name several in its first
cell, separated by commas, and a name that starts with a hyphen replaces as
many hyphen-separated words at the end of the first name as it holds
(test-top-sched-head, -mid gives test-top-sched-mid). Every test-* name
that heads a row must in turn be a make target. Every twin of
FORMAL_SVA must be named in the plan, and so must every cover property of
dv/cov, by instance and property as cov_report.py reads them. Every test of
TOP_KNOWN and every task of FORMAL_KNOWN must be named in the known issues of
the README.
"""

import os
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
PLAN = ROOT / "doc/test_plan.rst"
README = ROOT / "README.md"
CHECKS = ("lint", "lint-tb", "elab", "formal", "formal-sva", "formal-eqy", "mutants",
          "coverage", "coverage-report", "synth", "pnr", "netlist-x", "netlist-single",
          "netlist-test", "netlist-cells")
POINT = re.compile(r"``(u_cov_[A-Za-z0-9_.\[\]]+)``")


def fail(message):
    sys.exit(f"check_plan: FAIL: {message}")


def make_database():
    env = {key: value for key, value in os.environ.items()
           if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    result = subprocess.run(["make", "-C", str(ROOT), "-pRrq", "check-plan-no-target"],
                            capture_output=True, text=True, env=env)
    if "FORMAL_SVA" not in result.stdout:
        fail(f"no make database: {result.stderr.strip()}")
    targets = set(re.findall(r"^([A-Za-z0-9_.-]+):", result.stdout, re.M))
    lists = {}
    for name in ("FORMAL_SVA", "TOP_KNOWN", "FORMAL_KNOWN"):
        value = re.search(rf"^{name}\s*:?=(.*)$", result.stdout, re.M)
        if value is None:
            fail(f"{name} is not in the make database")
        lists[name] = value.group(1).split()
    if not lists["FORMAL_SVA"]:
        fail("FORMAL_SVA is empty")
    return targets, lists


def formal_tasks():
    tasks = set()
    files = sorted((ROOT / "formal").glob("*.sby"))
    if not files:
        fail("no .sby files in formal/")
    for sby in files:
        text = sby.read_text()
        section = re.search(r"^\[tasks\]\n(.*?)^\[", text, re.M | re.S)
        if section is None:
            tasks.add(sby.stem)
            continue
        names = [line.split()[0] for line in section.group(1).splitlines()
                 if line.strip() and not line.startswith("#")]
        if not names:
            fail(f"{sby.name}: empty [tasks] section")
        tasks.update(f"{sby.stem}_{name}" for name in names)
    return tasks


def expand(cell):
    names = []
    for item in (part.strip() for part in cell.split(",")):
        item = item.strip("`")
        if item.startswith("-") and names:
            words = item[1:].split("-")
            names.append("-".join(names[0].split("-")[:-len(words)] + words))
        elif item:
            names.append(item.split()[0])
    return names


def row_heads(text):
    """First cells of every list-table row, continuation lines joined."""
    heads = []
    current = None
    for line in text.splitlines():
        if line.startswith("   * - "):
            current = line[7:].strip()
        elif current is not None and line.startswith("       ") and line.strip():
            current += " " + line.strip()
        else:
            if current is not None:
                heads.append(current)
            current = None
    if current is not None:
        heads.append(current)
    return heads


def cover_points():
    cov = ROOT / "dv/cov"
    bind = (cov / "gdb_cov_bind.sv").read_text()
    instances = dict(re.findall(r"^bind\s+\w+\s+(gdb_cov_\w+)\s+(u_cov_\w+)", bind, re.M))
    points = set()
    for source in sorted(cov.glob("gdb_cov_*.sv")):
        text = source.read_text()
        module = re.search(r"^module\s+(gdb_cov_\w+)", text, re.M)
        if module is None:
            continue
        if module.group(1) not in instances:
            fail(f"{source.name}: {module.group(1)} is not bound in gdb_cov_bind.sv")
        names = set(re.findall(r"^\s*(cp_\w+)\s*:\s*$", text, re.M))
        names |= set(re.findall(r"^\s*(cp_\w+)\s*:\s*cover\b", text, re.M))
        names |= set(re.findall(r"^\s*`GDB_COV_\w+\((cp_\w+)", text, re.M))
        if not names:
            fail(f"{source.name}: no cover points found")
        points.update(f"{instances[module.group(1)]}.{name}" for name in names)
    if not points:
        fail("no cover modules in dv/cov")
    return points


def main():
    text = PLAN.read_text()
    listed = set()
    for head in row_heads(text):
        listed.update(expand(head))

    targets, lists = make_database()
    twins = lists["FORMAL_SVA"]
    wanted = {name for name in targets if name.startswith("test-")}
    missing_checks = [name for name in CHECKS if name not in targets]
    if missing_checks:
        fail(f"checks that are no make target: {' '.join(missing_checks)}")
    wanted.update(CHECKS)
    wanted.update(formal_tasks())

    errors = [f"{name} has no line in the test plan" for name in sorted(wanted - listed)]
    errors += [f"{name} of the test plan is no make target"
               for name in sorted(listed - targets) if name.startswith("test-")]
    errors += [f"twin gdb_{name}_formal_tb is not named in the test plan"
               for name in twins if f"gdb_{name}_formal_tb" not in text]

    planned = set(POINT.findall(text))
    points = cover_points()
    errors += [f"cover point {point} is not named in the test plan"
               for point in sorted(points - planned)]
    errors += [f"cover point {point} of the test plan is not in dv/cov"
               for point in sorted(planned - points)]

    readme = README.read_text()
    start = readme.find("## Known issues")
    if start < 0:
        fail("README has no known issues section")
    end = readme.find("\n## ", start + 1)
    issues = readme[start:end if end > 0 else len(readme)]
    known = [f"test-top-{name}" for name in lists["TOP_KNOWN"]] + lists["FORMAL_KNOWN"]
    errors += [f"{name} is listed as known but not named in the README's known issues"
               for name in known if not re.search(rf"(?<![\w-]){re.escape(name)}(?![\w-])", issues)]

    for error in errors:
        print(f"check_plan: FAIL: {error}")
    if errors:
        sys.exit(1)
    print(f"check_plan: {len(wanted)} targets and tasks, {len(twins)} twins and "
          f"{len(points)} cover points in the test plan, {len(known)} known failures "
          f"in the README")


if __name__ == "__main__":
    main()
