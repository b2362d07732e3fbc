#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# draw_mutants.py : draw one-line RTL faults into the mutant table
# -----------------------------------------------------------------------------
"""Draw mutant lines with shuf and add them to dv/mutants/mutants.tsv.

Candidates are the statement lines of rtl/<unit>/*.sv that carry an operator
from OPERATORS outside a bracketed index or a cast width. Declarations,
preprocessor lines, loop and generate headers, reset branches, assertion
macros and generated tables are left out. The candidates of all units are
shuffled once by shuf, fed a byte stream drawn from SEED, and taken in order.

A line is control when it is an if or case condition, holds a comparison or
logical operator, or has a word of CONTROL_WORDS in one of its identifiers.
Every other line is datapath. Lines are taken until the table holds TOTAL
rows, half of each class. The fault is the leftmost operator of the line,
replaced as OPERATORS says.

Existing rows are kept. Rows whose result is no-build or gone leave the
table and their places are drawn again, so a later draw only adds rows.

With --follow nothing is drawn. Each row's line number moves to the line of
its file that holds its old text, the nearest one where the text repeats, and
a row whose text is no longer in its file is reported and left as it is.
"""

import argparse
import os
import pathlib
import random
import re
import subprocess
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(os.environ.get("TABLE", ROOT / "dv/mutants/mutants.tsv"))
UNITS = ["ingress", "pfb_a", "fft_a", "fdly", "ctrn", "bfm", "csc", "sw", "fft_s", "pfb_s", "cmd", "mon", "covar"]
# Files whose faults another unit testbench reaches
FILE_TESTS = {"rtl/cmd/gdb_cmd_scrub.sv": "test-scrub"}
SEED = 20261220
# Thirty rows first, ten more from the command engine and monitor logic. The
# two rows of gdb_fdly (m46, m47) are its share of a draw of TOTAL rows from an
# empty table over every unit, added to the table beside the forty.
# The nine rows of gdb_covar (m48 to m56) are its share of the same kind of
# draw, run with TABLE naming a table that holds only the header.
TOTAL = 40
COLUMNS = ["id", "file", "line", "class", "old", "new", "test", "result", "note"]
LEAVE = {"no-build", "gone"}
HEADER = """\
# ------------------------------------------------------------------------------
# mutants.tsv : deliberate test bugs for mutation testing
# ------------------------------------------------------------------------------
# Every row is a deliberate test bug, a one-line fault that checks that its
# test catches it. The run plants it on a copy of the tree, and no row is ever
# part of the product sources. Rows are drawn by draw_mutants.py and only
# added. A row leaves only when it does not build or its line is gone. A
# survivor is waived in the note column with "waived:" and a reason, at most
# two rows.
"""

# Fixed operator list, longest token first
OPERATORS = [
    (">>>", ">>"),
    ("<<", ">>"),
    (">>", "<<"),
    ("==", "!="),
    ("!=", "=="),
    ("<=", "<"),
    (">=", ">"),
    ("&&", "||"),
    ("||", "&&"),
    ("<", "<="),
    (">", ">="),
    ("!", ""),
    ("~", ""),
    ("+", "-"),
    ("-", "+"),
    ("&", "|"),
    ("|", "&"),
    ("^", "|"),
]
LOGIC_OPS = {"==", "!=", "<=", ">=", "<", ">", "&&", "||", "!"}
CONTROL_WORDS = {
    "valid", "ready", "first", "last", "start", "done", "state", "count", "cnt",
    "pos", "ptr", "addr", "idx", "index", "sel", "en", "enable", "phase", "step",
    "beat", "frame", "half", "bank", "flush", "open", "closed", "idle", "pend",
    "busy", "req", "ack", "wr", "rd", "full", "empty", "run", "advance", "err",
    "irq", "mode", "slot", "head", "tail", "push", "pop", "lock", "armed", "go",
    "fill", "level",
}
SKIP_START = re.compile(
    r"^(`|module\b|endmodule|package\b|endpackage|import\b|input\b|output\b|"
    r"inout\b|logic\b|wire\b|reg\b|bit\b|int\b|localparam\b|parameter\b|"
    r"typedef\b|function\b|for\s*\(|genvar\b|\})"
)
SKIP_ANY = re.compile(r"rst_n|begin\s*:\s*g_")
TOKEN = re.compile("|".join(re.escape(op) for op, _ in OPERATORS))
IDENT = re.compile(r"[A-Za-z_][A-Za-z0-9_]*")


def strip_code(text, in_block):
    """Drop comments and strings, returning the code and block state."""
    code = ""
    while text:
        if in_block:
            end = text.find("*/")
            if end < 0:
                return code, True
            text, in_block = text[end + 2:], False
            continue
        match = re.search(r'/\*|//|"', text)
        if not match:
            return code + text, False
        code += text[:match.start()]
        if match.group() == "//":
            return code, False
        if match.group() == "/*":
            text, in_block = text[match.end():], True
        else:
            end = text.find('"', match.end())
            text = text[end + 1:] if end >= 0 else ""
    return code, in_block


