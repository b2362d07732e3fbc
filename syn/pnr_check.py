#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# pnr_check.py : layout pass criteria from the flow reports
# -----------------------------------------------------------------------------

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
FLOP_MAX_BITS = 4096
FINISH_SECTIONS = (
    "finish report_worst_slack",
    "finish report_tns",
    "finish setup_violation_count",
    "finish hold_violation_count",
)


def read(path, misses):
    if not path.is_file():
        misses.append(f"missing report {path.name}")
        return None
    return path.read_text(errors="replace")


def number(text):
    try:
        return float(text)
    except ValueError:
        return None


def check_signoff(text, misses, figures):
    for corner in CORNERS:
        match = re.search(rf"^corner {corner} (.*)$", text, re.M)
        if not match:
            misses.append(f"no timing line for corner {corner}")
            continue
        fields = dict(re.findall(r"(\w+) (\S+)", match.group(1)))
        for name in ("setup_ws", "hold_ws", "recovery_ws", "removal_ws"):
            value = number(fields.get(name, ""))
            if value is None:
                misses.append(f"{corner} {name} is {fields.get(name, 'absent')}")
            elif value < 0:
                misses.append(f"{corner} {name} {value:.1f} ps")
            figures[f"{corner} {name}"] = fields.get(name, "absent")

    match = re.search(r"^signal_nets (\d+) unrouted_nets (\d+)$", text, re.M)
    if not match:
        misses.append("no routing line")
    else:
        nets, unrouted = int(match.group(1)), int(match.group(2))
        figures["signal nets"] = nets
        figures["unrouted nets"] = unrouted
        if nets == 0 or unrouted != 0:
            misses.append(f"{unrouted} of {nets} signal nets unrouted")

    match = re.search(r"^std_cells (\d+) macros (\d+)$", text, re.M)
    if not match:
        misses.append("no cell count line")
    else:
        figures["standard cells"] = int(match.group(1))
        figures["macros"] = int(match.group(2))


def check_route(text, misses, figures):
    counts = re.findall(r"Number of violations = (\d+)", text)
    if not counts:
        misses.append("no violation count in the detailed route log")
        return
    figures["router DRC violations"] = int(counts[-1])
    if int(counts[-1]) != 0:
        misses.append(f"{counts[-1]} router DRC violations")
    match = re.search(r"Total wire length = ([\d.]+) um", text)
    if match:
        figures["wire length um"] = match.group(1)


def check_finish(text, misses):
    for section in FINISH_SECTIONS:
        if section not in text:
            misses.append(f"no section '{section}' in 6_finish.rpt")
    for kind in ("setup", "hold"):
        match = re.search(rf"^{kind} violation count (\d+)$", text, re.M)
        if not match:
            misses.append(f"no {kind} violation count in 6_finish.rpt")
        elif int(match.group(1)) != 0:
            misses.append(f"{match.group(1)} {kind} violations in 6_finish.rpt")


# Writable arrays over 4,096 bits belong in the macros
def check_memories(path, misses):
    if not path.is_file():
        misses.append("missing mem.json")
        return
    modules = json.loads(path.read_text())["modules"]
    for module in modules.values():
        for name, cell in module["cells"].items():
            if not cell["type"].startswith("$mem"):
                continue
            params = cell["parameters"]
            bits = int(params["SIZE"], 2) * int(params["WIDTH"], 2)
            if int(params.get("WR_PORTS", "0"), 2) > 0 and bits > FLOP_MAX_BITS:
                misses.append(f"writable memory of {bits} bits in flops: {name}")


def check_oversize(work, text, misses, figures):
    match = re.search(r"^cells (\d+) limit (\d+)$", text, re.M)
    if not match:
        misses.append("unparsed oversize.txt")
        return
    figures["synthesized cells"] = int(match.group(1))
    misses.append(f"not laid out, {match.group(1)} cells over the limit of {match.group(2)}")
    text = read(work / "sta.log", misses)
    if text is None:
        return
    match = re.search(r"^summary \S+ cells (\d+) wns (\S+) ps tns (\S+) ps$", text, re.M)
    if not match:
        misses.append("no summary line in sta.log")
        return
    figures["WC setup_ws before placement"] = match.group(2)


# A report left from an earlier layout must not stand for a run that stopped
# after a new synthesis
def check_fresh(paths, netlist, misses):
    if not netlist.is_file():
        misses.append(f"missing netlist {netlist.name}")
        return
    for path in paths:
        if path.is_file() and path.stat().st_mtime < netlist.stat().st_mtime:
            misses.append(f"{path.name} is older than {netlist.name}")


def check_unit(work, unit):
    reports = work / "reports" / "asap7" / unit / "base"
    results = work / "results" / "asap7" / unit / "base"
    logs = work / "logs" / "asap7" / unit / "base"
    misses = []
    figures = {}

    check_memories(results / "mem.json", misses)
    text = read(reports / "synth_stat.txt", misses)
    if text is not None:
        match = re.search(r"^\s*(\d+)\s+\S+\s+cells$", text, re.M)
        if match:
            figures["synthesized cells"] = int(match.group(1))
        else:
            misses.append("no cell count in synth_stat.txt")

    if (work / "oversize.txt").is_file():
        check_oversize(work, (work / "oversize.txt").read_text(), misses, figures)
    else:
        text = read(reports / "6_gdb_signoff.rpt", misses)
        if text is not None:
            check_signoff(text, misses, figures)
        text = read(logs / "5_2_route.log", misses)
        if text is not None:
            check_route(text, misses, figures)
        text = read(reports / "6_finish.rpt", misses)
        if text is not None:
            check_finish(text, misses)
        check_fresh(
            (reports / "6_gdb_signoff.rpt", logs / "5_2_route.log", reports / "6_finish.rpt"),
            results / "1_2_yosys.v",
            misses,
        )

    # Run time is a figure, not a criterion
    timing = work / "time.txt"
    if timing.is_file():
        figures["run time"] = ", ".join(timing.read_text().split("\n")).strip(", ")

    print(f"{unit}")
    for name, value in figures.items():
        print(f"  {name:30} {value}")
    for miss in misses:
        print(f"  MISS {miss}")
    print(f"  {'FAIL' if misses else 'PASS'}")
    return not misses


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_check.py PNR_DIR UNIT...")
    pnr_dir = Path(sys.argv[1])
    results = [check_unit(pnr_dir / unit, unit) for unit in sys.argv[2:]]
    print(f"{sum(results)} of {len(results)} units pass")
    sys.exit(0 if all(results) else 1)


if __name__ == "__main__":
    main()
