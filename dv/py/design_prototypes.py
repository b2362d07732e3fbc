#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# design_prototypes.py : user and feeder prototype filter design
# -----------------------------------------------------------------------------
"""Designs the two prototypes and writes them as 18-bit integer tables.

The sub-channel response follows Development of Resource Allocation
Re-construction Technology (Digital Beam Former and Digital Channelizer),
section 4: a 125 kHz grid, cut-off 0.5/T and roll-off 0.5. The whole raised-cosine response is placed in the
analysis prototype (a Kaiser-windowed raised cosine keeps its zero crossings at
multiples of T, so it stays Nyquist on the 125 kHz grid). The feeder prototype
is a flat low-pass that passes the raised cosine band (93.75 kHz) untouched and
rejects the interpolation images from 156.25 kHz. Adjacent sub-channels then
add to a flat response after analysis and synthesis.

Adjacent sub-channels only add in phase when the delay from the analysis
sample instant to the feeder output is a whole number of 8 us periods. With
the sample instant 128 m + 127 of the analysis bank, the analysis centre tap
at 1,472 (32 Msps) and the feeder centre tap at 11,768 (256 Msps, 1,471 input
samples), that delay is 1472 + 1471 - 127 = 2816 = 11 x 256 input samples. The
taps past each support are zero.
"""

import argparse
import os
import sys

import numpy as np
from scipy import signal

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gdb_float as gf  # noqa: E402

# -----------------------------------------------------------------------------
# Design parameters
# -----------------------------------------------------------------------------
ROLL_OFF = 0.5
USER_KAISER = 6.0
FEED_KAISER = 8.0
COEF_MAX = (1 << 17) - 1

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = os.path.join(ROOT, "dv", "tests", "cases")
SCRIPT = "dv/py/design_prototypes.py"

# Supports of the full configuration and of the reduced one (--reduced, four
# taps per branch, K = 64). The reduced centres 112 and 111 give
# 112 + 111 - 31 = 192 = 3 x 64 input samples.
FULL = {"user_support": 2945, "feed_support": 23537, "folder": CASES}
REDUCED = {"user_support": 225, "feed_support": 1777,
           "folder": os.path.join(CASES, "reduced")}

USER_SUPPORT = FULL["user_support"]
FEED_SUPPORT = FULL["feed_support"]
USER_FILE = os.path.join(FULL["folder"], "user_prototype.txt")
FEED_FILE = os.path.join(FULL["folder"], "feeder_prototype.txt")


def configure(config):
    global USER_SUPPORT, FEED_SUPPORT, USER_FILE, FEED_FILE
    USER_SUPPORT = config["user_support"]
    FEED_SUPPORT = config["feed_support"]
    USER_FILE = os.path.join(config["folder"], "user_prototype.txt")
    FEED_FILE = os.path.join(config["folder"], "feeder_prototype.txt")


def raised_cosine(taps, fs, centre):
    x = (np.arange(taps) - centre) / (fs * (1.0 / gf.SUB_SPACING))
    den = 1.0 - (2.0 * ROLL_OFF * x) ** 2
    singular = np.abs(den) < 1e-9
    safe = np.where(singular, 1.0, den)
    value = np.sinc(x) * np.cos(np.pi * ROLL_OFF * x) / safe
    return np.where(singular, np.pi / 4 * np.sinc(1.0 / (2.0 * ROLL_OFF)), value)


def quantize(taps):
    scale = COEF_MAX / np.max(np.abs(taps))
    return np.round(taps * scale).astype(np.int64)


def design():
    user = np.zeros(gf.USER_COEFS)
    centre = (USER_SUPPORT - 1) // 2
    user[:USER_SUPPORT] = (raised_cosine(USER_SUPPORT, gf.FS_IN, centre)
                           * np.kaiser(USER_SUPPORT, USER_KAISER))

    feed = np.zeros(gf.FEED_COEFS)
    feed[:FEED_SUPPORT] = signal.firwin(FEED_SUPPORT, gf.SUB_SPACING,
                                        window=("kaiser", FEED_KAISER),
                                        fs=gf.FS_OUT)
    return quantize(user), quantize(feed)


