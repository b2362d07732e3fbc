#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# check_regs.py : register header against the interface document
# -----------------------------------------------------------------------------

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
# field value and returns it in place ({} marks the argument under test). A
# max macro holds the upper limit of the field's description, a range prefix
# names the _MIN and _MAX limits of a signed field, and an enum prefix names
# the values that the description lists.
FIELDS = (
    ("VERSION", 31, 16, "GDB_VERSION_MAJOR", "get"),
    ("VERSION", 15, 0, "GDB_VERSION_MINOR", "get"),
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
    ("LANE_ENABLE", 15, 0, "GDB_LANE_ENABLE_MASK", "mask"),
    ("ECC_INJECT", 5, 0, "GDB_ECC_BIT_A", "put"),
    ("ECC_INJECT", 13, 8, "GDB_ECC_BIT_B", "put"),
    ("ECC_INJECT", 16, 16, "GDB_ECC_FLIP_A", "bit"),
    ("ECC_INJECT", 17, 17, "GDB_ECC_FLIP_B", "bit"),
    ("ECC_INJECT", 20, 20, "GDB_ECC_WEIGHTS", "bit"),
    ("ECC_INJECT", 21, 21, "GDB_ECC_MAPS", "bit"),
    ("ECC_INJECT", 22, 22, "GDB_ECC_SHADOW", "bit"),
    ("BANK_VALID", 1, 0, "GDB_BANK_VALID_MASK", "mask"),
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
    ("SCRUB_ERR_LOG", 18, 17, "GDB_SCRUB_KIND_", "enum"),
    ("SCRUB_ERR_LOG", 31, 31, "GDB_SCRUB_LOG_VALID", "bit"),
    ("ELEM_GAIN", 15, 0, "GDB_ELEM_GAIN_I", "get"),
    ("ELEM_GAIN", 31, 16, "GDB_ELEM_GAIN_Q", "get"),
    ("ELEM_GAIN", 15, 0, "GDB_ELEM_GAIN({}, 0)", "put"),
    ("ELEM_GAIN", 31, 16, "GDB_ELEM_GAIN(0, {})", "put"),
    ("ELEM_DELAY", 6, 0, "GDB_ELEM_DELAY_MASK", "mask"),
    ("ELEM_DELAY", 6, 0, "GDB_ELEM_DELAY_MAX", "max"),
    ("CAL_ADOPT", 0, 0, "GDB_CAL_ADOPT_NEXT", "bit"),
    ("CAL_STATUS", 7, 0, "GDB_CAL_STATUS_CODE", "get"),
    ("CAL_STATUS", 8, 8, "GDB_CAL_STATUS_PENDING", "bit"),
    ("CAL_STATUS", 9, 9, "GDB_CAL_STATUS_ACTIVE_SET", "bit"),
    ("CAL_STATUS", 10, 10, "GDB_CAL_STATUS_IN_FLIGHT", "bit"),
    ("COV_STATUS", 7, 0, "GDB_COV_STATUS_CODE", "get"),
    ("COV_STATUS", 8, 8, "GDB_COV_STATUS_BUSY", "bit"),
    ("ELEM_FDELAY", 8, 0, "GDB_ELEM_FDELAY_MASK", "mask"),
    ("ELEM_FDELAY", 8, 0, "GDB_ELEM_FDELAY", "put"),
    ("ELEM_FDELAY", 8, 0, "GDB_ELEM_FDELAY", "range"),
)

# Count macro of each array index of the register map
ARRAY_COUNTS = {"e": "GDB_NUM_ELEM", "i": "GDB_NUM_COUNTERS_REG"}

# Constants that the document gives only in its prose are not checked.
UNCHECKED = {"GDB_REGS_H", "GDB_NUM_SLOTS", "GDB_NUM_TRAFFIC_SLOTS", "GDB_NUM_BINS",
             "GDB_USER_COEFS", "GDB_FEED_COEFS", "GDB_WLOAD_BYTES_PER_SLOT",
             "GDB_MAX_TILES", "GDB_MAX_OFFSET", "GDB_MON_LAST_FIRST_SLOT",
             "GDB_RESULT_ALIGN"}

