# =============================================================================
# act_model.py : bit-exact actuator model for the unit test
# =============================================================================
"""Actuator arithmetic and cycle timing, written from the specification."""

import math

import numpy as np

LANES = 4
ORDERS = 13
MEMORY = 8
CROSS_ORDERS = 7
CROSS_DEPTH = 4
SLOTS = 160

INDEX_BITS = 8
FRACTION_BITS = 10
SCALE_BITS = 24
POW_FRACTION = 21

# gains of weight 2^-(15 + POW_FRACTION) are rounded to weight 2^-20
GAIN_SHIFT = POW_FRACTION - 5

UNITY = 1 << 16
OUT_SHIFT = 20

# exact Y values this close to a rounding tie (weight 2^-35) are counted
TIE_REACH = 8

# cycle timing of the unit
LATENCY = 22
COEF_SAMPLE = 8
STRUCTURE_SAMPLE = 7
GAIN_SAMPLE = 19
SAT_COUNT = 20
TAG_DELAY = 14


def main_slot(k, q):
    return 13 * q + k


def lag_slot(k, m):
    return 104 + 7 * (m - 1) + (k - 1)


def lead_slot(k, m):
    return 132 + 7 * (m - 1) + (k - 1)


def order_shift(k):
    return k // 2


def _table():
    first = 1 << (INDEX_BITS - 2)
    last = 1 << INDEX_BITS
    table = np.zeros((ORDERS, last + 1), dtype=np.int64)
    for k in range(1, ORDERS):
        for j in range(first, last + 1):
            radicand = (1 << (2 * SCALE_BITS + 2)) * j**k >> (INDEX_BITS * k)
            table[k, j] = (math.isqrt(radicand) + 1) // 2
    return table


TABLE = _table()


def pow_rows(i, q):
    """T_0..T_12 of each sample, shape (..., 13)."""
    i = np.asarray(i, dtype=np.int64)
    q = np.asarray(q, dtype=np.int64)
    s = i * i + q * q
    shape = s.shape
    s = s.reshape(-1)
    rows = np.zeros((s.size, ORDERS), dtype=np.int64)
    rows[:, 0] = 1 << POW_FRACTION
    big = s >= (1 << 30)
    zero = s == 0
    normal = ~(big | zero)
    sn = s[normal]
    msb = np.array([int(v).bit_length() - 1 for v in sn], dtype=np.int64)
    e = (29 - msb) >> 1
    n = sn << (2 * e)
    j = n >> (30 - INDEX_BITS)
    r = (n >> (30 - INDEX_BITS - FRACTION_BITS)) & ((1 << FRACTION_BITS) - 1)
    for k in range(1, ORDERS):
        v0 = TABLE[k, j]
        v1 = TABLE[k, j + 1]
        w = v0 + (((v1 - v0) * r) >> FRACTION_BITS)
        h = e * k + SCALE_BITS - POW_FRACTION
        t = np.where(h < 40, (w + (np.int64(1) << np.minimum(h - 1, 39))) >> np.minimum(h, 39), 0)
        t = np.where(h >= 40, 0, t)
        rows[normal, k] = t
        rows[big, k] = 1 << POW_FRACTION
    return rows.reshape(shape + (ORDERS,))


def round_shift(value, shift):
    return (value + (np.int64(1) << (shift - 1))) >> shift


def saturate(value, width):
    top = (1 << (width - 1)) - 1
    return np.clip(value, -top - 1, top)


def slot_mask(cfg):
    """Enabled slots for a configuration dict."""
    order = cfg["order"]
    mask = np.zeros(SLOTS, dtype=bool)
    for q in range(MEMORY):
        for k in range(ORDERS):
            mask[main_slot(k, q)] = k < order and q <= cfg["memory"]
    for m in range(1, CROSS_DEPTH + 1):
        for k in range(1, CROSS_ORDERS + 1):
            cross = k <= cfg["cross_order"] and k < order
            mask[lag_slot(k, m)] = cross and m <= cfg["lag"]
            mask[lead_slot(k, m)] = cross and m <= cfg["lead"]
    return mask


def tap_gain(rows, n, q, coef):
    """Exact G_q of sample n, weight 2^-(15 + POW_FRACTION), as Python ints."""
    g_re = 0
    g_im = 0
    for k in range(ORDERS):
        t = int(rows[n - q, k]) << order_shift(k)
        g_re += int(coef[main_slot(k, q), 0]) * t
        g_im += int(coef[main_slot(k, q), 1]) * t
    return g_re, g_im


def cross_gain(rows, n, coef):
    """Exact C of sample n, weight 2^-(15 + POW_FRACTION), as Python ints."""
    c_re = 0
    c_im = 0
    for m in range(1, CROSS_DEPTH + 1):
        for k in range(1, CROSS_ORDERS + 1):
            t_lag = int(rows[n - m, k]) << order_shift(k)
            t_lead = int(rows[n + m, k]) << order_shift(k)
            c_re += int(coef[lag_slot(k, m), 0]) * t_lag + int(coef[lead_slot(k, m), 0]) * t_lead
            c_im += int(coef[lag_slot(k, m), 1]) * t_lag + int(coef[lead_slot(k, m), 1]) * t_lead
    return c_re, c_im


def quantize_gain(g):
    """Half up to a multiple of 2^GAIN_SHIFT, saturated to 24 bits (weight 2^-20)."""
    return int(saturate(round_shift(np.int64(g), GAIN_SHIFT), 24))


