#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# cov_null.py : element covariance and adaptive nulling of one tile
# -----------------------------------------------------------------------------
"""Closed-loop nulling scenario, its double-precision model and the checks.

A wanted tone and one or two interferers reach the 16 elements of one tile as
plane waves from different directions, all on user sub-channel SUB. The case
(--case) gives the directions, the interferers and the run plan, fixed or
drawn from a seed, and every action of one run takes the same case.
Slots ELEM_SLOT to ELEM_SLOT + 15 each carry one element's sub-channel sample
(weight 0x8000 on that element, negated), and a cov of these 16 slots gives
the element covariance. Software inverts it with diagonal loading toward the
wanted direction, quantizes the weights to Q1.15 and loads them into slot
NULL_SLOT of the standby bank. CONV_SLOT keeps the conventional weights.

cov_null.py scenario RUN [--case NAME] writes RUN/null_scenario.txt.
cov_null.py weights RUN reads the chip's cov block from RUN/cov_result.txt,
checks it against the double-precision model, computes the nulling weights
and writes RUN/null_update.txt, the scenario with those weights in NULL_SLOT.
cov_null.py check RUN reads the beamlets of both slots from
RUN/null_beamlets.txt and compares the interferer suppression measured on
the chip with the suppression of the same quantized weights in the model.
cov_null.py dry RUN runs all three on the C model, which is bit-exact to the
chip, in place of the chip.
"""

import argparse
import os
import sys

# One BLAS thread: the testbench waits on this script, and on a loaded
# machine a pool of spinning threads made one run take minutes
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import accuracy as acc  # noqa: E402
import gdb_float as gf  # noqa: E402
import mon_pointing as mp  # noqa: E402

SCRIPT = "dv/py/cov_null.py"

# -----------------------------------------------------------------------------
# Scenario
# -----------------------------------------------------------------------------
SUB = 20
ELEM_SLOT = 2208
CONV_SLOT = 2240
NULL_SLOT = 2241
NUM_ELEM = 16
ELEM_WEIGHT = -32768
CONV_GAIN = 8192

STEP_RATE = gf.FS_IN / gf.USER_M
BIN_STEPS = 256
WANTED_BIN = -8

INTERFERER_AMPLITUDE = 4096.0
WANTED_DB = -30.0
WANTED_AMPLITUDE = INTERFERER_AMPLITUDE * 10.0 ** (WANTED_DB / 20.0)

# Diagonal loading as a fraction of the mean element power. It sets the null
# depth near -44 dB for one interferer, well above the fixed-point floor of the
# beamlets, so the measured suppression follows the model closely.
LOADING = 0.1

# Limits of the checks
COV_TOLERANCE = 1e-3
SUPPRESSION_TOLERANCE_DB = 0.25
WANTED_TOLERANCE_DB = 0.05
MIN_SUPPRESSION_DB = 30.0

# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
# Directions are (east-west, north-south) in degrees, interferers are (bin,
# amplitude, direction). Two interferers share the power of one, so that the
# sum of the tones stays inside the 14-bit element range. Every bin differs
# from the others by a multiple of 4, so the tones are orthogonal over a span
# of 64 or 128 steps.
#
# Run plan in steps of the acquisition: the cov window is the first frame,
# the null slot is compared with the conventional slot before the swap, and
# both are measured after the swap at the start of the third frame. The short
# plan measures over 64 steps on each side of the swap.
LONG_PLAN = {"window": (0, 256), "before": (384, 512), "after": (512, 640), "steps": 640}
SHORT_PLAN = {"window": (0, 256), "before": (448, 512), "after": (512, 576), "steps": 576}
PAIR_AMPLITUDE = INTERFERER_AMPLITUDE / np.sqrt(2.0)

# Bins and direction ranges of a drawn case. The interferer lies 15 to 45
# degrees east-west off broadside, and the wanted tone within 10 degrees of it
# on both axes, so a draw can put the two close together. The model's own
# suppression limit below then fails the case rather than passing it weakly.
DRAW_BINS = (-28, -20, -16, 12, 16, 20, 28)
DRAW_WANTED_DEG = 10.0
DRAW_OFF_DEG = (15.0, 45.0)
DRAW_NS_DEG = 40.0

