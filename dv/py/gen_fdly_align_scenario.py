#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# gen_fdly_align_scenario.py : fractional link delays and single-element beamlets
# -----------------------------------------------------------------------------
"""Writes dv/tests/cases/fdly_align_scenario.txt.

Eight tones sit at sub-channel centres. Every converter link delays its
element by a fraction of a sample, so each tone reaches element e with the
phase of that delay, computed in double precision. The fine delays that
cancel the link delays are given per element, and every slot selects one
element on one sub-channel, so each beamlet carries one element's
sub-channel sample. --out-dir writes the file into another folder under the
same name.
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fdly_tones  # noqa: E402
import gdb_float as gf  # noqa: E402

OUT_FILE = os.path.join(fdly_tones.CASES, "fdly_align_scenario.txt")
SCRIPT = "dv/py/gen_fdly_align_scenario.py"

SEED = 7331
STEPS = 40
FFT_A_SCALE = 0x0FF
FFT_S_SCALE = 0x007
WEIGHT = 32767
SLOT_GAIN = 16384

# Signed sub-channel index of each tone, at least nine sub-channels apart
CENTRES = [-120, -96, -56, -16, 8, 50, 90, 127]

# Each link delay lies within a quarter of a fine delay step of the grid, so
# the residual between two elements stays below 0.35 degrees at index 127.
GRID_SPREAD = 230
GRID_JITTER = 0.25


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out-dir", default=fdly_tones.CASES,
                        help="folder of the scenario file (default dv/tests/cases)")
    args = parser.parse_args()
    rng = np.random.default_rng(SEED)
    elems = gf.ELEM_PER_TILE
    grid = rng.integers(-GRID_SPREAD, GRID_SPREAD + 1, size=elems)
    delay = (grid + rng.uniform(-GRID_JITTER, GRID_JITTER, size=elems)) / 256.0
    fdelay = -np.round(delay * 256.0).astype(int)
    start = rng.uniform(-np.pi, np.pi, size=len(CENTRES))

    note = "link delays of elements 0 to 15 in samples: " + " ".join(f"{d:.6f}" for d in delay)
    lines = fdly_tones.header(SCRIPT, note, FFT_A_SCALE, FFT_S_SCALE, STEPS)
    phases = [start[t] - 2.0 * np.pi * (c * gf.SUB_SPACING) * delay / gf.FS_IN
              for t, c in enumerate(CENTRES)]
    lines += fdly_tones.tone_lines(CENTRES, phases, 12)
    for j, c in enumerate(CENTRES):
        for e in range(elems):
            slot = j * elems + e
            lines.append(f"slot {slot} {c % gf.USER_K} {slot} {SLOT_GAIN}")
            lines.append(f"weight {slot} {e} {WEIGHT} 0")
    lines += fdly_tones.fdelay_lines(fdelay)
    fdly_tones.write(os.path.join(args.out_dir, os.path.basename(OUT_FILE)), lines)


if __name__ == "__main__":
    main()
