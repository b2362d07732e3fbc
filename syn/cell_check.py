#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# cell_check.py : flattened cell functions against the platform models
# -----------------------------------------------------------------------------

import gzip
import os
import re
import subprocess
import sys
from pathlib import Path

SUFFIX = "_ASAP7_75t_"
CYCLES = 400
SAMPLES_SHOWN = 4


def fail(message):
    sys.exit(f"cell_check: FAIL: {message}")


def run(command, log, cwd):
    with open(log, "w") as out:
        status = subprocess.run(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT).returncode
    if status != 0:
        sys.stdout.write(Path(log).read_text(errors="replace")[-4000:])
        fail(f"{command[0]} stopped with status {status}, see {log}")


# -----------------------------------------------------------------------------
# Cells, Liberty pins and models
# -----------------------------------------------------------------------------
def netlist_cells(path):
    text = Path(path).read_text()
    pattern = rf"^\s*(\w+{SUFFIX}\w+)\s+\S+\s*\("
    return sorted(set(re.findall(pattern, text, re.M)))


def group(text, start):
    depth = 1
    for position in range(start, len(text)):
        depth += {"{": 1, "}": -1}.get(text[position], 0)
        if depth == 0:
            return text[start:position]
    return text[start:]


def liberty_cells(libdir, wanted):
    cells = {}
    files = sorted(libdir.glob("asap7sc7p5t_*_RVT_SS_nldm_*.lib*"))
    if not files:
        fail(f"no slow-corner RVT Liberty files in {libdir}")
    for lib in files:
        opener = gzip.open if lib.suffix == ".gz" else open
        with opener(lib, "rt") as handle:
            text = handle.read()
        parts = re.split(r"^\s*cell\s*\(\s*\"?(\w+)\"?\s*\)", text, flags=re.M)
        for name, body in zip(parts[1::2], parts[2::2]):
            if name not in wanted:
                continue
            pins = {}
            for match in re.finditer(r"(?<![\w])pin\s*\(\s*\"?(\w+)\"?\s*\)\s*\{", body):
                direction = re.search(r"direction\s*:\s*(\w+)", group(body, match.end()))
                if direction is None or direction.group(1) not in ("input", "output"):
                    fail(f"{name}: pin {match.group(1)} has no input or output direction")
                pins[match.group(1)] = direction.group(1)
            state = re.search(r"^\s*(ff|latch)\s*\(.*?\{(.*?)\}", body, re.M | re.S)
            sequential = None
            if state:
                fields = dict(re.findall(r"(\w+)\s*:\s*\"([^\"]*)\"", state.group(2)))
                clock = fields.get("clocked_on" if state.group(1) == "ff" else "enable", "")
                sequential = {"clock": clock.lstrip("!"), "async": {}}
                for field in ("clear", "preset"):
                    if field in fields:
                        match = re.fullmatch(r"(!?)(\w+)", fields[field].strip())
                        if match is None:
                            fail(f"{name}: {field} {fields[field]} is not a single pin")
                        sequential["async"][match.group(2)] = 0 if match.group(1) else 1
            cells[name] = {"pins": pins, "seq": sequential}
    return cells


def model_ports(files, wanted):
    ports = {}
    for model in files:
        text = Path(model).read_text(errors="replace")
        for name, body in re.findall(r"^\s*module\s+(\w+)\b(.*?)^\s*endmodule", text, re.M | re.S):
            if name in wanted:
                pins = {}
                for direction, names in re.findall(r"^\s*(input|output)\s+([^;]+);", body, re.M):
                    for pin in names.split(","):
                        pins[pin.strip()] = direction
                ports[name] = pins
    return ports


# -----------------------------------------------------------------------------
# Generated Verilog
# -----------------------------------------------------------------------------
def wrapper_name(cell):
    return "lib_" + cell.replace(SUFFIX, "_")


def connect(pins, prefix=""):
    return ", ".join(f".{pin}({prefix}{pin})" for pin in pins)