FIXED_CASES = {
    "base": {"wanted": (4.0, -3.0), "interferers": [(16, INTERFERER_AMPLITUDE, (25.0, -20.0))],
             "phases": None, "plan": LONG_PLAN},
    "two": {"wanted": (4.0, -3.0),
            "interferers": [(16, PAIR_AMPLITUDE, (-32.0, 14.0)),
                            (-24, PAIR_AMPLITUDE, (12.0, 38.0))],
            "phases": None, "plan": SHORT_PLAN},
}
DRAWN_CASES = {"seed2": 2}
CASE_NAMES = sorted(FIXED_CASES) + sorted(DRAWN_CASES)
CASE = FIXED_CASES["base"]


def draw_case(seed):
    """Wanted and interferer directions, interferer bin and the starting
    phases of both tones, drawn from seed."""
    rng = np.random.default_rng(seed)
    wanted = tuple(float(v) for v in np.round(rng.uniform(-DRAW_WANTED_DEG, DRAW_WANTED_DEG, 2), 1))
    off = rng.uniform(*DRAW_OFF_DEG) * rng.choice((-1.0, 1.0))
    ns = rng.uniform(-DRAW_NS_DEG, DRAW_NS_DEG)
    direction = (float(np.round(off, 1)), float(np.round(ns, 1)))
    fbin = int(rng.choice(DRAW_BINS))
    phases = rng.uniform(-np.pi, np.pi, 2)
    return {"wanted": wanted, "interferers": [(fbin, INTERFERER_AMPLITUDE, direction)],
            "phases": phases, "plan": SHORT_PLAN}


def set_case(name):
    global CASE
    CASE = FIXED_CASES[name] if name in FIXED_CASES else draw_case(DRAWN_CASES[name])


def window_steps():
    return CASE["plan"]["window"]


def before_steps():
    return CASE["plan"]["before"]


def after_steps():
    return CASE["plan"]["after"]


def run_steps():
    return CASE["plan"]["steps"]


def interferer_bins():
    return [fbin for fbin, _, _ in CASE["interferers"]]


USER_FILE = acc.USER_FILE
OP_WLOAD = acc.OP_WLOAD
OP_COMMIT = 0x05


def direction_phase(direction):
    """Phase of a plane wave at the 16 elements, radians."""
    return mp.plane_wave(1, direction[0], direction[1])


def start_phases():
    """Starting phase of each tone, zero without a seed."""
    if CASE["phases"] is None:
        return np.zeros(1 + len(CASE["interferers"]))
    return CASE["phases"]


def tones():
    """Frequency, amplitude and element phases of the wanted tone, then of
    each interferer."""
    base = float(gf.sub_freq(SUB))
    step = STEP_RATE / BIN_STEPS
    spec = [(WANTED_BIN, WANTED_AMPLITUDE, CASE["wanted"])] + CASE["interferers"]
    return [(base + fbin * step, amp, direction_phase(direction) + start)
            for (fbin, amp, direction), start in zip(spec, start_phases())]


def conventional_weights():
    """Conventional beam toward the wanted direction, Q1.15 integers."""
    w = CONV_GAIN * np.exp(-1j * direction_phase(CASE["wanted"]))
    return np.round(w.real) + 1j * np.round(w.imag)


