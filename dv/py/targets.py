#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# targets.py : channel flatness and isolation sweeps
# -----------------------------------------------------------------------------
"""Tone sweeps from element input to feeder output.

The double model is swept densely with the committed prototypes, then a
shorter sweep of the C model confirms the figures. A missed target is printed
as MISSED, and the exit status is non-zero when a target is missed or a figure
cannot be computed. --fine-delay D runs both sweeps with the fine delay D on
every element, which turns each sub-channel and leaves the magnitudes alone.
"""

import argparse
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import accuracy  # noqa: E402
import gdb_float as gf  # noqa: E402

# -----------------------------------------------------------------------------
# Sweep set-up
# -----------------------------------------------------------------------------
SCALE_A = 0x07F
SCALE_S = 0x600
UNITY = 32767
AMPLITUDE = 4096.0
WARMUP_STEPS = 48
MEASURE_STEPS = 8
STEPS = WARMUP_STEPS + MEASURE_STEPS
BATCH = 48

FIRST_SUB = 20
FIRST_BIN = 300
CHANNELS = [
    # sub-channels, required flat width in Hz
    (8, 0.906e6),
    (32, 3.906e6),
]
FLAT_LIMIT_DB = 0.5
ISOLATION_DB = -55.0
ISOLATION_SUB = 40
ISOLATION_SPACING = 8

fine_delay = 0

misses = 0


def verdict(ok):
    global misses
    if not ok:
        misses += 1
    return "PASS" if ok else "MISSED"


def tone_inputs(freqs, amplitude=AMPLITUDE):
    n = np.arange(STEPS * gf.USER_M)
    return amplitude * np.exp(2j * np.pi * np.outer(freqs, n) / gf.FS_IN)


def hann_projection(block, freqs, start):
    """Complex amplitude of each row of block at its own output frequency."""
    n = start + np.arange(block.shape[-1])
    window = np.hanning(block.shape[-1])
    window /= window.sum()
    carrier = np.exp(-2j * np.pi * np.outer(freqs, n) / gf.FS_OUT)
    return np.sum(block * carrier * window, axis=-1)


def bin_powers(block, bins):
    """Power within +-500 kHz of each feeder bin, per row of block."""
    window = np.hanning(block.shape[-1])
    spec = np.abs(np.fft.fft(block * window, axis=-1)) ** 2
    per_bin = block.shape[-1] // gf.FEED_K
    half = int(500e3 / (gf.FS_OUT / block.shape[-1]))
    out = np.zeros(block.shape[:-1] + (len(bins),))
    for i, b in enumerate(bins):
        idx = (b * per_bin + np.arange(-half, half + 1)) % block.shape[-1]
        out[..., i] = spec[..., idx].sum(axis=-1)
    return out


# -----------------------------------------------------------------------------
# Double model runs
# -----------------------------------------------------------------------------
def float_run(h, g, freqs, subs, bins):
    """Feeder output of one element per tone, measurement steps only."""
    out = []
    for lo in range(0, len(freqs), BATCH):
        x = tone_inputs(freqs[lo:lo + BATCH])
        y = gf.ingress(x)
        x_sub = gf.fine_delay(gf.analysis(y, h, SCALE_A, STEPS), fine_delay)
        c = x_sub[..., subs] * (UNITY * 2.0 ** -gf.BFM_SHIFT)
        v_bins = gf.switch(c, bins, np.full(len(subs), UNITY))
        out.append(gf.synthesis(v_bins, g, SCALE_S, WARMUP_STEPS))
    return np.concatenate(out, axis=0)


def channel_freqs(count, required):
    """Coarse grid over the channel and a fine one around the band edges."""
    centre = float(gf.sub_freq(FIRST_SUB)) + (count - 1) / 2 * gf.SUB_SPACING
    half = count * gf.SUB_SPACING / 2
    coarse = np.arange(-half, half, gf.SUB_SPACING / 16)
    fine = np.arange(required / 2 - 60e3, half + 20e3, 1.0e3)
    offsets = np.unique(np.concatenate([coarse, fine, -fine]))
    return centre, offsets


def flat_figures(offsets, gain_db, required):
    inside = np.abs(offsets) <= required / 2 + 1e-6
    ripple = gain_db[inside].max() - gain_db[inside].min()
    width = 0.0
    for half in np.sort(np.abs(offsets)):
        sel = np.abs(offsets) <= half
        if gain_db[sel].max() - gain_db[sel].min() > FLAT_LIMIT_DB:
            break
        width = 2 * half
    return ripple, width


