# =============================================================================
# powtab.py : interpolated |x|^k power table
# =============================================================================

import math

import numpy as np

ORDERS = 13
TABLE_ADDR_BITS = 8
FRACTION_BITS = 10
TABLE_BITS = 24

# row fraction bits of each user, the engines by default
ACTUATOR_POW_BITS = 21
ENGINE_POW_BITS   = 17
POW_BITS          = ENGINE_POW_BITS
POW_ONE = 1 << POW_BITS
FULL_SCALE_MAGSQ = 1 << 30


def _table_entry(j, k):
    # round half up of 2^F (j / 2^A)^(k/2) in exact integers:
    # floor(X + 1/2) = floor((floor(2X) + 1) / 2) and floor(2X) = isqrt(floor(4X^2))
    numerator = (j ** k) << (2 * TABLE_BITS + 2)
    twice = math.isqrt(numerator >> (TABLE_ADDR_BITS * k))
    return (twice + 1) >> 1


def build_table():
    low = 1 << (TABLE_ADDR_BITS - 2)
    high = 1 << TABLE_ADDR_BITS
    table = np.zeros((ORDERS, high + 1), dtype=np.int64)
    for k in range(1, ORDERS):
        for j in range(low, high + 1):
            table[k, j] = _table_entry(j, k)
    return table


TABLE = build_table()


def pow_rows(s, bits=POW_BITS):
    """T_k for k = 0..12 with the given fraction bits; returns int64 [13, len(s)]."""
    s = np.asarray(s, dtype=np.int64).ravel()
    one = 1 << bits
    rows = np.zeros((ORDERS, s.size), dtype=np.int64)
    rows[0, :] = one

    zero = s == 0
    over = s >= FULL_SCALE_MAGSQ
    normal = ~(zero | over)

    # normalize by pairs of leading zeros
    sn = s[normal]
    _, exponent = np.frexp(sn.astype(np.float64))
    msb = exponent.astype(np.int64) - 1
    e = (29 - msb) >> 1
    n = sn << (2 * e)

    j = n >> (30 - TABLE_ADDR_BITS)
    r = (n >> (30 - TABLE_ADDR_BITS - FRACTION_BITS)) & ((1 << FRACTION_BITS) - 1)

    for k in range(1, ORDERS):
        v0 = TABLE[k, j]
        v1 = TABLE[k, j + 1]
        w = v0 + (((v1 - v0) * r) >> FRACTION_BITS)
        h = e * k + TABLE_BITS - bits
        row = np.zeros(s.size, dtype=np.int64)
        # shifts past 62 leave zero, as W is below 2^24
        h_clip = np.minimum(h, 62)
        row_normal = (w + (np.int64(1) << (h_clip - 1))) >> h_clip
        row_normal = np.where(h > 62, 0, row_normal)
        row[normal] = row_normal
        row[over] = one
        rows[k] = row
    return rows


def pow_rows_reference(s, bits=POW_BITS):
    """Scalar T_k list for one squared magnitude, step by step in Python integers."""
    one = 1 << bits
    rows = [one] + [0] * (ORDERS - 1)
    if s == 0:
        return rows
    if s >= FULL_SCALE_MAGSQ:
        return [one] * ORDERS
    msb = s.bit_length() - 1
    e = (29 - msb) >> 1
    n = s << (2 * e)
    assert (1 << 28) <= n < (1 << 30)
    j = n >> (30 - TABLE_ADDR_BITS)
    r = (n >> (30 - TABLE_ADDR_BITS - FRACTION_BITS)) % (1 << FRACTION_BITS)
    for k in range(1, ORDERS):
        v0 = _table_entry(j, k)
        v1 = _table_entry(j + 1, k)
        w = v0 + ((v1 - v0) * r) // (1 << FRACTION_BITS)
        h = e * k + TABLE_BITS - bits
        rows[k] = (w + (1 << (h - 1))) // (1 << h)
    return rows
