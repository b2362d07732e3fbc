#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# accuracy.py : tail output error against the double model
# -----------------------------------------------------------------------------
"""Measures the tail feeder output of a seven-tile run against gdb_float.

accuracy.py RUN reads RUN/elements.txt and RUN/feeder.txt as dumped by the
testbench. accuracy.py --c-model RUN first writes those two files from the C
reference model, which is bit-exact to the chip, and then measures them.

A scenario with fine delays holds inputs advanced by d / 256 samples, which
the fine delays d realign. With --aligned the output is measured against the
double model of the inputs without that advance and without fine delays, so
the figure includes the realignment itself.
"""

import argparse
import ctypes
import os
import subprocess
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gdb_float as gf  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = os.path.join(ROOT, "dv", "tests", "cases")
SCENARIO = os.path.join(CASES, "accuracy_scenario.txt")
USER_FILE = os.path.join(CASES, "user_prototype.txt")
FEED_FILE = os.path.join(CASES, "feeder_prototype.txt")
MODEL_DIR = os.path.join(ROOT, "dv", "model")
BUILD = os.environ.get("BUILD", os.path.join(ROOT, "build"))

NUM_TILES = 7
NUM_ELEM = NUM_TILES * gf.ELEM_PER_TILE
ELEM_MAX = 8191
WARMUP_STEPS = 48
TARGET_DB = -60.0

REG_FFT_A_SCALE = 0x040
REG_FFT_S_SCALE = 0x044
REG_CAL_ADOPT = 0x070
REG_ELEM_FDELAY = 0x1C0
OP_CHAIN = 0x01
OP_PFB_LOAD = 0x02
OP_WLOAD = 0x03
OP_MAP = 0x04
ST_OK = 0x01
CNT_NAMES = {16: "ingress gain", 19: "analysis filter", 20: "analysis FFT",
             21: "beamformer", 26: "cascade", 34: "switch gain",
             35: "inverse FFT", 36: "synthesis", 46: "fine delay"}


# -----------------------------------------------------------------------------
# C reference model through ctypes
# -----------------------------------------------------------------------------
def build_library():
    out_dir = os.path.join(BUILD, "py")
    os.makedirs(out_dir, exist_ok=True)
    lib = os.path.join(out_dir, "libgdb_model.so")
    sources = sorted(os.path.join(MODEL_DIR, name) for name in os.listdir(MODEL_DIR)
                     if name.endswith(".c") and name != "test_model.c")
    inputs = sources + [os.path.join(MODEL_DIR, name) for name in os.listdir(MODEL_DIR)
                        if name.endswith(".h")]
    if not os.path.exists(lib) or any(os.path.getmtime(p) > os.path.getmtime(lib)
                                      for p in inputs):
        cmd = ["gcc", "-O2", "-shared", "-fPIC", "-std=c11", "-D_DEFAULT_SOURCE",
               "-I" + MODEL_DIR, "-o", lib] + sources + ["-lm"]
        subprocess.run(cmd, check=True)
    return lib