def scenario_lines(null_weights=None):
    spec = " and ".join(f"{d} deg" for _, _, d in CASE["interferers"])
    level = db((WANTED_AMPLITUDE / CASE["interferers"][0][1]) ** 2)
    noun = "interferer" if len(CASE["interferers"]) == 1 else "interferers"
    lines = [f"# generated by {SCRIPT}, do not edit",
             f"# wanted at {CASE['wanted']} deg, {noun} at {spec}, "
             f"{-level:.0f} dB above it, sub-channel {SUB}",
             "scale 0FF 007",
             f"steps {run_steps()}"]
    for t, (freq, amp, phase) in enumerate(tones()):
        lines.append(f"tone {t} {freq:.3f} {amp:.6f}")
        for e, value in enumerate(phase):
            lines.append(f"phase {t} {e} {np.angle(np.exp(1j * value)):.9f}")
    for slot in list(range(ELEM_SLOT, ELEM_SLOT + NUM_ELEM)) + [CONV_SLOT, NULL_SLOT]:
        lines.append(f"slot {slot} {SUB} 0 0")
    for e in range(NUM_ELEM):
        lines.append(f"weight {ELEM_SLOT + e} {e} {ELEM_WEIGHT} 0")
    conv = conventional_weights()
    for slot, w in ((CONV_SLOT, conv), (NULL_SLOT, conv if null_weights is None else null_weights)):
        for e in range(NUM_ELEM):
            lines.append(f"weight {slot} {e} {int(w[e].real)} {int(w[e].imag)}")
    return lines


def write_lines(path, lines):
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"wrote {len(lines)} records to {path}")


# -----------------------------------------------------------------------------
# Double-precision model
# -----------------------------------------------------------------------------
def element_samples(steps, tone_mask=None, rounded=True):
    """Raw element samples x_e[n] of the scenario, quantized like the lanes.
    tone_mask keeps the tones whose flag is set, every tone when None."""
    n = np.arange(steps * gf.USER_M)
    x = np.zeros((NUM_ELEM, n.size), dtype=np.complex128)
    all_tones = tones()
    if tone_mask is None:
        tone_mask = [True] * len(all_tones)
    for keep, (freq, amp, phase) in zip(tone_mask, all_tones):
        if not keep:
            continue
        arg = 2.0 * np.pi * freq * n / gf.FS_IN
        x += amp * np.exp(1j * (arg[None, :] + phase[:, None]))
    return acc.quantize(x) if rounded else x


def channelized(x, steps):
    """Sub-channel SUB of every element, X[e, m], from the acquisition start."""
    h = gf.read_coefs(USER_FILE, gf.USER_COEFS)
    return gf.analysis(gf.ingress(x), h, 0xFF, steps)[:, :, SUB]


def beamlets(x_sub, weights):
    """Beamlets z[s, m] of the chip's slots for weights (slots, elements)."""
    w = np.asarray(weights, dtype=np.complex128)
    return np.einsum("em,se->sm", x_sub, w) * 2.0 ** -gf.BFM_SHIFT


def element_weights():
    return np.diag(np.full(NUM_ELEM, complex(ELEM_WEIGHT)))


def covariance(z):
    """Entries sum over m of z_a conj(z_b) of the J slots, a J x J matrix."""
    return z @ z.conj().T


def array_response(x_sub, bin_index, span):
    """Tone component of each element's sub-channel samples over steps span."""
    m = np.arange(span[0], span[1])
    turn = np.exp(-2j * np.pi * bin_index * m / BIN_STEPS)
    return (x_sub[:, span[0]:span[1]] * turn).mean(axis=-1)


def tone_component(z, steps, bin_index):
    turn = np.exp(-2j * np.pi * bin_index * np.asarray(steps) / BIN_STEPS)
    return np.mean(np.asarray(z) * turn)


def nulling_weights(r, steer):
    """SMI weights toward steer with diagonal loading, scaled to the conventional
    wanted response, before quantization.

    A beamlet is sum over e of w_e X_e, so its power is u^H R u and its wanted
    response u^H d with u = conj(w)."""
    load = LOADING * np.real(np.trace(r)) / r.shape[0]
    u = np.linalg.solve(r + load * np.eye(r.shape[0]), steer)
    w = np.conj(u)
    conv = conventional_weights()
    return w * (conv @ steer) / (w @ steer)