def wrappers(cells, info):
    lines = []
    top_ports = []
    top_body = []
    for index, cell in enumerate(cells):
        pins = info[cell]["pins"]
        lines.append(f"module {wrapper_name(cell)} ({', '.join(pins)});")
        lines += [f"  {pins[pin]} {pin};" for pin in pins]
        lines += [f"  {cell} u_cell ({connect(pins)});", "endmodule", ""]
        prefix = f"c{index}_"
        top_ports += [f"{pins[pin]} {prefix}{pin}" for pin in pins]
        top_body.append(f"  {wrapper_name(cell)} u_{index} ({connect(pins, prefix)});")
    lines.append("module cells_top (")
    lines.append(",\n".join(f"  {port}" for port in top_ports))
    lines.append(");")
    lines += top_body + ["endmodule", ""]
    return "\n".join(lines)


def bench(index, cell, pins, sequential):
    inputs = [pin for pin in pins if pins[pin] == "input"]
    outputs = [pin for pin in pins if pins[pin] == "output"]
    shown = " ".join(f"{pin}=%b" for pin in inputs)
    lines = [f"module check_{index};"]
    if inputs:
        lines.append(f"  reg {', '.join(inputs)};")
    lines.append(f"  wire {', '.join(f'model_{pin}, flat_{pin}' for pin in outputs)};")
    lines.append(f"  integer vectors = 0, errors = 0, step, seed = {index + 1};")
    lines.append(f"  {cell} u_model ({connect(inputs)}"
                 f"{', ' if inputs else ''}{connect(outputs, 'model_')});")
    lines.append(f"  {wrapper_name(cell)} u_flat ({connect(inputs)}"
                 f"{', ' if inputs else ''}{connect(outputs, 'flat_')});")

    # Compare every output
    lines.append("  task compare;")
    lines.append("    begin")
    lines.append("      vectors = vectors + 1;")
    for pin in outputs:
        lines.append(f"      if (model_{pin} !== flat_{pin}) begin")
        lines.append("        errors = errors + 1;")
        lines.append(f"        if (errors <= {SAMPLES_SHOWN})")
        lines.append(f"          $display(\"MISMATCH {cell} step %0d {shown} {pin} model %b "
                     f"liberty %b\", step{''.join(f', {p}' for p in inputs)}, "
                     f"model_{pin}, flat_{pin});")
        lines.append("      end")
    lines.append("    end")
    lines.append("  endtask")

    lines.append("  initial begin")
    if sequential is None:
        # Every input combination
        width = len(inputs)
        lines.append(f"    for (step = 0; step < {2 ** width}; step = step + 1) begin")
        if inputs:
            lines.append(f"      {{{', '.join(inputs)}}} = step;")
        lines += ["      #1;", "      compare;", "    end"]
    else:
        # Random data and asserted async pins around every clock edge
        clock = sequential["clock"]
        active = sequential["async"]
        data = [pin for pin in inputs if pin != clock and pin not in active]

        # Only one set or reset pin moves at a time. Released together, the
        # model's UDP takes them in evaluation order, where the Liberty
        # function has no defined result.
        def shuffle(pins, indent):
            out = [f"{indent}{pin} = $random(seed);" for pin in pins]
            if active:
                out.append(f"{indent}case ($unsigned($random(seed)) % {2 * len(active)})")
                for position, pin in enumerate(active):
                    out.append(f"{indent}  {position}: {pin} = ($random(seed) & 3) == 0 ? "
                               f"1'b{active[pin]} : 1'b{1 - active[pin]};")
                out.append(f"{indent}  default: ;")
                out.append(f"{indent}endcase")
            return out

        lines.append(f"    {clock} = 1'b0;")
        lines += [f"    {pin} = 1'b{1 - level};" for pin, level in active.items()]
        lines.append(f"    for (step = 0; step < {CYCLES}; step = step + 1) begin")
        lines += shuffle(data, "      ")
        lines += ["      #2;", "      compare;", f"      {clock} = 1'b1;", "      #2;",
                  "      compare;"]
        lines += shuffle([], "      ")
        lines += ["      #2;", "      compare;", f"      {clock} = 1'b0;", "      #2;",
                  "      compare;", "    end"]
    lines.append(f"    $display(\"DONE {cell} %0d %0d\", vectors, errors);")
    lines += ["  end", "endmodule", ""]
    return "\n".join(lines)