class CTile:
    """One tile of the C model."""

    _lib = None

    @classmethod
    def library(cls):
        if cls._lib is None:
            lib = ctypes.CDLL(build_library())
            vp = ctypes.c_void_p
            ip = ctypes.POINTER(ctypes.c_int)
            up = ctypes.POINTER(ctypes.c_uint)
            lib.gdb_tile_new.restype = vp
            lib.gdb_tile_free.argtypes = [vp]
            lib.gdb_tile_reset.argtypes = [vp]
            lib.gdb_tile_write_reg.argtypes = [vp, ctypes.c_int, ctypes.c_uint]
            lib.gdb_tile_cmd.argtypes = [vp, up, up, ctypes.c_int, ctypes.c_int]
            lib.gdb_tile_cmd.restype = ctypes.c_int
            lib.gdb_tile_start.argtypes = [vp, ctypes.c_uint]
            lib.gdb_tile_step.argtypes = [vp, ip]
            lib.gdb_tile_cascade.argtypes = [vp, ip, ip]
            lib.gdb_tile_feeder.argtypes = [vp, ip, ip]
            lib.gdb_tile_counter.argtypes = [vp, ctypes.c_int]
            lib.gdb_tile_counter.restype = ctypes.c_ulonglong
            cls._lib = lib
        return cls._lib

    def __init__(self):
        self.lib = self.library()
        self.handle = ctypes.c_void_p(self.lib.gdb_tile_new())
        self.lib.gdb_tile_reset(self.handle)

    def __del__(self):
        if getattr(self, "handle", None):
            self.lib.gdb_tile_free(self.handle)
            self.handle = None

    @staticmethod
    def _words(values):
        return np.ascontiguousarray(np.asarray(values, dtype=np.int64) & 0xFFFFFFFF,
                                    dtype=np.uint32)

    @staticmethod
    def _uptr(arr):
        return arr.ctypes.data_as(ctypes.POINTER(ctypes.c_uint))

    def write_reg(self, offset, value):
        self.lib.gdb_tile_write_reg(self.handle, offset, value)

    def cmd(self, words, table=None):
        desc = self._words(list(words) + [0] * (8 - len(words)))
        table_ptr, count = None, 0
        if table is not None:
            table = self._words(table)
            table_ptr, count = self._uptr(table), len(table)
        status = self.lib.gdb_tile_cmd(self.handle, self._uptr(desc), table_ptr, count, 0)
        if status != ST_OK:
            raise RuntimeError(f"command {int(desc[0]):#x} returned status {status:#x}")

    def chain(self, position, length):
        role = 2 if position == length - 1 else (0 if position == 0 else 1)
        self.cmd([OP_CHAIN, position, length, role])

    def load_prototypes(self, user, feed):
        self.cmd([OP_PFB_LOAD, 0, 0], np.asarray(user) & 0x3FFFF)
        self.cmd([OP_PFB_LOAD, 1, 0], np.asarray(feed) & 0x3FFFF)

    def load_weights(self, weights, bank=0):
        """weights: (2304, 16) complex integers of this tile's lanes."""
        w = np.asarray(weights)
        words = ((np.imag(w).astype(np.int64) & 0xFFFF) << 16) | (
            np.real(w).astype(np.int64) & 0xFFFF)
        self.cmd([OP_WLOAD, bank, 0, gf.NUM_SLOTS, 0], words.reshape(-1))

    def fine_delays(self, fdelay):
        """Writes the standby fine delays and adopts them, at once while disabled."""
        for lane, value in enumerate(fdelay):
            self.write_reg(REG_ELEM_FDELAY + 4 * lane, int(value) & 0x1FF)
        self.write_reg(REG_CAL_ADOPT, 0)

    def map(self, slot, user_sub, feeder_bin, gain, bank=0):
        self.cmd([OP_MAP, bank, slot, user_sub, feeder_bin, gain & 0xFFFF, 1])

    def start(self, frame=0):
        self.lib.gdb_tile_start(self.handle, frame)

    def step(self, raw):
        """raw: (16, 128) complex integers."""
        iq = np.empty((gf.ELEM_PER_TILE, gf.USER_M, 2), dtype=np.int32)
        iq[..., 0] = np.real(raw)
        iq[..., 1] = np.imag(raw)
        iq = np.ascontiguousarray(iq.reshape(-1))
        self.lib.gdb_tile_step(self.handle, iq.ctypes.data_as(ctypes.POINTER(ctypes.c_int)))

    def cascade(self, upstream):
        out = np.zeros(gf.NUM_SLOTS * 2, dtype=np.int32)
        up_ptr = None
        if upstream is not None:
            upstream = np.ascontiguousarray(upstream, dtype=np.int32)
            up_ptr = upstream.ctypes.data_as(ctypes.POINTER(ctypes.c_int))
        self.lib.gdb_tile_cascade(self.handle, up_ptr,
                                  out.ctypes.data_as(ctypes.POINTER(ctypes.c_int)))
        return out

    def feeder(self):
        out = np.zeros(gf.FEED_HOP * 2, dtype=np.int32)
        unknown = np.zeros(gf.FEED_K, dtype=np.int32)
        self.lib.gdb_tile_feeder(self.handle,
                                 out.ctypes.data_as(ctypes.POINTER(ctypes.c_int)),
                                 unknown.ctypes.data_as(ctypes.POINTER(ctypes.c_int)))
        return out[0::2] + 1j * out[1::2]

    def counter(self, index):
        return int(self.lib.gdb_tile_counter(self.handle, index))


def run_c_chain(config, x, steps):
    """Feeder samples of the tail of a chain of tiles, one row per step.

    config: dict with scale_a, scale_s, slots [(slot, sub, bin, gain)],
    weights (2304, elements) complex, user and feed coefficients, and
    optionally fdelay, one fine delay per element.
    x: (elements, samples) complex integers, elements a multiple of 16.
    """
    tiles_n = x.shape[0] // gf.ELEM_PER_TILE
    tiles = []
    for position in range(tiles_n):
        tile = CTile()
        tile.chain(position, tiles_n)
        tile.load_prototypes(config["user"], config["feed"])
        lanes = slice(position * gf.ELEM_PER_TILE, (position + 1) * gf.ELEM_PER_TILE)
        tile.load_weights(config["weights"][:, lanes])
        for slot, sub, fbin, gain in config["slots"]:
            tile.map(slot, sub, fbin, gain)
        tile.write_reg(REG_FFT_A_SCALE, config["scale_a"])
        tile.write_reg(REG_FFT_S_SCALE, config["scale_s"])
        if "fdelay" in config:
            tile.fine_delays(config["fdelay"][lanes])
        tile.start(0)
        tiles.append(tile)

    out = np.zeros((steps, gf.FEED_HOP), dtype=np.complex128)
    for m in range(steps):
        upstream = None
        for position, tile in enumerate(tiles):
            lanes = slice(position * gf.ELEM_PER_TILE, (position + 1) * gf.ELEM_PER_TILE)
            tile.step(x[lanes, m * gf.USER_M:(m + 1) * gf.USER_M])
            upstream = tile.cascade(upstream)
        out[m] = tiles[-1].feeder()

    saturations = {}
    for index, name in CNT_NAMES.items():
        total = sum(tile.counter(index) for tile in tiles)
        if total:
            saturations[name] = total
    return out, saturations


