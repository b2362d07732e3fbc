# -----------------------------------------------------------------------------
# gdb_float.py : double-precision model of the datapath
# -----------------------------------------------------------------------------
"""Float64 model of the analysis bank, beamformer, switch and synthesis bank.

Every scaling point of the fixed-point specification is kept as the same power
of two, but nothing is rounded or saturated. Leading array axes are batch axes
(elements, tones), so one call can run many independent inputs.
"""

import numpy as np

# -----------------------------------------------------------------------------
# Dimensions and scaling points
# -----------------------------------------------------------------------------
FS_IN = 32.0e6
FS_OUT = 256.0e6
SUB_SPACING = 125.0e3

USER_K = 256
USER_M = 128
USER_TAPS = 12
USER_COEFS = USER_K * USER_TAPS

FEED_K = 2048
FEED_HOP = 1024
FEED_TAPS = 12
FEED_PRODUCTS = FEED_TAPS * FEED_K // FEED_HOP
FEED_COEFS = FEED_K * FEED_TAPS

ELEM_PER_TILE = 16
NUM_SLOTS = 2304
NUM_TRAFFIC = 2048

ING_SHIFT = 12
PFB_A_SHIFT = 17
BFM_SHIFT = 15
SW_SHIFT = 18
PFB_S_SHIFT = 18

FFT_A_STAGES = 8
FFT_S_STAGES = 11


def use_reduced():
    """Switches the module to the reduced layout configuration (GDB_REDUCED)."""
    global SUB_SPACING, USER_K, USER_M, USER_TAPS, USER_COEFS, FEED_K, FEED_HOP
    global FEED_TAPS, FEED_PRODUCTS, FEED_COEFS, ELEM_PER_TILE, NUM_SLOTS
    global NUM_TRAFFIC, FFT_A_STAGES, FFT_S_STAGES
    USER_K, USER_TAPS = 64, 4
    FEED_K, FEED_TAPS = 512, 4
    ELEM_PER_TILE, NUM_SLOTS, NUM_TRAFFIC = 4, 576, 512
    USER_M = USER_K // 2
    USER_COEFS = USER_K * USER_TAPS
    FEED_HOP = FEED_K // 2
    FEED_PRODUCTS = FEED_TAPS * FEED_K // FEED_HOP
    FEED_COEFS = FEED_K * FEED_TAPS
    SUB_SPACING = FS_IN / USER_K
    FFT_A_STAGES, FFT_S_STAGES = 6, 9


def shift_count(scale, stages):
    """Total right shift of an FFT schedule register."""
    return bin(scale & ((1 << stages) - 1)).count("1")