def gmp_exact(x, rows, n, coef):
    """Exact Y of sample n before output rounding, weight 2^-35.

    x is an int array of (re, im) pairs, rows the power rows, coef a (160, 2)
    int64 array already masked.
    """
    y_re = 0
    y_im = 0
    for q in range(MEMORY):
        g_re, g_im = tap_gain(rows, n, q, coef)
        if q == 0:
            c_re, c_im = cross_gain(rows, n, coef)
            g_re += c_re
            g_im += c_im
        g_re = quantize_gain(g_re)
        g_im = quantize_gain(g_im)
        x_re, x_im = int(x[n - q, 0]), int(x[n - q, 1])
        y_re += x_re * g_re - x_im * g_im
        y_im += x_re * g_im + x_im * g_re
    return y_re, y_im


def round_output(y):
    """Half up to weight 2^-15, then saturated to 16 bits, and the flag."""
    rounded = (y + (1 << (OUT_SHIFT - 1))) >> OUT_SHIFT
    return int(saturate(rounded, 16)), not -32768 <= rounded <= 32767


def tie_distance(y):
    """Signed distance of an exact Y from the nearest rounding tie, weight 2^-35."""
    return (y % (1 << OUT_SHIFT)) - (1 << (OUT_SHIFT - 1))


def near_tie(y):
    return abs(tie_distance(y)) <= TIE_REACH


def gmp_sample(x, rows, n, coef):
    """Y of sample n before the output gain, its saturation flag, and whether
    either part lies within TIE_REACH of a rounding tie."""
    y_re, y_im = gmp_exact(x, rows, n, coef)
    out_re, sat_re = round_output(y_re)
    out_im, sat_im = round_output(y_im)
    return out_re, out_im, sat_re or sat_im, near_tie(y_re) or near_tie(y_im)


def gain_step(gain, target, step):
    if gain > target:
        return max(gain - step, target)
    if gain < target:
        return min(gain + step, target)
    return gain


def apply_gain(y, gain):
    return int(saturate((y * gain + (1 << 15)) >> 16, 16))


class Stimulus:
    """Per-cycle inputs of the unit, indexed by rising edge."""

    def __init__(self, cycles):
        self.valid = np.zeros(cycles, dtype=bool)
        self.data = np.zeros((cycles, LANES, 2), dtype=np.int64)
        self.bank = np.zeros(cycles, dtype=np.int64)
        self.tag = np.zeros(cycles, dtype=np.int64)
        self.cfg = [None] * cycles
        self.ramp_down = np.zeros(cycles, dtype=bool)
        self.ramp_up = np.zeros(cycles, dtype=bool)


def run(stim, banks):
    """Expected values of the unit, all indexed by rising edge.

    Returns a dict with out_valid, out_data, out_tag (the tag at the output
    stage), gain and falling (the ramp state present at each edge, one more
    entry than edges), saturated (saturated samples of each input group) and
    ties (samples of valid groups with a part near a rounding tie).

    A group sampled at edge t takes its set at edge t + COEF_SAMPLE and its
    structure at edge t + STRUCTURE_SAMPLE.
    """
    cycles = stim.valid.size
    flat = np.where(stim.valid[:, None, None], stim.data, 0).reshape(-1, 2)
    pad = np.zeros((8, 2), dtype=np.int64)
    x = np.concatenate([pad, flat, pad])
    rows = pow_rows(x[:, 0], x[:, 1])
    base = 8

    gain = np.zeros(cycles + 1, dtype=np.int64)
    falling = np.zeros(cycles + 1, dtype=bool)
    gain[0] = UNITY
    for c in range(cycles):
        cfg = stim.cfg[c]
        falling[c + 1] = falling[c]
        if stim.ramp_down[c]:
            falling[c + 1] = True
        elif stim.ramp_up[c]:
            falling[c + 1] = False
        floor = min(cfg["gain_floor"], UNITY)
        target = floor if falling[c + 1] else UNITY
        gain[c + 1] = gain_step(gain[c], target, cfg["gain_step"])

    out_valid = np.zeros(cycles, dtype=bool)
    out_data = np.zeros((cycles, LANES, 2), dtype=np.int64)
    out_tag = np.zeros(cycles, dtype=np.int64)
    saturated = np.zeros(cycles, dtype=np.int64)
    for edge in range(TAG_DELAY, cycles):
        out_tag[edge] = stim.tag[edge - TAG_DELAY]
    ties = 0
    masks = {}
    # a group counts its saturations at GAIN_SAMPLE, before it leaves
    for t in range(cycles - GAIN_SAMPLE):
        if not stim.valid[t]:
            continue
        edge = t + COEF_SAMPLE
        cfg = stim.cfg[t + STRUCTURE_SAMPLE]
        key = (stim.bank[edge], tuple(sorted(cfg.items())))
        if key not in masks:
            coef = banks[stim.bank[edge]].copy()
            coef[~slot_mask(cfg)] = 0
            masks[key] = coef
        coef = masks[key]
        g = int(gain[t + GAIN_SAMPLE])
        leaves = t + LATENCY < cycles
        if leaves:
            out_valid[t + LATENCY] = True
        for lane in range(LANES):
            n = base + LANES * t + lane
            y_re, y_im, sat, tie = gmp_sample(x, rows, n, coef)
            saturated[t] += sat
            ties += tie
            if leaves:
                out_data[t + LATENCY, lane] = (apply_gain(y_re, g), apply_gain(y_im, g))
    return {"out_valid": out_valid, "out_data": out_data, "out_tag": out_tag,
            "gain": gain, "falling": falling, "saturated": saturated, "ties": ties}