# -----------------------------------------------------------------------------
# Scenario
# -----------------------------------------------------------------------------
def read_scenario(path):
    scen = {"tones": {}, "phases": {}, "slots": [], "weights": {}, "fdelay": {}}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            key, args = fields[0], fields[1:]
            if key == "scale":
                scen["scale_a"], scen["scale_s"] = int(args[0], 16), int(args[1], 16)
            elif key == "steps":
                scen["steps"] = int(args[0])
            elif key == "tone":
                scen["tones"][int(args[0])] = (float(args[1]), float(args[2]))
            elif key == "phase":
                scen["phases"][(int(args[0]), int(args[1]))] = float(args[2])
            elif key == "slot":
                scen["slots"].append(tuple(int(a) for a in args[:4]))
            elif key == "weight":
                slot, elem, wi, wq = (int(a) for a in args[:4])
                scen["weights"][(slot, elem)] = complex(wi, wq)
            elif key == "fdelay":
                elem, value = int(args[0]), int(args[1])
                if not -256 <= value <= 255:
                    raise ValueError(f"{path}:{number}: fine delay {value} out of range")
                scen["fdelay"][elem] = value
            else:
                raise ValueError(f"{path}:{number}: unknown record {key}")
    for key in ("scale_a", "steps"):
        if key not in scen:
            raise ValueError(f"{path}: no {key} record")
    return scen


def round_half_away(v):
    return np.sign(v) * np.floor(np.abs(v) + 0.5)


def quantize(x):
    """I and Q rounded and clamped to 14 bits."""
    re = np.clip(round_half_away(x.real), -ELEM_MAX, ELEM_MAX)
    im = np.clip(round_half_away(x.imag), -ELEM_MAX, ELEM_MAX)
    return re + 1j * im


def scenario_elements(scen):
    """Elements of the scenario, whole tiles, seven tiles when none is named."""
    named = [e for _, e in scen["phases"]] + [e for _, e in scen["weights"]]
    named += list(scen["fdelay"])
    if not named:
        return NUM_ELEM
    tiles = max(named) // gf.ELEM_PER_TILE + 1
    return tiles * gf.ELEM_PER_TILE


def scenario_fdelay(scen):
    fdelay = np.zeros(scenario_elements(scen), dtype=np.int64)
    for e, value in scen["fdelay"].items():
        fdelay[e] = value
    return fdelay


def element_inputs(scen, samples, aligned=False):
    """x_e[n] of the scenario, quantized. aligned removes the advance that the
    fine delays realign."""
    n = np.arange(samples)
    fdelay = scenario_fdelay(scen)
    x = np.zeros((fdelay.size, samples), dtype=np.complex128)
    for t, (freq, amp) in scen["tones"].items():
        arg = 2.0 * np.pi * freq * n / gf.FS_IN
        for e in range(fdelay.size):
            phase = scen["phases"].get((t, e), 0.0)
            if aligned:
                phase -= gf.fine_delay_phase(freq, fdelay[e])
            x[e] += amp * np.exp(1j * (arg + phase))
    return quantize(x)


def scenario_config(scen):
    fdelay = scenario_fdelay(scen)
    weights = np.zeros((gf.NUM_SLOTS, fdelay.size), dtype=np.complex128)
    for (slot, elem), w in scen["weights"].items():
        weights[slot, elem] = w
    return {
        "scale_a": scen["scale_a"],
        "scale_s": scen["scale_s"],
        "slots": scen["slots"],
        "weights": weights,
        "fdelay": fdelay,
        "user": gf.read_coefs(USER_FILE, gf.USER_COEFS),
        "feed": gf.read_coefs(FEED_FILE, gf.FEED_COEFS),
    }


def run_float(config, x, steps, first_step, fine=True):
    """Double model of the chain, with the fine delays of config when fine is set."""
    slots = [s for s in config["slots"] if s[0] < gf.NUM_TRAFFIC]
    weights = config["weights"][[s[0] for s in slots]]
    fdelay = config.get("fdelay", 0) if fine else 0
    out = gf.chain(x, config["user"], config["feed"], config["scale_a"],
                   config["scale_s"], [s[1:] for s in slots], weights, steps,
                   first_step, elem_fdelay=fdelay)
    return out.reshape(steps - first_step, gf.FEED_HOP)


