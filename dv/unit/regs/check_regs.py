#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# check_regs.py : register header against the interface document
# -----------------------------------------------------------------------------
"""Compare sw/include/gdb_regs.h with the tables of doc/interface.rst.

The register map, the CTRL and STATUS fields, the interrupt causes, the
counter count, the opcodes and the status codes are read from the document
and written as C static assertions on the header's macros, which gcc then
compiles. Every GDB_REG_, GDB_IRQ_, GDB_OP_ and GDB_ST_ name of the header
must also appear in the document. The field macros of the other registers
are checked against the bit ranges of the register map through FIELDS, and a
field macro of the header that FIELDS does not name is an error. A table that
is missing or has no rows is an error.
"""

import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[3]
DOC = ROOT / "doc/interface.rst"
HEADER = ROOT / "sw/include/gdb_regs.h"


# Field macros of the header by register and bit range of the register map.
# A mask macro holds the field in place, a bit macro is a one-bit mask, a get
# macro takes a register value and returns the field, and a put macro takes a
# field value and returns it in place.
FIELDS = (
    ("RING_BASE", 31, 5, "GDB_RING_BASE_MASK", "mask"),
    ("RING_SIZE", 15, 0, "GDB_RING_INDEX_MASK", "mask"),
    ("RING_PROD", 15, 0, "GDB_RING_INDEX_MASK", "mask"),
    ("RING_CONS", 15, 0, "GDB_RING_INDEX_MASK", "mask"),
    ("COMMIT_STATUS", 7, 0, "GDB_COMMIT_STATUS_CODE", "get"),
    ("COMMIT_STATUS", 8, 8, "GDB_COMMIT_STATUS_PENDING", "bit"),
    ("COMMIT_STATUS", 9, 9, "GDB_COMMIT_STATUS_BANK", "bit"),
    ("COMMIT_STATUS", 10, 10, "GDB_COMMIT_STATUS_APPLIED", "bit"),
    ("CHAIN", 2, 0, "GDB_CHAIN_POSITION", "get"),
    ("CHAIN", 7, 4, "GDB_CHAIN_LENGTH", "get"),
    ("CHAIN", 9, 8, "GDB_CHAIN_ROLE", "get"),
    ("CHAIN", 24, 16, "GDB_CHAIN_OFFSET", "get"),
    ("HOP_LATENCY", 8, 0, "GDB_HOP_LATENCY_MASK", "mask"),
    ("FFT_A_SCALE", 7, 0, "GDB_FFT_A_SCALE_MASK", "mask"),
    ("FFT_S_SCALE", 10, 0, "GDB_FFT_S_SCALE_MASK", "mask"),
    ("ECC_INJECT", 5, 0, "GDB_ECC_BIT_A", "put"),
    ("ECC_INJECT", 13, 8, "GDB_ECC_BIT_B", "put"),
    ("ECC_INJECT", 16, 16, "GDB_ECC_FLIP_A", "bit"),
    ("ECC_INJECT", 17, 17, "GDB_ECC_FLIP_B", "bit"),
    ("ECC_INJECT", 20, 20, "GDB_ECC_WEIGHTS", "bit"),
    ("ECC_INJECT", 21, 21, "GDB_ECC_MAPS", "bit"),
    ("ECC_INJECT", 22, 22, "GDB_ECC_SHADOW", "bit"),
    ("WGT_ERR_LOG", 11, 0, "GDB_ERR_LOG_SLOT", "get"),
    ("WGT_ERR_LOG", 15, 12, "GDB_ERR_LOG_ELEM", "get"),
    ("WGT_ERR_LOG", 16, 16, "GDB_ERR_LOG_BANK", "get"),
    ("WGT_ERR_LOG", 31, 31, "GDB_ERR_LOG_VALID", "bit"),
    ("MAP_ERR_LOG", 11, 0, "GDB_ERR_LOG_SLOT", "get"),
    ("MAP_ERR_LOG", 16, 16, "GDB_ERR_LOG_BANK", "get"),
    ("MAP_ERR_LOG", 31, 31, "GDB_ERR_LOG_VALID", "bit"),
    ("MON_STATUS", 7, 0, "GDB_MON_STATUS_CODE", "get"),
    ("MON_STATUS", 8, 8, "GDB_MON_STATUS_BUSY", "bit"),
    ("SCRUB_CTRL", 0, 0, "GDB_SCRUB_CTRL_ENABLE", "bit"),
    ("SCRUB_CTRL", 15, 8, "GDB_SCRUB_CTRL_GAP", "put"),
    ("SCRUB_CTRL", 15, 8, "GDB_SCRUB_CTRL_GAP_OF", "get"),
    ("SCRUB_ERR_LOG", 11, 0, "GDB_SCRUB_LOG_SLOT", "get"),
    ("SCRUB_ERR_LOG", 15, 12, "GDB_SCRUB_LOG_ELEM", "get"),
    ("SCRUB_ERR_LOG", 16, 16, "GDB_SCRUB_LOG_BANK", "get"),
    ("SCRUB_ERR_LOG", 18, 17, "GDB_SCRUB_LOG_KIND", "get"),
    ("SCRUB_ERR_LOG", 31, 31, "GDB_SCRUB_LOG_VALID", "bit"),
)

# Prefixes of field macros, and the macros under them that are no field
FIELD_PREFIXES = ("RING_", "COMMIT_STATUS_", "CHAIN_", "HOP_LATENCY_", "FFT_A_SCALE_",
                  "FFT_S_SCALE_", "ECC_", "ERR_LOG_", "MON_STATUS_", "SCRUB_CTRL_",
                  "SCRUB_LOG_")
NOT_FIELDS = {"GDB_SCRUB_CTRL_RESET", "GDB_FFT_A_SCALE_RESET", "GDB_FFT_S_SCALE_RESET"}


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

    # Fields of the other registers
    ranges = {}
    for _offset, name, _access, _reset, fields in read_table(doc, "Register map"):
        ranges[name.split("[")[0]] = {
            (int(hi), int(lo if lo else hi))
            for hi, lo in re.findall(r"\[(\d+)(?::(\d+))?\]", fields)}
    for reg, hi, lo, macro, kind in FIELDS:
        bits = f"[{hi}]" if hi == lo else f"[{hi}:{lo}]"
        if (hi, lo) not in ranges.get(reg, set()):
            sys.exit(f"check_regs: {reg} {bits} ({macro}) is not a field of the document")
        mask = (1 << (hi - lo + 1)) - 1
        what = f"{reg} {bits} {macro}"
        if kind == "mask":
            check(f"{macro} == 0x{mask << lo:X}u", what)
        elif kind == "bit":
            check(f"{macro} == (1u << {lo})", what)
        elif kind == "get":
            check(f"{macro}(0xFFFFFFFFu) == 0x{mask:X}u", what)
            check(f"{macro}(0x{(mask << lo) ^ 0xFFFFFFFF:X}u) == 0u", what)
        else:
            check(f"{macro}(0xFFFFFFFFu) == 0x{mask << lo:X}u", what)
    mapped = {macro for _reg, _hi, _lo, macro, _kind in FIELDS}
    unmapped = [name for name in re.findall(r"#define (GDB_[A-Z0-9_]+)", header)
                if name[4:].startswith(FIELD_PREFIXES) and name not in mapped
                and name not in NOT_FIELDS and not name.startswith("GDB_REG_")]
    if unmapped:
        sys.exit("check_regs: field macros without a register field: " + ", ".join(unmapped))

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