def quantize_weights(w):
    q = np.round(w.real) + 1j * np.round(w.imag)
    if np.max(np.abs(q.real)) > 32767 or np.max(np.abs(q.imag)) > 32767:
        raise ValueError("nulling weights beyond Q1.15")
    return q


def model_responses():
    """Array responses of the wanted tone and of each interferer (tones alone,
    unrounded), over the steps after the swap."""
    span = after_steps()
    steps = span[1]
    count = 1 + len(CASE["interferers"])
    responses = []
    for t, fbin in enumerate([WANTED_BIN] + interferer_bins()):
        mask = [k == t for k in range(count)]
        x_sub = channelized(element_samples(steps, mask, rounded=False), steps)
        responses.append(array_response(x_sub, fbin, span))
    return responses[0], responses[1:]


def model_covariance():
    first, last = window_steps()
    x_sub = channelized(element_samples(last), last)
    z = beamlets(x_sub, element_weights())
    return covariance(z[:, first:last])


def db(power_ratio):
    return 10.0 * np.log10(power_ratio)


# -----------------------------------------------------------------------------
# Run folder files
# -----------------------------------------------------------------------------
def read_cov_result(path):
    """Header fields and the J x J matrix of a cov result dump."""
    header = {}
    entries = {}
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if not parts or parts[0].startswith("#"):
                continue
            if parts[0] == "entry" and len(parts) == 5:
                a, b, re, im = (int(p) for p in parts[1:])
                entries[(a, b)] = complex(re, im)
            elif len(parts) == 2:
                header[parts[0]] = int(parts[1])
    j = header.get("slots", 0)
    r = np.zeros((j, j), dtype=np.complex128)
    for a in range(j):
        for b in range(a, j):
            if (a, b) not in entries:
                raise ValueError(f"{path} lacks entry {a} {b}")
            r[a, b] = entries[(a, b)]
            r[b, a] = np.conj(entries[(a, b)])
    return header, r


def read_beamlets(path):
    """slot -> {step: (bank, value)} from the testbench's beamlet dump."""
    data = {}
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if len(parts) != 5 or parts[0].startswith("#"):
                continue
            slot, step, bank, i, q = (int(p) for p in parts)
            data.setdefault(slot, {})[step] = (bank, complex(i, q))
    return data


def read_weights(path):
    w = np.zeros(NUM_ELEM, dtype=np.complex128)
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if len(parts) == 3 and not parts[0].startswith("#"):
                w[int(parts[0])] = complex(int(parts[1]), int(parts[2]))
    return w


# -----------------------------------------------------------------------------
# Actions
# -----------------------------------------------------------------------------
def do_weights(run):
    path = os.path.join(run, "cov_result.txt")
    try:
        header, r_chip = read_cov_result(path)
    except (OSError, ValueError) as err:
        print(f"FAIL: cov result unreadable: {err}")
        return 1
    samples = window_steps()[1] - window_steps()[0]
    expected = {"status": 1, "slots": NUM_ELEM, "first_slot": ELEM_SLOT, "samples": samples}
    bad = [f"{k} {header.get(k)} (expected {v})" for k, v in expected.items()
           if header.get(k) != v]
    if bad:
        print("FAIL: cov header " + ", ".join(bad))
        return 1

    r_model = model_covariance()
    error = np.linalg.norm(r_chip - r_model) / np.linalg.norm(r_model)
    cross = np.abs(r_chip[~np.eye(NUM_ELEM, dtype=bool)])
    print(f"cov: {samples} samples, mean element power {np.real(np.trace(r_chip)) / NUM_ELEM / samples:.4e}, "
          f"error against the double-precision model {error:.2e} (limit {COV_TOLERANCE:.0e}), "
          f"smallest cross entry {cross.min():.4e}")
    if not error <= COV_TOLERANCE:
        print("FAIL: cov differs from the double-precision model")
        return 1

    steer, interferers = model_responses()
    w = quantize_weights(nulling_weights(r_chip, steer))
    with open(os.path.join(run, "null_weights.txt"), "w") as handle:
        handle.write(f"# generated by {SCRIPT} from the chip's cov, element I Q\n")
        for e in range(NUM_ELEM):
            handle.write(f"{e} {int(w[e].real)} {int(w[e].imag)}\n")
    write_lines(os.path.join(run, "null_update.txt"), scenario_lines(w))
    conv = conventional_weights()
    for fbin, v in zip(interferer_bins(), interferers):
        print(f"modelled suppression of the interferer at bin {fbin} "
              f"{db(abs(w @ v) ** 2 / abs(conv @ v) ** 2):.2f} dB")
    print(f"largest weight {int(np.max(np.abs(np.r_[w.real, w.imag])))}")
    return 0