# -----------------------------------------------------------------------------
# Run folder files
# -----------------------------------------------------------------------------
def read_elements(path, samples):
    x = {}
    data = np.loadtxt(path, dtype=np.int64, comments="#", ndmin=2)
    for e in np.unique(data[:, 0]):
        rows = data[data[:, 0] == e]
        row = np.zeros(samples, dtype=np.complex128)
        keep = rows[:, 1] < samples
        row[rows[keep, 1]] = rows[keep, 2] + 1j * rows[keep, 3]
        x[int(e)] = (row, int(np.max(rows[:, 1])) + 1)
    return x


def read_feeder(path, steps):
    data = np.loadtxt(path, dtype=np.int64, comments="#", ndmin=2)
    out = np.full((steps, gf.FEED_HOP), np.nan + 1j * np.nan)
    keep = data[:, 0] < steps
    out[data[keep, 0], data[keep, 1]] = data[keep, 2] + 1j * data[keep, 3]
    return out


def write_run(folder, x, feeder):
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "elements.txt"), "w") as handle:
        for e in range(x.shape[0]):
            for n in range(x.shape[1]):
                handle.write(f"{e} {n} {int(x[e, n].real)} {int(x[e, n].imag)}\n")
    with open(os.path.join(folder, "feeder.txt"), "w") as handle:
        for m in range(feeder.shape[0]):
            for n in range(gf.FEED_HOP):
                handle.write(f"{m} {n} {int(feeder[m, n].real)} {int(feeder[m, n].imag)}\n")


# -----------------------------------------------------------------------------
# Measurement
# -----------------------------------------------------------------------------
def measure(folder, scenario_path, aligned=False):
    scen = read_scenario(scenario_path)
    steps = scen["steps"]
    samples = steps * gf.USER_M
    config = scenario_config(scen)
    x = element_inputs(scen, samples)
    num_elem = x.shape[0]

    # elements the testbench dumped replace the computed ones
    dumped = read_elements(os.path.join(folder, "elements.txt"), samples)
    mismatched = 0
    for e, (row, count) in dumped.items():
        if not 0 <= e < num_elem:
            raise ValueError(f"element {e} out of range")
        count = min(count, samples)
        mismatched += int(np.count_nonzero(row[:count] != x[e, :count]))
        x[e, :count] = row[:count]
    print(f"elements dumped {len(dumped)}, samples differing from the scenario {mismatched}")

    chip = read_feeder(os.path.join(folder, "feeder.txt"), steps)
    window = chip[WARMUP_STEPS:]
    if window.size == 0 or np.isnan(window.real).any():
        missing = int(np.isnan(window.real).sum()) if window.size else 0
        print(f"feeder dump lacks steps {WARMUP_STEPS} to {steps - 1} "
              f"({missing} samples missing)")
        return None

    if aligned:
        ref = run_float(config, element_inputs(scen, samples, aligned=True), steps,
                        WARMUP_STEPS, fine=False)
    else:
        ref = run_float(config, x, steps, WARMUP_STEPS)
    err = np.sum(np.abs(window - ref) ** 2)
    sig = np.sum(np.abs(ref) ** 2)
    error_db = 10.0 * np.log10(err / sig)
    level = 10.0 * np.log10(sig / ref.size / 2.0 / 32767.0 ** 2)
    print(f"compared steps {WARMUP_STEPS} to {steps - 1}, "
          f"reference level {level:.1f} dBFS per component")
    verdict = "PASS" if error_db <= TARGET_DB else "MISSED"
    against = "the realigned double-precision model" if aligned else \
        "the double-precision model"
    print(f"tail output error against {against}: {error_db:.1f} dB "
          f"(target <= {TARGET_DB:.0f} dB) {verdict}")
    return error_db


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("run", help="run folder with elements.txt and feeder.txt")
    parser.add_argument("--scenario", default=SCENARIO)
    parser.add_argument("--c-model", action="store_true",
                        help="write the run folder from the C model first")
    parser.add_argument("--aligned", action="store_true",
                        help="measure against the inputs without the advance that the "
                             "fine delays realign")
    args = parser.parse_args()

    if args.c_model:
        scen = read_scenario(args.scenario)
        config = scenario_config(scen)
        x = element_inputs(scen, scen["steps"] * gf.USER_M)
        feeder, saturations = run_c_chain(config, x, scen["steps"])
        print("C model saturations: " + (", ".join(
            f"{name} {count}" for name, count in saturations.items()) or "none"))
        write_run(args.run, x, feeder)

    error_db = measure(args.run, args.scenario, args.aligned)
    if error_db is None or not error_db <= TARGET_DB:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
