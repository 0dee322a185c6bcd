# =============================================================================
# stat_model.py : bit-exact arithmetic of the statistics unit
# =============================================================================
"""Fixed-point functions of the Statistics section: window, FFT, bin results,
carrier sums, histogram level and bin, meter mean."""

import math

import numpy as np

POINTS = 256
SPAN_BITS = 8
MASK32 = (1 << 32) - 1


def _rounded(value):
    return math.floor(value + 0.5)


def window_table():
    table = []
    for n in range(POINTS):
        angle = 2.0 * math.pi * n / POINTS
        w = (0.35875 - 0.48829 * math.cos(angle) + 0.14128 * math.cos(2.0 * angle) -
             0.01168 * math.cos(3.0 * angle))
        table.append(min(65535, _rounded(65536.0 * w)))
    return np.array(table, dtype=np.int64)


def twiddle_table():
    t = np.arange(POINTS // 2)
    cos = np.array([_rounded(65536.0 * math.cos(2.0 * math.pi * k / POINTS)) for k in t])
    sin = np.array([_rounded(65536.0 * math.sin(2.0 * math.pi * k / POINTS)) for k in t])
    return cos.astype(np.int64), sin.astype(np.int64)


WINDOW = window_table()
TWIDDLE_COS, TWIDDLE_SIN = twiddle_table()


def level_thresholds():
    out = []
    for i in range(1, 32):
        target = 2 ** (15 * 32 + i)
        m = math.floor(2 ** 15 * (2 ** (i / 32) - 1)) - 2
        while (2 ** 15 + m) ** 32 < target:
            m += 1
        out.append(m)
    return out


LEVELS = level_thresholds()


def bit_reverse(k, bits=SPAN_BITS):
    r = 0
    for _ in range(bits):
        r = (r << 1) | (k & 1)
        k >>= 1
    return r


BIT_REVERSE = np.array([bit_reverse(k) for k in range(POINTS)])


# -----------------------------------------------------------------------------
# Spectrum
# -----------------------------------------------------------------------------
def fft_fixed(i_samples, q_samples):
    """Windowed fixed-point DIF FFT of 256 samples; returns (re, im) by bin."""
    i_samples = np.asarray(i_samples, dtype=np.int64)
    q_samples = np.asarray(q_samples, dtype=np.int64)
    re = (i_samples * WINDOW + (1 << 13)) >> 14
    im = (q_samples * WINDOW + (1 << 13)) >> 14
    index = np.arange(POINTS)
    for stage in range(SPAN_BITS):
        span = POINTS >> (stage + 1)
        low = index[(index & span) == 0]
        high = low + span
        t = (low % span) << stage
        c = TWIDDLE_COS[t]
        s = TWIDDLE_SIN[t]
        a_re, a_im, b_re, b_im = re[low], im[low], re[high], im[high]
        new_re = re.copy()
        new_im = im.copy()
        new_re[low] = (a_re + b_re + 1) >> 1
        new_im[low] = (a_im + b_im + 1) >> 1
        d_re = a_re - b_re
        d_im = a_im - b_im
        new_re[high] = (d_re * c + d_im * s + (1 << 16)) >> 17
        new_im[high] = (d_im * c - d_re * s + (1 << 16)) >> 17
        re, im = new_re, new_im
        assert np.all(np.abs(re) < (1 << 18)) and np.all(np.abs(im) < (1 << 18))
    return re[BIT_REVERSE], im[BIT_REVERSE]


def bin_power(i_samples, q_samples):
    re, im = fft_fixed(i_samples, q_samples)
    return [int(r) * int(r) + int(m) * int(m) for r, m in zip(re, im)]


def bin_results(power_sums, averages_log2):
    return [min(s >> averages_log2, MASK32) for s in power_sums]


def in_range(k, first, last):
    return ((k - first) % POINTS) <= ((last - first) % POINTS)


def carrier_sums(results, carriers, bins):
    """bins: the four 16-bit STAT_CARRIER_BINc values."""
    powers = [0, 0, 0, 0]
    oob = 0
    for k, value in enumerate(results):
        held = False
        for c in range(min(carriers, 4)):
            first = bins[c] & 0xFF
            last = (bins[c] >> 8) & 0xFF
            if in_range(k, first, last):
                powers[c] += value
                held = True
        if not held:
            oob += value
    return powers, oob


# -----------------------------------------------------------------------------
# Histogram
# -----------------------------------------------------------------------------
def level(u):
    assert u > 0
    e = u.bit_length() - 1
    if e >= 15:
        m = (u >> (e - 15)) & 0x7FFF
    else:
        m = (u << (15 - e)) & 0x7FFF
    return 32 * e + sum(1 for k in LEVELS if m >= k)


def hist_bin(power, reference):
    if power == 0:
        return 0
    d = level(power) - level(reference)
    if d < 0:
        return 0
    return min(d + 1, 255)


# -----------------------------------------------------------------------------
# Meter
# -----------------------------------------------------------------------------
def effective_log2(k):
    return max(k, 2)