PROGRAM = """\
#include <stddef.h>
#include <stdio.h>
#include <string.h>
#include "gdb_regs.h"

static int checks, failures;

static void check(int ok, const char *what)
{
  checks++;
  if (!ok) {
    printf("%s\\n", what);
    failures++;
  }
}

static int same(gdb_desc_t desc, const uint32_t *words)
{
  return memcmp(desc.word, words, sizeof desc.word) == 0;
}

int main(void)
{
@CHECKS@
  if (!failures)
    printf("%d checks passed\\n", checks);
  return failures != 0;
}
"""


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


def read_prose(text, pattern):
    """Integer groups of the first match of pattern in text."""
    match = re.search(pattern, text)
    if not match:
        sys.exit(f"check_regs: '{pattern}' not found")
    return [int(group) for group in match.groups()]


def split_fields(text):
    """(hi, lo, description) of every bit range of a table cell."""
    parts = re.split(r"\[(\d+)(?::(\d+))?\]", text)
    return [(int(hi), int(lo or hi), description.strip(" ,"))
            for hi, lo, description in zip(parts[1::3], parts[2::3], parts[3::3])]


def main():
    doc = DOC.read_text()
    header = HEADER.read_text()
    checks = []
    checked = set()

    def check(expr, what):
        checks.append(f'  check({expr}, "{what}");')
        checked.update(re.findall(r"\b(?:GDB|gdb)_\w+", expr))

    def check_field(macro, kind, hi, lo, description, what):
        mask = (1 << (hi - lo + 1)) - 1
        call = macro if "{}" in macro else macro + "({})"
        if kind == "mask":
            check(f"{macro} == 0x{mask << lo:X}u", what)
        elif kind == "bit":
            check(f"{macro} == (1u << {lo})", what)
        elif kind == "get":
            check(f"{call.format('0xFFFFFFFFu')} == 0x{mask:X}u", what)
            check(f"{call.format(f'0x{(mask << lo) ^ 0xFFFFFFFF:X}u')} == 0u", what)
        elif kind == "put":
            check(f"{call.format('0xFFFFFFFFu')} == 0x{mask << lo:X}u", what)
        elif kind == "max":
            limit = read_prose(description, r"0 to (\d+)")[0]
            check(f"{macro} == {limit}u", what)
        elif kind == "range":
            low, high = read_prose(description, r"(-?\d+) to (-?\d+)")
            check(f"{macro}_MIN == {low} && {macro}_MAX == {high}", what)
        else:
            for value, label in re.findall(r"(\d+) (\w+)", description):
                check(f"{macro}{label.upper()} == {value}u", f"{what} {label}")

    # Register map
    regs = read_table(doc, "Register map")
    ports = read_table(doc, "Control ports")
    space = 1 << int(next(row[2] for row in ports if "awaddr" in row[0]))
    fields = {}
    for number, (offset, name, _access, reset, text) in enumerate(regs):
        base = name.split("[")[0]
        fields[base] = split_fields(text)
        array = re.fullmatch(r"(0x[0-9A-Fa-f]+) \+ (\d+)(\w)", offset)
        if array:
            end = int(regs[number + 1][0].split()[0], 16) if number + 1 < len(regs) else space
            count = ARRAY_COUNTS[array.group(3)]
            check(f"GDB_REG_{base}(0) == {array.group(1)}u", f"{name} offset")
            check(f"GDB_REG_{base}(1) - GDB_REG_{base}(0) == {array.group(2)}u", f"{name} stride")
            check(f"GDB_REG_{base}({count} - 1u) + 4u <= 0x{end:X}u", f"{name} length")
        else:
            check(f"GDB_REG_{base} == {offset}u", f"{name} offset")
        value = int(reset, 16)
        for macro in (f"GDB_{base}_RESET", f"GDB_{base}_VALUE"):
            checks.append(f"#ifdef {macro}")
            check(f"{macro} == 0x{value:X}u", f"{name} reset")
            checks.append("#endif")
        if value:
            checks.append(f"#if !defined(GDB_{base}_RESET) && !defined(GDB_{base}_VALUE)")
            checks.append(f'#error "{name} reset value 0x{value:X} not in the header"')
            checks.append("#endif")
        if base in ("CTRL", "STATUS"):
            for bit, _lo, description in fields[base]:
                field = description.split()[0]
                check(f"GDB_{base}_{field} == (1u << {bit})", f"{base}.{field}")
    lanes = next(row[2] for row in read_table(doc, "Element ports") if "tvalid" in row[0])
    check(f"GDB_NUM_ELEM == {lanes}u", "element count")

    # Fields of the other registers
    missing = {(reg, hi, lo) for reg, items in fields.items() if reg not in ("CTRL", "STATUS")
               for hi, lo, description in items if not description.endswith("read as zero")}
    for reg, hi, lo, macro, kind in FIELDS:
        bits = f"[{hi}]" if hi == lo else f"[{hi}:{lo}]"
        found = [text for high, low, text in fields.get(reg, ()) if (high, low) == (hi, lo)]
        if not found:
            sys.exit(f"check_regs: {reg} {bits} ({macro}) is not a field of the document")
        missing.discard((reg, hi, lo))
        check_field(macro, kind, hi, lo, found[0], f"{reg} {bits} {macro}")
    if missing:
        sys.exit("check_regs: register fields without a header macro: "
                 + ", ".join(f"{reg} [{hi}:{lo}]" for reg, hi, lo in sorted(missing)))

    # Interrupt causes
    bits = []
    for bit, name, _when in read_table(doc, "Interrupt causes"):
        bits.append(int(bit))
        check(f"GDB_IRQ_{name} == (1u << {bit})", f"IRQ {name}")
    check(f"GDB_IRQ_ALL == 0x{(1 << (max(bits) + 1)) - 1:X}u", "IRQ_ALL")

    # Counters
    # The counter table names no counter, so the macros are taken in header order.
    first, last = read_prose(doc, r"Counters (\d+) to (\d+) are the clip counters")
    for element in range(last - first + 1):
        check(f"GDB_CNT_CLIP({element}) == {first + element}u", f"clip counter {element}")
    indices = [int(index) for row in read_table(doc, "Counters")
               for index in re.findall(r"\d+", row[0])]
    names = re.findall(r"#define (GDB_CNT_\w+) ", header)
    if len(names) != len(indices):
        sys.exit(f"check_regs: {len(names)} counter macros for {len(indices)} table counters")
    for name, index in zip(names, indices):
        check(f"{name} == {index}u", f"counter {name}")
    check(f"GDB_NUM_COUNTERS_REG == {max(indices) + 1}u", "counter count")

    # Descriptors
    length = read_prose(doc, r"(\d+)-byte descriptors")[0]
    check(f"sizeof(gdb_desc_t) == {length}u && GDB_DESC_BYTES == {length}u", "descriptor size")
    check(f"GDB_DESC_WORDS == {length // 4}u", "descriptor words")
    status = read_prose(doc, r"status code into \[(\d+):(\d+)\] and a detail value into "
                             r"\[(\d+):(\d+)\]")
    check_field("GDB_DESC_STATUS", "get", *status[:2], "", "descriptor status")
    check_field("GDB_DESC_DETAIL", "get", *status[2:], "", "descriptor detail")
    for opcode, command, *cells in read_table(doc, "Commands"):
        name = command.replace(" ", "_")
        check(f"GDB_OP_{name.upper()} == {opcode}u", f"opcode {name}")
        used = []
        for word, cell in enumerate(cells, 1):
            if cell:
                ranges = split_fields(cell) or [(31, 0, cell)]
                hi, lo, description = ranges[0]
                used.append((word, ((1 << (hi - lo + 1)) - 1) << lo))
                # A value list is checked where the header has its family (roles, not sides).
                choices = re.fullmatch(r"(\w+): (.*)", description)
                if choices and f"GDB_{choices.group(1).upper()}_" in header:
                    check_field(f"GDB_{choices.group(1).upper()}_", "enum", hi, lo,
                                choices.group(2), f"{name} {choices.group(1)}")
        for argument, (word, mask) in enumerate(used):
            values = ["0u"] * len(used)
            values[argument] = "0xFFFFFFFFu"
            words = [int(opcode, 16)] + [0] * len(cells) + [0]
            words[word] = mask
            expected = ", ".join(f"0x{value:X}u" for value in words)
            check(f"same(gdb_desc_{name}({', '.join(values)}), "
                  f"(const uint32_t[GDB_DESC_WORDS]){{{expected}}})",
                  f"gdb_desc_{name} word {word}")

    # Status codes
    for code, name, _meaning in read_table(doc, "Status codes"):
        check(f"GDB_ST_{name} == {code}u", f"status {name}")

    # Result blocks
    for block in ("mon", "stats"):
        title = f"{block} result block"
        struct = f"gdb_{block}_block_t"
        size = read_prose(doc, rf"list-table:: {title} \((\d+) bytes\)")[0]
        check(f"sizeof({struct}) == {size}u && GDB_{block.upper()}_BLOCK_BYTES == {size}u",
              f"{block} block size")
        body = re.search(rf"typedef struct {{([^}}]*)}} {struct};", header)
        members = re.findall(r"(\w+)(?:\[[^]]*\])?;", body.group(1) if body else "")
        for place, content in read_table(doc, title):
            array = re.fullmatch(r"``(\d+)i`` to ``\1i \+ \d+``", place)
            if array:
                stride = int(array.group(1))
                low, high = read_prose(content, r"(\d+) to (\d+)")
                start, length = stride * low, stride * (high - low + 1)
            else:
                limits = [int(number) for number in re.findall(r"\d+", place)]
                start, length = limits[0], limits[-1] - limits[0] + 1
            named = [member for member in members
                     if re.search(rf"\b({member}|{member.replace('_', ' ')})\b", content)]
            if len(named) == 1:
                check(f"offsetof({struct}, {named[0]}) == {start}u && "
                      f"sizeof((({struct} *)0)->{named[0]}) == {length}u",
                      f"{block} block {named[0]}")
            elif content.startswith("["):
                # The flags byte is named in no row, so only its bits are checked.
                for bit, _lo, description in split_fields(content):
                    flags = [flag for flag in
                             re.findall(rf"#define (GDB_{block.upper()}_FLAG_\w+)", header)
                             if flag.split("_FLAG_")[1].lower().replace("_", " ") in description]
                    if len(flags) != 1:
                        sys.exit(f"check_regs: no flag macro for {block} block '{content}'")
                    check(f"{flags[0]} == (1u << {bit})", f"{block} block {flags[0]}")
            elif content != "zero":
                sys.exit(f"check_regs: no member of {struct} for '{content}'")

    # cov result block: a header beat and J (J + 1) / 2 entry beats
    title = next(line for line in doc.splitlines()
                 if line.startswith(".. list-table:: cov result block"))[len(".. list-table:: "):]
    most = read_prose(title.replace(",", ""), r"at most (\d+)\)")[0]
    if not re.search(r"16 \(1 \+ J \(J \+ 1\) / 2\) bytes", title):
        sys.exit("check_regs: cov block size formula not found")
    low, high = read_prose(doc, r"``J`` must be (\d+) to (\d+)")
    frames = read_prose(doc, r"``N`` must be 1 to (\d+)")[0]
    beats = read_prose(doc, r"AWID 3 as bursts of at most\s+(\d+)\s+beats")[0]
    check(f"GDB_COV_MIN_SLOTS == {low}u && GDB_COV_MAX_SLOTS == {high}u", "cov slots")
    check(f"GDB_COV_MAX_FRAMES == {frames}u", "cov frames")
    check(f"GDB_COV_BURST_BEATS == {beats}u", "cov burst")
    check(f"GDB_COV_MAX_PAIRS == {high * (high + 1) // 2}u", "cov pairs")
    check(f"GDB_COV_BLOCK_MAX_BYTES == {most}u && GDB_COV_BLOCK_BYTES({high}u) == {most}u",
          "cov block size")
    for slots in range(low, high + 1):
        pairs = slots * (slots + 1) // 2
        check(f"GDB_COV_PAIRS({slots}u) == {pairs}u && "
              f"GDB_COV_BLOCK_BYTES({slots}u) == {16 * (1 + pairs)}u", f"cov block J {slots}")
    body = re.search(r"typedef struct {([^}]*)} gdb_cov_header_t;", header)
    members = re.findall(r"(\w+)(?:\[[^]]*\])?;", body.group(1) if body else "")
    check("sizeof(gdb_cov_header_t) == 16u && sizeof(gdb_cov_entry_t) == 16u", "cov beats")
    for place, content in read_table(doc, title):
        entry = re.fullmatch(r"``16 \(k \+ 1\)( \+ 8)?`` to ``16 \(k \+ 1\) \+ (\d+)``", place)
        if entry:
            part = content.split()[0]
            start = 8 if entry.group(1) else 0
            length = int(entry.group(2)) - start + 1
            check(f"offsetof(gdb_cov_entry_t, {part}) == {start}u && "
                  f"sizeof(((gdb_cov_entry_t *)0)->{part}) == {length}u", f"cov entry {part}")
            for k in (0, 1, 135):
                check(f"GDB_COV_ENTRY_OFFSET({k}u) == {16 * (k + 1)}u", f"cov entry {k} offset")
            continue
        limits = [int(number) for number in re.findall(r"\d+", place)]
        start, length = limits[0], limits[-1] - limits[0] + 1
        # The J byte holds the slot count
        named = ["slots"] if content == "``J``" else [
            member for member in members
            if re.search(rf"\b({member}|{member.replace('_', ' ')})\b", content)]
        if len(named) == 1:
            check(f"offsetof(gdb_cov_header_t, {named[0]}) == {start}u && "
                  f"sizeof(((gdb_cov_header_t *)0)->{named[0]}) == {length}u",
                  f"cov header {named[0]}")
        elif content.startswith("["):
            for bit, _lo, description in split_fields(content):
                flags = [flag for flag in re.findall(r"#define (GDB_COV_FLAG_\w+)", header)
                         if flag.split("_FLAG_")[1].lower().replace("_", " ") in description]
                if len(flags) != 1:
                    sys.exit(f"check_regs: no flag macro for cov block '{content}'")
                check(f"{flags[0]} == (1u << {bit})", f"cov block {flags[0]}")
        else:
            sys.exit(f"check_regs: no member of gdb_cov_header_t for '{content}'")
    zero = re.search(r"Byte (\d+) of the cov header is zero", doc)
    if not zero:
        sys.exit("check_regs: the zero byte of the cov header is not found")
    check(f"offsetof(gdb_cov_header_t, pad0) == {zero.group(1)}u", "cov header zero byte")

    # Names of the header that no check reaches
    defined = set(re.findall(r"#define (GDB_\w+)", header))
    defined |= set(re.findall(r"} (gdb_\w+_t);", header) + re.findall(r"(gdb_desc_\w+)\(", header))
    unchecked = sorted(defined - checked - UNCHECKED)
    if unchecked:
        sys.exit("check_regs: not checked against the document: " + ", ".join(unchecked))

    # Build and run
    with tempfile.TemporaryDirectory() as tmp:
        source = pathlib.Path(tmp) / "check_regs.c"
        source.write_text(PROGRAM.replace("@CHECKS@", "\n".join(checks)))
        build = subprocess.run(
            ["gcc", "-std=c11", "-Wall", "-Werror", f"-I{HEADER.parent}", "-o",
             str(source.with_suffix("")), str(source)], capture_output=True, text=True)
        if build.returncode:
            sys.exit("check_regs: header disagrees with the document\n" + build.stderr)
        run = subprocess.run([str(source.with_suffix(""))], capture_output=True, text=True)
    if run.returncode:
        sys.exit("check_regs: header disagrees with the document\n" + run.stdout)
    print(f"check_regs: {run.stdout.strip()}")


if __name__ == "__main__":
    main()