def mask(code):
    """Blank out index brackets, cast widths and the assignment arrow."""
    while True:
        new = re.sub(r"\[[^\[\]]*\]", lambda m: " " * len(m.group()), code)
        new = re.sub(r"\([^()]*\)'", lambda m: " " * len(m.group()), new)
        if new == code:
            break
        code = new
    return re.sub(r"((?:^|[):]|\belse|\bbegin)\s*[\w.{][\w.{}, ]*?\s*)<=",
                  lambda m: m.group(1) + "  ", code)


def fault(code):
    """Return (column, old token, new token) of the leftmost listed operator."""
    for match in TOKEN.finditer(mask(code)):
        token = match.group()
        return match.start(), token, dict(OPERATORS)[token]
    return None


def is_control(code):
    stripped = code.strip()
    if re.match(r"^(end\s+)?(else\s+)?(if|unique\s+case|case)\b", stripped):
        return True
    if any(op in LOGIC_OPS for op in TOKEN.findall(mask(code))):
        return True
    words = {w for name in IDENT.findall(code) for w in name.lower().split("_")}
    return bool(words & CONTROL_WORDS)


def candidates(units):
    for unit in units:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            lines = path.read_text().splitlines()
            if "generated" in "\n".join(lines[:3]):
                continue
            in_block, depth = False, 0
            for number, text in enumerate(lines, 1):
                code, in_block = strip_code(text, in_block)
                stripped = code.strip()
                if depth or stripped.startswith("`GDB_"):
                    depth += code.count("(") - code.count(")")
                    continue
                if not stripped or SKIP_START.match(stripped):
                    continue
                if SKIP_ANY.search(code):
                    continue
                found = fault(code)
                if found:
                    column, old, new = found
                    mutated = code[:column] + new + code[column + len(old):]
                    yield {
                        "file": str(path.relative_to(ROOT)),
                        "line": str(number),
                        "class": "control" if is_control(code) else "datapath",
                        "old": text.strip(),
                        "new": (mutated + text[len(code):]).strip(),
                        "test": FILE_TESTS.get(str(path.relative_to(ROOT)), f"test-{unit}"),
                    }


def shuffled(items):
    """Shuffle with GNU shuf, fed a byte stream fixed by SEED."""
    with tempfile.NamedTemporaryFile() as source:
        source.write(random.Random(SEED).randbytes(1 << 20))
        source.flush()
        keys = "".join(f"{row['file']}:{row['line']}\n" for row in items)
        out = subprocess.run(
            ["shuf", f"--random-source={source.name}"],
            input=keys, capture_output=True, text=True, check=True,
        ).stdout.split()
    index = {f"{row['file']}:{row['line']}": row for row in items}
    return [index[key] for key in out]


def read_table():
    header, rows = [], []
    if TABLE.exists():
        for text in TABLE.read_text().splitlines():
            if text.startswith("#") or not text.strip():
                header.append(text)
            elif not text.startswith("id\t"):
                rows.append(dict(zip(COLUMNS, text.split("\t"))))
    return header, rows


def follow(rows):
    lost = 0
    for row in rows:
        lines = (ROOT / row["file"]).read_text().splitlines()
        hits = [n + 1 for n, text in enumerate(lines) if text.strip() == row["old"].strip()]
        if not hits:
            print(f"{row['id']}: old text gone from {row['file']}")
            lost += 1
            continue
        line = min(hits, key=lambda n: abs(n - int(row["line"])))
        if line != int(row["line"]):
            print(f"{row['id']}: {row['file']} line {row['line']} -> {line}")
            row["line"] = str(line)
    return lost


def write_table(header, rows):
    with TABLE.open("w") as out:
        out.write("\n".join(header) + "\n" if header else HEADER)
        out.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            out.write("\t".join(row[c] for c in COLUMNS) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--units", default=",".join(UNITS))
    parser.add_argument("--hold", default="", help="units whose places are kept empty")
    parser.add_argument("--follow", action="store_true", help="move rows to their moved lines")
    args = parser.parse_args()
    units = [u for u in args.units.split(",") if u]
    hold = {u for u in args.hold.split(",") if u}

    header, rows = read_table()
    if args.follow:
        lost = follow(rows)
        write_table(header, rows)
        raise SystemExit(1 if lost else 0)

    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    rows = [row for row in rows if row["result"] not in LEAVE]
    taken = {(row["file"], row["line"]) for row in rows}
    quota = {"control": TOTAL // 2, "datapath": TOTAL - TOTAL // 2}
    for row in rows:
        quota[row["class"]] -= 1

    # Held units take their places in the draw but get no rows yet
    for row in shuffled(list(candidates(units))):
        if quota[row["class"]] <= 0:
            continue
        if (row["file"], row["line"]) in taken:
            continue
        quota[row["class"]] -= 1
        if row["test"][5:] in hold:
            continue
        row.update(id=f"m{next_id:02d}", result="new", note="")
        next_id += 1
        rows.append(row)

    write_table(header, rows)
    print(f"{len(rows)} rows, {sum(r['class'] == 'control' for r in rows)} control")


if __name__ == "__main__":
    main()