def float_flatness(h, g):
    results = []
    for count, required in CHANNELS:
        centre, offsets = channel_freqs(count, required)
        freqs = centre + offsets
        subs = [(FIRST_SUB + c) % gf.USER_K for c in range(count)]
        bins = [FIRST_BIN + c for c in range(count)]
        out = float_run(h, g, freqs, subs, bins)
        fout = freqs - gf.sub_freq(FIRST_SUB) + gf.bin_freq(FIRST_BIN)
        amp = np.abs(hann_projection(out, fout, WARMUP_STEPS * gf.FEED_HOP))
        gain_db = 20.0 * np.log10(amp)
        ripple, width = flat_figures(offsets, gain_db, required)
        results.append((count, required, ripple, width))
    return results


def isolation_layout():
    offsets = np.linspace(-gf.SUB_SPACING / 2, gf.SUB_SPACING / 2, 33)
    freqs = float(gf.sub_freq(ISOLATION_SUB)) + offsets
    dist = np.arange(-127, 129)
    subs = (ISOLATION_SUB + dist) % gf.USER_K
    bins = ISOLATION_SPACING * np.arange(len(dist))
    return freqs, dist, subs, bins


def float_isolation(h, g):
    freqs, dist, subs, bins = isolation_layout()
    out = float_run(h, g, freqs, list(subs), list(bins))
    power = bin_powers(out, bins)
    centre = np.argmin(np.abs(freqs - gf.sub_freq(ISOLATION_SUB)))
    ref = power[centre, dist == 0][0]
    rel = 10.0 * np.log10(power / ref)
    worst_at = {d: rel[:, dist == d].max() for d in (-2, 2)}
    far = rel[:, np.abs(dist) >= 2].max()
    return worst_at, far


# -----------------------------------------------------------------------------
# C model runs
# -----------------------------------------------------------------------------
def c_run(h, g, freqs, slot_list):
    """One tile, tone e on lane e. slot_list: (slot, lane, sub, bin)."""
    x = np.zeros((gf.ELEM_PER_TILE, STEPS * gf.USER_M), dtype=np.complex128)
    raw = tone_inputs(freqs)
    x[:len(freqs)] = (np.clip(accuracy.round_half_away(raw.real), -8191, 8191)
                      + 1j * np.clip(accuracy.round_half_away(raw.imag), -8191, 8191))
    weights = np.zeros((gf.NUM_SLOTS, gf.ELEM_PER_TILE), dtype=np.complex128)
    slots = []
    for slot, lane, sub, fbin in slot_list:
        weights[slot, lane] = UNITY
        slots.append((slot, sub, fbin, UNITY))
    config = {"scale_a": SCALE_A, "scale_s": SCALE_S, "slots": slots,
              "weights": weights, "user": h, "feed": g,
              "fdelay": np.full(gf.ELEM_PER_TILE, fine_delay)}
    out, saturations = accuracy.run_c_chain(config, x, STEPS)
    return out[WARMUP_STEPS:].reshape(-1), saturations


def c_flatness(h, g):
    results = []
    for count, required in CHANNELS:
        centre = float(gf.sub_freq(FIRST_SUB)) + (count - 1) / 2 * gf.SUB_SPACING
        offsets = np.linspace(-required / 2, required / 2, 2 * gf.ELEM_PER_TILE)
        amps = np.zeros(len(offsets))
        notes = {}
        group = 2048 // gf.ELEM_PER_TILE
        for lo in range(0, len(offsets), gf.ELEM_PER_TILE):
            freqs = centre + offsets[lo:lo + gf.ELEM_PER_TILE]
            slot_list = [(lane * count + c, lane, (FIRST_SUB + c) % gf.USER_K,
                          lane * group + c)
                         for lane in range(len(freqs)) for c in range(count)]
            out, saturations = c_run(h, g, freqs, slot_list)
            notes.update(saturations)
            lanes = np.arange(len(freqs))
            fout = freqs - gf.sub_freq(FIRST_SUB) + gf.bin_freq(lanes * group)
            block = np.broadcast_to(out, (len(freqs), out.size))
            amps[lo:lo + len(freqs)] = np.abs(
                hann_projection(block, fout, WARMUP_STEPS * gf.FEED_HOP))
        gain_db = 20.0 * np.log10(amps)
        results.append((count, required, gain_db.max() - gain_db.min(), notes))
    return results


