#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# check_regs.py : register header against the interface document
# -----------------------------------------------------------------------------
"""Compare sw/include/gdb_regs.h with the tables of doc/interface.rst.

The register map, the CTRL and STATUS fields, the interrupt causes, the
counter count, the opcodes and the status codes are read from the document
and written as C static assertions on the header's macros, which gcc then
compiles. Every GDB_REG_, GDB_IRQ_, GDB_OP_ and GDB_ST_ name of the header
must also appear in the document. A table that is missing or has no rows is
an error.
"""

import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[3]
DOC = ROOT / "doc/interface.rst"
HEADER = ROOT / "sw/include/gdb_regs.h"


def read_table(text, title):
    """Rows of the list-table with this title, each a list of cell strings."""
    start = text.find(f".. list-table:: {title}")
    if start < 0:
        sys.exit(f"check_regs: table '{title}' not found")
    rows = []
    for line in text[start:].splitlines()[1:]:
        if line.startswith("   * -"):
            rows.append([line[6:].strip()])
        elif line.startswith("     -") and rows:
            rows[-1].append(line[6:].strip())
        elif line.startswith("       ") and rows:
            rows[-1][-1] += " " + line.strip()
        elif line.strip() and not line.startswith("   :"):
            break
    if len(rows) < 2:
        sys.exit(f"check_regs: table '{title}' has no rows")
    return rows[1:]


def main():
    doc = DOC.read_text()
    header = HEADER.read_text()
    checks = []
    named = {"REG": set(), "IRQ": set(), "OP": set(), "ST": set()}

    def check(expr, what):
        checks.append(f'_Static_assert({expr}, "{what}");')

    # Register map
    for offset, name, _access, reset, fields in read_table(doc, "Register map"):
        base = name.split("[")[0]
        named["REG"].add(base)
        array = re.fullmatch(r"(0x[0-9A-Fa-f]+) \+ 4\w", offset)
        if array:
            check(f"GDB_REG_{base}(1) == {array.group(1)}u + 4u", f"{name} offset")
        else:
            check(f"GDB_REG_{base} == {offset}u", f"{name} offset")
        value = int(reset, 16)
        for macro in (f"GDB_{base}_RESET", f"GDB_{base}_VALUE"):
            checks.append(f"#ifdef {macro}")
            check(f"{macro} == 0x{value:X}u", f"{name} reset")
            checks.append("#endif")
        if value and base not in ("CHAIN",):
            checks.append(f"#if !defined(GDB_{base}_RESET) && !defined(GDB_{base}_VALUE)")
            checks.append(f'#error "{name} reset value 0x{value:X} not in the header"')
            checks.append("#endif")
        if base in ("CTRL", "STATUS"):
            for bit, field in re.findall(r"\[(\d+)\] ([A-Z_]+)", fields):
                check(f"GDB_{base}_{field} == (1u << {bit})", f"{base}.{field}")

    # Interrupt causes
    bits = []
    for bit, name, _when in read_table(doc, "Interrupt causes"):
        named["IRQ"].add(name)
        bits.append(int(bit))
        check(f"GDB_IRQ_{name} == (1u << {bit})", f"IRQ {name}")
    check(f"GDB_IRQ_ALL == 0x{(1 << (max(bits) + 1)) - 1:X}u", "IRQ_ALL")

    # Counters
    indices = []
    for index, _counts in read_table(doc, "Counters"):
        indices += [int(i) for i in re.findall(r"\d+", index)]
    check(f"GDB_NUM_COUNTERS_REG == {max(indices) + 1}u", "counter count")

    # Opcodes and status codes
    for row in read_table(doc, "Commands"):
        name = row[1].upper().replace(" ", "_")
        named["OP"].add(name)
        check(f"GDB_OP_{name} == {row[0]}u", f"opcode {name}")
    for code, name, _meaning in read_table(doc, "Status codes"):
        named["ST"].add(name)
        check(f"GDB_ST_{name} == {code}u", f"status {name}")

    # Names of the header that the document lacks
    extra = []
    for kind, names in named.items():
        for name in re.findall(rf"#define GDB_{kind}_([A-Z0-9_]+)", header):
            if name not in names and not (kind == "IRQ" and name == "ALL"):
                extra.append(f"GDB_{kind}_{name}")
    if extra:
        sys.exit("check_regs: not in the document: " + ", ".join(extra))

    with tempfile.TemporaryDirectory() as tmp:
        source = pathlib.Path(tmp) / "check_regs.c"
        source.write_text(f'#include "gdb_regs.h"\n' + "\n".join(checks) + "\n")
        result = subprocess.run(
            ["gcc", "-std=c11", "-Wall", "-Werror", "-fsyntax-only",
             f"-I{HEADER.parent}", str(source)], capture_output=True, text=True)
    if result.returncode:
        sys.exit("check_regs: header disagrees with the document\n" + result.stderr)
    print(f"check_regs: {sum(c.startswith('_Static') for c in checks)} checks passed")


if __name__ == "__main__":
    main()