def do_check(run):
    try:
        data = read_beamlets(os.path.join(run, "null_beamlets.txt"))
        w = read_weights(os.path.join(run, "null_weights.txt"))
    except OSError as err:
        print(f"FAIL: run files unreadable: {err}")
        return 1
    bins = [WANTED_BIN] + interferer_bins()
    spans = {"nulled": (NULL_SLOT, after_steps(), 1), "conventional": (CONV_SLOT, after_steps(), 1),
             "before": (NULL_SLOT, before_steps(), 0)}
    measured = {}
    for name, (slot, span, bank) in spans.items():
        steps = list(range(*span))
        rows = data.get(slot, {})
        missing = [m for m in steps if m not in rows]
        banks = {rows[m][0] for m in steps if m in rows}
        if missing or banks != {bank}:
            print(f"FAIL: slot {slot} steps {span[0]} to {span[1] - 1}: {len(missing)} missing, "
                  f"banks {sorted(banks)} (expected {bank})")
            return 1
        z = [rows[m][1] for m in steps]
        measured[name] = [tone_component(z, steps, fbin) for fbin in bins]

    steer, interferers = model_responses()
    conv = conventional_weights()
    scale = 2.0 ** -gf.BFM_SHIFT
    model = {"nulled": [scale * (w @ v) for v in [steer] + interferers],
             "conventional": [scale * (conv @ v) for v in [steer] + interferers]}

    def ratio_db(values, t):
        return db(abs(values["nulled"][t]) ** 2 / abs(values["conventional"][t]) ** 2)

    for name in ("conventional", "nulled"):
        parts = [f"wanted {abs(measured[name][0]):.3f} LSB (model {abs(model[name][0]):.3f})"]
        parts += [f"interferer at bin {fbin} {abs(measured[name][t]):.3f} LSB "
                  f"(model {abs(model[name][t]):.3f})" for t, fbin in enumerate(bins) if t > 0]
        print(f"{name} slot: " + ", ".join(parts))
    status = 0
    for t, fbin in enumerate(bins):
        if t == 0:
            continue
        sup_chip = ratio_db(measured, t)
        sup_model = ratio_db(model, t)
        print(f"interferer at bin {fbin}: suppression measured {sup_chip:.2f} dB, modelled "
              f"{sup_model:.2f} dB, tolerance {SUPPRESSION_TOLERANCE_DB} dB")
        if not abs(sup_chip - sup_model) <= SUPPRESSION_TOLERANCE_DB:
            print(f"FAIL: measured suppression at bin {fbin} outside the tolerance of the model")
            status = 1
        if not sup_model <= -MIN_SUPPRESSION_DB:
            print(f"FAIL: modelled suppression at bin {fbin} shallower than {MIN_SUPPRESSION_DB} dB")
            status = 1
    want_chip = ratio_db(measured, 0)
    want_model = ratio_db(model, 0)
    before = db(abs(measured["before"][1]) ** 2 / abs(measured["conventional"][1]) ** 2)
    print(f"wanted signal change measured {want_chip:.3f} dB, modelled {want_model:.3f} dB, "
          f"tolerance {WANTED_TOLERANCE_DB} dB")
    print(f"null slot with conventional weights before the swap: {before:.3f} dB against "
          "the conventional slot")
    if not abs(want_chip - want_model) <= WANTED_TOLERANCE_DB:
        print("FAIL: wanted signal change outside the tolerance of the model")
        status = 1
    if not abs(before) <= WANTED_TOLERANCE_DB:
        print("FAIL: the null slot before the swap differs from the conventional slot")
        status = 1
    if status == 0:
        print("PASS: interferer suppression")
    return status