def c_isolation(h, g):
    dist = np.array([0, -2, 2, -3, 3, -4, 4, -8, 8])
    offsets = np.linspace(-gf.SUB_SPACING / 2, gf.SUB_SPACING / 2, gf.ELEM_PER_TILE)
    freqs = float(gf.sub_freq(ISOLATION_SUB)) + offsets
    group = 2048 // gf.ELEM_PER_TILE
    spacing = group // len(dist)
    slot_list = [(lane * len(dist) + i, lane, (ISOLATION_SUB + d) % gf.USER_K,
                  lane * group + i * spacing)
                 for lane in range(gf.ELEM_PER_TILE) for i, d in enumerate(dist)]
    out, saturations = c_run(h, g, freqs, slot_list)
    bins = [fbin for _, _, _, fbin in slot_list]
    power = bin_powers(out[None, :], bins)[0].reshape(gf.ELEM_PER_TILE, len(dist))
    # reference: the in-band output of the tones nearest the centre
    ref = power[[gf.ELEM_PER_TILE // 2 - 1, gf.ELEM_PER_TILE // 2], 0].mean()
    rel = 10.0 * np.log10(np.maximum(power[:, 1:], 1e-30) / ref)
    return rel.max(), saturations


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def main():
    global fine_delay
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--fine-delay", type=int, default=0,
                        help="fine delay of every element, -256 to 255")
    args = parser.parse_args()
    if not -256 <= args.fine_delay <= 255:
        parser.error("the fine delay lies in -256 to 255")
    fine_delay = args.fine_delay
    begin = time.time()
    try:
        if fine_delay:
            print(f"fine delay {fine_delay} on every element")
        h = gf.read_coefs(accuracy.USER_FILE, gf.USER_COEFS)
        g = gf.read_coefs(accuracy.FEED_FILE, gf.FEED_COEFS)

        print("double-precision model, dense tone sweeps")
        for count, required, ripple, width in float_flatness(h, g):
            mhz = count * gf.SUB_SPACING / 1e6
            print(f"  {mhz:g} MHz channel: {ripple:.3f} dB p-p over {required / 1e6:.3f} MHz, "
                  f"flat within {FLAT_LIMIT_DB} dB over {width / 1e6:.3f} MHz "
                  f"(required >= {required / 1e6:.3f} MHz) "
                  f"{verdict(ripple <= FLAT_LIMIT_DB and width >= required)}")
        worst_at, far = float_isolation(h, g)
        for d, value in worst_at.items():
            print(f"  isolation in sub-channel k{d:+d}: {value:.1f} dB "
                  f"(required <= {ISOLATION_DB:.0f} dB) {verdict(value <= ISOLATION_DB)}")
        print(f"  isolation in k+-2 and beyond: {far:.1f} dB "
              f"(required <= {ISOLATION_DB:.0f} dB) {verdict(far <= ISOLATION_DB)}")

        print("C model, shorter tone sweeps")
        for count, required, ripple, notes in c_flatness(h, g):
            mhz = count * gf.SUB_SPACING / 1e6
            extra = f" (saturations: {notes})" if notes else ""
            print(f"  {mhz:g} MHz channel: {ripple:.3f} dB p-p over {required / 1e6:.3f} MHz "
                  f"at 32 tones (required <= {FLAT_LIMIT_DB} dB) "
                  f"{verdict(ripple <= FLAT_LIMIT_DB and not notes)}{extra}")
        worst, notes = c_isolation(h, g)
        extra = f" (saturations: {notes})" if notes else ""
        print(f"  isolation in k+-2, 3, 4, 8: {worst:.1f} dB at 16 tones "
              f"(required <= {ISOLATION_DB:.0f} dB) "
              f"{verdict(worst <= ISOLATION_DB and not notes)}{extra}")
    except Exception as exc:  # a figure that cannot be computed fails the run
        print(f"targets: cannot compute the figures: {exc!r}")
        return 1
    print(f"sweeps took {time.time() - begin:.0f} s")
    if misses:
        print(f"targets: {misses} figures missed")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