# -----------------------------------------------------------------------------
# Check
# -----------------------------------------------------------------------------
def main():
    if len(sys.argv) < 4:
        sys.exit("usage: cell_check.py NETLIST OUTDIR MODEL...")
    netlist, out, models = sys.argv[1], Path(sys.argv[2]).resolve(), sys.argv[3:]
    flow = os.environ.get("FLOW_HOME", "")
    root = Path(__file__).resolve().parents[1]
    if not flow or not Path(flow, "platforms/asap7").is_dir():
        fail("FLOW_HOME has no asap7 platform")
    models = [model for model in models if Path(model).is_file()]
    if not models:
        fail("no cell models")
    out.mkdir(parents=True, exist_ok=True)

    cells = netlist_cells(netlist)
    if not cells:
        fail(f"no ASAP7 cells in {netlist}")
    info = liberty_cells(Path(flow, "platforms/asap7/lib/NLDM"), set(cells))
    ports = model_ports(models, set(cells))
    errors = []
    for cell in cells:
        if cell not in info:
            errors.append(f"{cell}: not in the Liberty files")
        elif cell not in ports:
            errors.append(f"{cell}: no Verilog model")
        elif info[cell]["pins"] != ports[cell]:
            errors.append(f"{cell}: Liberty pins {info[cell]['pins']} model {ports[cell]}")
        elif info[cell]["seq"] is not None and info[cell]["seq"]["clock"] not in info[cell]["pins"]:
            errors.append(f"{cell}: clock {info[cell]['seq']['clock']} is not a pin")
    if errors:
        fail("cannot compare\n  " + "\n  ".join(errors))

    # Liberty functions through the netlist conversion itself
    (out / "cells.v").write_text(wrappers(cells, info))
    env = dict(os.environ, FLAT_TOP="cells_top", FLAT_IN=str(out / "cells.v"),
               FLAT_OUT=str(out / "flat.v"))
    with open(out / "yosys.log", "w") as log:
        status = subprocess.run([os.environ.get("YOSYS", "yosys"), "-q", "-l", "flatten.log",
                                 "-c", str(root / "syn/flatten.tcl")], cwd=out, env=env,
                                stdout=log, stderr=subprocess.STDOUT).returncode
    if status != 0:
        fail(f"flatten.tcl stopped with status {status}, see {out / 'flatten.log'}")

    benches = [bench(index, cell, info[cell]["pins"], info[cell]["seq"])
               for index, cell in enumerate(cells)]
    benches.append("module cell_bench;")
    benches += [f"  check_{index} u_check_{index} ();" for index in range(len(cells))]
    benches.append("endmodule\n")
    (out / "bench.v").write_text("\n".join(benches))

    run([os.environ.get("IVERILOG", "iverilog"), "-g2012", "-o", "bench.vvp", "-s", "cell_bench",
         "bench.v", "flat.v"] + [str(Path(model).resolve()) for model in models],
        out / "compile.log", out)
    run([os.environ.get("VVP", "vvp"), "-n", "bench.vvp"], out / "run.log", out)

    # Every cell must report, and with no mismatch
    text = (out / "run.log").read_text()
    done = {name: (int(vectors), int(wrong))
            for name, vectors, wrong in re.findall(r"^DONE (\w+) (\d+) (\d+)$", text, re.M)}
    failed = 0
    for cell in cells:
        kind = "sequential" if info[cell]["seq"] else "combinational"
        if cell not in done or done[cell][0] == 0:
            print(f"FAIL {cell:24s} {kind:13s} not compared")
            failed += 1
            continue
        vectors, wrong = done[cell]
        print(f"{'FAIL' if wrong else 'PASS'} {cell:24s} {kind:13s} {vectors:5d} vectors "
              f"{wrong:5d} mismatches")
        failed += bool(wrong)
    for line in re.findall(r"^MISMATCH .*$", text, re.M):
        print(line)
    print(f"cell_check: {len(cells)} cell types, {len(cells) - failed} agree, {failed} fail")
    if failed:
        sys.exit(1)


if __name__ == "__main__":
    main()