def do_dry(run):
    """The chip's part of the run on the C model: the cov block of the window,
    the wload of the nulling weights into bank 1 after it, the swap at the
    start of the steps after it and the beamlets of both slots."""
    os.makedirs(run, exist_ok=True)
    write_lines(os.path.join(run, "null_scenario.txt"), scenario_lines())
    scen = acc.read_scenario(os.path.join(run, "null_scenario.txt"))
    config = acc.scenario_config(scen)
    x = acc.element_inputs(scen, run_steps() * gf.USER_M)[:NUM_ELEM]
    first, last = window_steps()
    tile = acc.CTile()
    tile.chain(0, 2)
    tile.load_prototypes(config["user"], config["feed"])
    tile.write_reg(acc.REG_FFT_A_SCALE, config["scale_a"])
    tile.write_reg(acc.REG_FFT_S_SCALE, config["scale_s"])
    for bank in (0, 1):
        tile.load_weights(config["weights"][:, :NUM_ELEM], bank)
        for slot, sub, fbin, gain in config["slots"]:
            tile.map(slot, sub, fbin, gain, bank)
    tile.start(0)

    window = np.zeros((NUM_ELEM, last - first, 2), dtype=np.int64)
    beats = []
    bank = 0
    for m in range(run_steps()):
        if m == last:
            with open(os.path.join(run, "cov_result.txt"), "w") as handle:
                handle.write(f"status 1\nslots {NUM_ELEM}\nfirst_slot {ELEM_SLOT}\n"
                             f"samples {window.shape[1]}\n")
                for a in range(NUM_ELEM):
                    for b in range(a, NUM_ELEM):
                        xa, xb = window[a], window[b]
                        re = int(np.sum(xa[:, 0] * xb[:, 0] + xa[:, 1] * xb[:, 1]))
                        im = int(np.sum(xa[:, 1] * xb[:, 0] - xa[:, 0] * xb[:, 1]))
                        handle.write(f"entry {a} {b} {re} {im}\n")
            if do_weights(run):
                return 1
            w = read_weights(os.path.join(run, "null_weights.txt"))
            words = (((np.imag(w).astype(np.int64) & 0xFFFF) << 16)
                     | (np.real(w).astype(np.int64) & 0xFFFF))
            tile.cmd([OP_WLOAD, 1, NULL_SLOT, 1, 0], words)
        if m == after_steps()[0]:
            tile.cmd([OP_COMMIT, 1])
            bank = 1
        tile.step(x[:, m * gf.USER_M:(m + 1) * gf.USER_M])
        out = tile.cascade(None)
        if first <= m < last:
            for e in range(NUM_ELEM):
                s = ELEM_SLOT + e
                window[e, m - first] = (out[2 * s], out[2 * s + 1])
        for s in (CONV_SLOT, NULL_SLOT):
            beats.append(f"{s} {m} {bank} {int(out[2 * s])} {int(out[2 * s + 1])}")
    write_lines(os.path.join(run, "null_beamlets.txt"), beats)
    return do_check(run)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("action", choices=("scenario", "weights", "check", "dry"))
    parser.add_argument("run")
    parser.add_argument("--case", choices=CASE_NAMES, default="base",
                        help="interferers, tone phase seed and run plan")
    args = parser.parse_args()
    set_case(args.case)
    if args.action == "scenario":
        os.makedirs(args.run, exist_ok=True)
        write_lines(os.path.join(args.run, "null_scenario.txt"), scenario_lines())
        return 0
    if args.action == "weights":
        return do_weights(args.run)
    if args.action == "check":
        return do_check(args.run)
    return do_dry(args.run)


if __name__ == "__main__":
    sys.exit(main())