def sub_freq(k):
    """Centre of user sub-channel k relative to the band centre (Hz)."""
    k = np.asarray(k)
    return np.where(k < USER_K // 2, k, k - USER_K) * SUB_SPACING


def bin_freq(b):
    """Centre of feeder bin b relative to the feeder band centre (Hz)."""
    b = np.asarray(b)
    return np.where(b < FEED_K // 2, b, b - FEED_K) * SUB_SPACING


# -----------------------------------------------------------------------------
# Ingress
# -----------------------------------------------------------------------------
def ingress(x, gain=16384 + 0j, delay=0):
    """y[n] = x[n - d] * g * 2^-12 along the last axis."""
    x = np.asarray(x, dtype=np.complex128)
    y = np.zeros_like(x)
    if delay:
        y[..., delay:] = x[..., :-delay]
    else:
        y[...] = x
    return y * (complex(gain) * 2.0 ** -ING_SHIFT)


# -----------------------------------------------------------------------------
# Analysis bank
# -----------------------------------------------------------------------------
def _analysis_index():
    # Window position w holds y[128 m + 127 - (3071 - w)], that is tap
    # i = 3071 - w, which feeds branch r = (127 - i) mod 256.
    i = USER_COEFS - 1 - np.arange(USER_COEFS)
    branch = (127 - i) % USER_K
    return i, branch


def analysis(y, h, scale_a, steps=None):
    """Sub-channel samples X[..., m, k] of the fixed-point datapath, sections 4.1 to 4.3.

    y is the ingress output with sample 0 at index 0. Returns steps x 256
    sub-channel samples per batch entry, after the circular-shift correction.
    """
    y = np.asarray(y, dtype=np.complex128)
    h = np.asarray(h, dtype=np.float64)
    if steps is None:
        steps = y.shape[-1] // USER_M
    need = steps * USER_M
    batch = y.shape[:-1]
    pad = np.zeros(batch + (USER_COEFS + need,), dtype=np.complex128)
    take = min(need, y.shape[-1])
    pad[..., USER_COEFS:USER_COEFS + take] = y[..., :take]

    # window of step m ends at sample 128 m + 127
    windows = np.lib.stride_tricks.sliding_window_view(pad, USER_COEFS, axis=-1)
    windows = windows[..., USER_M:USER_M + steps * USER_M:USER_M, :]

    tap, branch = _analysis_index()
    weights = h[tap]
    order = np.argsort(branch, kind="stable").reshape(USER_K, USER_TAPS)
    coef = weights[order]

    u = np.empty(batch + (steps, USER_K), dtype=np.complex128)
    for r in range(USER_K):
        u[..., r] = windows[..., order[r]] @ coef[r]
    u *= 2.0 ** -PFB_A_SHIFT

    a = np.fft.fft(u, axis=-1) * 2.0 ** -shift_count(scale_a, FFT_A_STAGES)
    parity = (np.arange(steps)[:, None] * np.arange(USER_K)[None, :]) & 1
    return np.where(parity == 1, -a, a)


def fine_delay(x_sub, fdelay):
    """Sub-channel samples turned by the fine delays, fixed-point datapath section 4.4.

    Sub-channel c of an element with fine delay d turns by
    exp(-j 2 pi c d / (256 K)), a delay of d / 256 samples at the sub-channel
    centre. x_sub has shape (elements, steps, K) or (steps, K), and fdelay is
    a scalar or one value per element.
    """
    x_sub = np.asarray(x_sub, dtype=np.complex128)
    d = np.asarray(fdelay, dtype=np.float64)
    k = np.arange(USER_K)
    c = np.where(k < USER_K // 2, k, k - USER_K)
    turn = np.exp(-2j * np.pi * np.multiply.outer(d, c) / (256.0 * USER_K))
    return x_sub * turn[..., None, :]


# -----------------------------------------------------------------------------
# Beamformer, cascade and switch
# -----------------------------------------------------------------------------
def beamform(x_sub, user_sub, weights):
    """Beamlets z[..., m, s] = sum over e of X_e[k_s] w[s, e] * 2^-15.

    x_sub has shape (elements, steps, 256), weights (slots, elements) complex
    integers. The sum over every element is the whole cascade without
    saturation.
    """
    x_sel = x_sub[:, :, np.asarray(user_sub)]
    z = np.einsum("ems,se->ms", x_sel, np.asarray(weights, dtype=np.complex128))
    return z * 2.0 ** -BFM_SHIFT


def switch(c, feeder_bin, gain):
    """Feeder bins V[..., m, b] with the switch gain and parity sign."""
    c = np.asarray(c, dtype=np.complex128)
    steps = c.shape[-2]
    v = c * (np.asarray(gain, dtype=np.float64) * 2.0 ** -SW_SHIFT)
    bins = np.zeros(c.shape[:-1] + (FEED_K,), dtype=np.complex128)
    bins[..., np.asarray(feeder_bin)] = v
    parity = (np.arange(steps)[:, None] * np.arange(FEED_K)[None, :]) & 1
    return np.where(parity == 1, -bins, bins)


# -----------------------------------------------------------------------------
# Synthesis bank
# -----------------------------------------------------------------------------
def synthesis(v_bins, g, scale_s, first_step=0):
    """Feeder samples f[..., 1024 m + n] of the fixed-point datapath, sections 8.1 and 8.2.

    v_bins holds every step from acquisition start. Output covers steps
    first_step onward, flattened to samples.
    """
    v_bins = np.asarray(v_bins, dtype=np.complex128)
    g = np.asarray(g, dtype=np.float64)
    steps = v_bins.shape[-2]
    batch = v_bins.shape[:-2]
    lo = max(0, first_step - (FEED_PRODUCTS - 1))
    z = np.fft.ifft(v_bins[..., lo:, :], axis=-1) * (
        FEED_K * 2.0 ** -shift_count(scale_s, FFT_S_STAGES))

    # zero transforms ahead of the acquisition
    lead = FEED_PRODUCTS - 1 - (first_step - lo)
    zp = np.concatenate(
        [np.zeros(batch + (lead, FEED_K), dtype=np.complex128), z], axis=-2)
    count = steps - first_step
    out = np.zeros(batch + (count, FEED_HOP), dtype=np.complex128)
    base = FEED_PRODUCTS - 1
    for j in range(FEED_PRODUCTS):
        half = (j % 2) * FEED_HOP
        coef = g[FEED_HOP * j:FEED_HOP * (j + 1)]
        out += coef * zp[..., base - j:base - j + count, half:half + FEED_HOP]
    out *= 2.0 ** -PFB_S_SHIFT
    return out.reshape(batch + (count * FEED_HOP,))


# -----------------------------------------------------------------------------
# Whole chain
# -----------------------------------------------------------------------------
def chain(x, h, g, scale_a, scale_s, slots, weights, steps, first_step=0,
          elem_gain=16384 + 0j, elem_delay=0, elem_fdelay=0):
    """Element input to feeder output for one cascade of tiles.

    x: raw element samples (elements, samples), complex, from sample 0.
    slots: list of (user_sub, feeder_bin, gain) for traffic slots.
    weights: (slots, elements) complex integers.
    elem_fdelay: fine delay of every element, a scalar or one per element.
    """
    y = ingress(x, elem_gain, elem_delay)
    x_sub = fine_delay(analysis(y, h, scale_a, steps), elem_fdelay)
    user_sub = [s[0] for s in slots]
    feeder_bin = [s[1] for s in slots]
    gain = [s[2] for s in slots]
    c = beamform(x_sub, user_sub, weights)
    v_bins = switch(c, feeder_bin, gain)
    return synthesis(v_bins, g, scale_s, first_step)


# -----------------------------------------------------------------------------
# Element stimulus
# -----------------------------------------------------------------------------
def delayed_tones(freqs, amps, phases, delays, samples):
    """Tones x_e[n] = sum over t of a_t exp(j (2 pi f_t (n - t_e) / FS_IN + phi_te)).

    freqs and amps hold one value per tone, phases is (tones, elements) in
    radians and delays holds t_e in samples, fractions included. A sum of
    tones is band-limited, so the delay is exact at every sample. Returns
    (elements, samples) complex values, unrounded.
    """
    freqs = np.asarray(freqs, dtype=np.float64)
    amps = np.asarray(amps, dtype=np.float64)
    phases = np.asarray(phases, dtype=np.float64)
    delays = np.asarray(delays, dtype=np.float64)
    n = np.arange(samples)
    x = np.zeros((delays.size, samples), dtype=np.complex128)
    for t in range(freqs.size):
        for e in range(delays.size):
            arg = 2.0 * np.pi * freqs[t] * (n - delays[e]) / FS_IN + phases[t, e]
            x[e] += amps[t] * np.exp(1j * arg)
    return x


def fine_delay_phase(freq, fdelay):
    """Phase of a tone at freq advanced by fdelay / 256 samples, which the fine
    delay fdelay realigns."""
    return 2.0 * np.pi * freq * (np.asarray(fdelay, dtype=np.float64) / 256.0) / FS_IN


# -----------------------------------------------------------------------------
# Coefficient files
# -----------------------------------------------------------------------------
def read_coefs(path, count):
    values = []
    with open(path) as handle:
        for line in handle:
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            values.append(int(text))
    if len(values) != count:
        raise ValueError(f"{path}: {len(values)} coefficients, expected {count}")
    return np.array(values, dtype=np.int64)


def write_coefs(path, values, script):
    with open(path, "w") as handle:
        handle.write(f"# generated by {script}, do not edit\n")
        for value in values:
            handle.write(f"{int(value)}\n")