def composite_delay():
    """Analysis sample instant to feeder output, in input samples."""
    user_delay = (USER_SUPPORT - 1) / 2
    feed_delay = (FEED_SUPPORT - 1) / 2 / (gf.FS_OUT / gf.FS_IN)
    return user_delay + feed_delay - (gf.USER_M - 1)


# -----------------------------------------------------------------------------
# Frequency-domain figures
# -----------------------------------------------------------------------------
def response(taps, fs, freq):
    # Evaluated on the support only to keep the matrix small
    nz = np.nonzero(taps)[0]
    n = np.arange(nz[0], nz[-1] + 1)
    phase = np.exp(-2j * np.pi * np.outer(freq, n) / fs)
    return np.abs(phase @ taps[n].astype(np.float64))


def report(user, feed):
    spacing = gf.SUB_SPACING
    step = spacing / 250
    freq = np.arange(-4 * spacing, 4 * spacing, step)
    mid = len(freq) // 2
    user_mag = response(user, gf.FS_IN, freq)
    feed_mag = response(feed, gf.FS_OUT, freq)
    user_gain = user_mag[mid] * 2.0 ** -(gf.PFB_A_SHIFT + gf.FFT_A_STAGES)
    feed_gain = feed_mag[mid] / gf.FEED_HOP * 2.0 ** -gf.PFB_S_SHIFT
    user_mag /= user_mag[mid]
    feed_mag /= feed_mag[mid]
    composite = user_mag * feed_mag

    grid = int(gf.SUB_SPACING / step)
    window = slice(mid - grid // 2, mid + grid // 2)
    total = sum(np.roll(composite, s * grid)[window] for s in range(-3, 4))

    def db(v):
        return 20.0 * np.log10(v)

    stop = 1.25 * spacing
    far = 1.5 * spacing
    edge = 0.75 * spacing
    print(f"analysis gain at sub-channel centre  {user_gain:.5f} (every FFT_A_SCALE bit set)")
    print(f"synthesis gain at bin centre         {feed_gain:.5f}")
    print(f"adjacent-sum ripple                  {db(total.max() / total.min()):.4f} dB p-p")
    print(f"composite at {far / 1e3:g} kHz and beyond    "
          f"{db(composite[np.abs(freq) >= far].max()):.1f} dB")
    print(f"analysis at {stop / 1e3:g} kHz and beyond    "
          f"{db(user_mag[np.abs(freq) >= stop].max()):.1f} dB")
    print(f"synthesis at {stop / 1e3:g} kHz and beyond   "
          f"{db(feed_mag[np.abs(freq) >= stop].max()):.1f} dB")
    print(f"synthesis droop to {edge / 1e3:g} kHz         "
          f"{db(feed_mag[np.abs(freq) <= edge].min()):.4f} dB")
    delay = composite_delay()
    print(f"composite delay                      {delay:.4f} samples = "
          f"{delay / gf.USER_K:.4f} x {gf.USER_K} samples")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true",
                        help="compare with the committed tables instead of writing")
    parser.add_argument("--reduced", action="store_true",
                        help="the reduced layout configuration (GDB_REDUCED)")
    args = parser.parse_args()
    if args.reduced:
        gf.use_reduced()
        configure(REDUCED)
        os.makedirs(REDUCED["folder"], exist_ok=True)

    user, feed = design()
    report(user, feed)
    if args.check:
        same = (np.array_equal(gf.read_coefs(USER_FILE, gf.USER_COEFS), user)
                and np.array_equal(gf.read_coefs(FEED_FILE, gf.FEED_COEFS), feed))
        print("tables match the design" if same else "tables differ from the design")
        return 0 if same else 1
    gf.write_coefs(USER_FILE, user, SCRIPT)
    gf.write_coefs(FEED_FILE, feed, SCRIPT)
    print(f"wrote {len(user)} and {len(feed)} coefficients")
    return 0


if __name__ == "__main__":
    sys.exit(main())
