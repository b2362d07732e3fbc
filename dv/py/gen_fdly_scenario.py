#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# gen_fdly_scenario.py : fractional delay scenario of one tile
# -----------------------------------------------------------------------------
"""Writes dv/tests/cases/fdly_scenario.txt.

Eight tones at -24 dBFS, each at a sub-channel centre, arrive on the 16
elements of one tile with a random phase per element. Element e carries a fine
delay d_e from -256 to 255 and its input is advanced by d_e / 256 samples, so
the fine delays realign every element. One beam per tone sums the 16 elements
on the tone's sub-channel with the conjugate of the undelayed phases.

The file uses the records of the accuracy scenario plus "fdelay ELEMENT D".
The advance is part of each phase record, so the testbench synthesizes the
tones as before and writes ELEM_FDELAY and CAL_ADOPT from the fdelay records.
accuracy.py --aligned measures a run against the double model of the inputs
without the advance and without fine delays.

--check leaves the file alone. It confirms that the committed file is what
the script writes, then runs the double model on it to confirm that the fine
delays realign the tones and that the output without them misses the
reference by far. --out-dir writes the file into another folder under the
same name.
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import accuracy  # noqa: E402
import fdly_tones  # noqa: E402
import gdb_float as gf  # noqa: E402

OUT_FILE = os.path.join(fdly_tones.CASES, "fdly_scenario.txt")
SCRIPT = "dv/py/gen_fdly_scenario.py"

SEED = 25600
STEPS = 64
FFT_A_SCALE = 0x07F
FFT_S_SCALE = 0x600
WEIGHT_MAG = 1.0
SLOT_GAIN = 32767

# signed sub-channel of each tone, as a fraction of K / 2
TONE_PLACES = [-0.94, -0.6, -0.24, -0.05, 0.04, 0.31, 0.65, 0.98]
FIRST_BIN = 100
BIN_SPACING = 200

# double-model checks of --check
ALIGNED_DB = -80.0
UNALIGNED_DB = -20.0


def tone_subs():
    return [int(round(place * gf.USER_K / 2)) for place in TONE_PLACES]


def fine_delays(rng):
    """Fine delays spread over the whole range, in random element order."""
    elements = gf.ELEM_PER_TILE
    spread = np.round(-256 + 511 * np.arange(elements) / (elements - 1)).astype(np.int64)
    return rng.permutation(spread)


def scenario():
    """Fine delays and undelayed tone phases (tones, elements)."""
    rng = np.random.default_rng(SEED)
    fdelay = fine_delays(rng)
    phases = rng.uniform(-np.pi, np.pi, (len(TONE_PLACES), gf.ELEM_PER_TILE))
    return fdelay, phases


def scenario_lines():
    elements = gf.ELEM_PER_TILE
    fdelay, phases = scenario()
    note = "one tile, tail of one, inputs advanced by fdelay / 256 samples"
    lines = fdly_tones.header(SCRIPT, note, FFT_A_SCALE, FFT_S_SCALE, STEPS)

    subs = tone_subs()
    advanced = [phases[t] + gf.fine_delay_phase(c * gf.SUB_SPACING, fdelay)
                for t, c in enumerate(subs)]
    lines += fdly_tones.tone_lines(subs, advanced, 9)
    lines += fdly_tones.fdelay_lines(fdelay)

    for t, c in enumerate(subs):
        lines.append(f"slot {t} {c % gf.USER_K} {FIRST_BIN + BIN_SPACING * t} {SLOT_GAIN}")
    for t in range(len(subs)):
        weights = WEIGHT_MAG * 32767.0 * np.exp(-1j * phases[t])
        for e in range(elements):
            wi = int(np.round(weights[e].real))
            wq = int(np.round(weights[e].imag))
            lines.append(f"weight {t} {e} {wi} {wq}")
    return lines


def check(path):
    """Inputs of the file against tones delayed by -d / 256 samples, then the double
    model with and without the fine delays against the realigned reference."""
    scen = accuracy.read_scenario(path)
    steps = scen["steps"]
    samples = steps * gf.USER_M
    config = accuracy.scenario_config(scen)
    warmup = accuracy.WARMUP_STEPS
    ref = accuracy.run_float(config, accuracy.element_inputs(scen, samples, aligned=True),
                             steps, warmup, fine=False)
    x = accuracy.element_inputs(scen, samples)
    power = np.sum(np.abs(ref) ** 2)
    failed = 0

    fdelay, phases = scenario()
    freqs = [c * gf.SUB_SPACING for c in tone_subs()]
    amps = [fdly_tones.AMPLITUDE] * len(freqs)
    direct = accuracy.quantize(gf.delayed_tones(freqs, amps, phases,
                                                -fdelay / 256.0, samples))
    worst = np.max(np.abs(np.concatenate([(direct - x).real, (direct - x).imag])))
    ok = worst <= 1.0
    print(f"phase records against tones delayed by -d / 256 samples: largest difference "
          f"{worst:.0f} LSB (required <= 1) {'PASS' if ok else 'FAIL'}")
    failed += not ok
    for fine, limit in ((True, ALIGNED_DB), (False, UNALIGNED_DB)):
        out = accuracy.run_float(config, x, steps, warmup, fine=fine)
        error_db = 10.0 * np.log10(np.sum(np.abs(out - ref) ** 2) / power)
        if fine:
            ok = error_db <= limit
            print(f"double model with the fine delays against the realigned reference: "
                  f"{error_db:.1f} dB (required <= {limit:.0f} dB) {'PASS' if ok else 'FAIL'}")
        else:
            ok = error_db >= limit
            print(f"double model without the fine delays against the realigned reference: "
                  f"{error_db:.1f} dB (required >= {limit:.0f} dB) {'PASS' if ok else 'FAIL'}")
        failed += not ok
    return failed


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true",
                        help="check the committed scenario instead of writing it")
    parser.add_argument("--out-dir", default=fdly_tones.CASES,
                        help="folder of the scenario file (default dv/tests/cases)")
    args = parser.parse_args()
    lines = scenario_lines()
    if not args.check:
        fdly_tones.write(os.path.join(args.out_dir, os.path.basename(OUT_FILE)), lines)
        return 0
    name = os.path.relpath(OUT_FILE, fdly_tones.ROOT)
    with open(OUT_FILE) as handle:
        current = handle.read() == fdly_tones.text(lines)
    print(f"{name} {'matches' if current else 'differs from'} the generator")
    return check(OUT_FILE) + (not current)


if __name__ == "__main__":
    sys.exit(main())
