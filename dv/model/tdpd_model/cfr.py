# =============================================================================
# cfr.py : CFR front, over-threshold counters and hard clip
# =============================================================================

import math
from dataclasses import dataclass

import numpy as np

CFR_DELAY = 72
HALFBAND = (19989, -4676, 1294, -223)
HALFBAND_SHIFT = 15
COUNTER_MAX = (1 << 32) - 1
LEVEL_MAX = 32767

RSQRT_INPUT_BITS = 32
RSQRT_ADDR_BITS = 9
RSQRT_FRACTION_BITS = 8
RSQRT_TABLE_BITS = 16


@dataclass(frozen=True)
class CfrConfig:
    stage_enable: tuple = (False, False)
    stage_threshold: tuple = (0x7FFF, 0x7FFF)
    clip_enable: bool = False
    clip_level: int = 0x7FFF


def _rsqrt_entry(j):
    # round half up of 2^F sqrt(2^A / j), as floor((floor(2X) + 1) / 2)
    twice = math.isqrt((1 << (2 * RSQRT_TABLE_BITS + 2 + RSQRT_ADDR_BITS)) // j)
    return (twice + 1) >> 1


RSQRT_TABLE = np.array([_rsqrt_entry(j) if j >= (1 << (RSQRT_ADDR_BITS - 2)) else 0
                        for j in range((1 << RSQRT_ADDR_BITS) + 1)], dtype=np.int64)


def rsqrt(s):
    """Root value W and shift e of the reciprocal square root of s > 0 (32-bit input)."""
    s = np.asarray(s, dtype=np.int64)
    assert np.all(s > 0)
    width = RSQRT_INPUT_BITS
    _, exponent = np.frexp(s.astype(np.float64))
    msb = exponent.astype(np.int64) - 1
    e = (width - 1 - msb) >> 1
    n = s << (2 * e)
    j = n >> (width - RSQRT_ADDR_BITS)
    r = (n >> (width - RSQRT_ADDR_BITS - RSQRT_FRACTION_BITS)) & ((1 << RSQRT_FRACTION_BITS) - 1)
    v0 = RSQRT_TABLE[j]
    v1 = RSQRT_TABLE[j + 1]
    # the slope is negative and the spec floors toward minus infinity
    w = v0 + (((v1 - v0) * r) >> RSQRT_FRACTION_BITS)
    return w, e


def hard_clip(x, level):
    """Clip flat complex int samples to magnitude `level`; returns samples and clipped flags."""
    level = min(int(level), LEVEL_MAX)
    re = np.real(x).astype(np.int64)
    im = np.imag(x).astype(np.int64)
    s = re * re + im * im
    clipped = s > level * level
    out_re = re.copy()
    out_im = im.copy()
    if np.any(clipped):
        w, e = rsqrt(s[clipped])
        for part, out in ((re, out_re), (im, out_im)):
            p = (part[clipped] * level) << e
            y = (p * w + (np.int64(1) << 31)) >> 32
            out[clipped] = np.clip(y, -32768, 32767)
    return out_re + 1j * out_im, clipped


def interpolate(x):
    """Twice-rate half-band sequence z of flat complex int samples (zeros outside)."""
    re = np.real(x).astype(np.int64)
    im = np.imag(x).astype(np.int64)
    count = re.size
    taps = len(HALFBAND)
    z_re = np.zeros(2 * count, np.int64)
    z_im = np.zeros(2 * count, np.int64)
    z_re[0::2] = re
    z_im[0::2] = im
    pad = taps
    for src, dst in ((re, z_re), (im, z_im)):
        padded = np.concatenate([np.zeros(pad, np.int64), src, np.zeros(pad, np.int64)])
        acc = np.zeros(count, np.int64)
        for k, h in enumerate(HALFBAND):
            acc += h * (padded[pad - k:pad - k + count] + padded[pad + 1 + k:pad + 1 + k + count])
        dst[1::2] = (acc + (1 << (HALFBAND_SHIFT - 1))) >> HALFBAND_SHIFT
    return z_re, z_im


def over_threshold(x, valid, threshold, lanes=4):
    """Interpolated samples over the threshold, per beat (0 to 8), for every beat."""
    z_re, z_im = interpolate(x)
    p = z_re * z_re + z_im * z_im
    over = (p > int(threshold) ** 2).reshape(-1, 2 * lanes)
    return over.sum(axis=1)


@dataclass
class CfrResult:
    u: np.ndarray
    clipped: np.ndarray
    over: tuple


def cfr_front(x, valid, cfg, lanes=4):
    """Actuator input u and per-beat counts from the gap-zeroed samples x.

    Peak cancellation is not built, so each stage passes its input and only
    counts. The counts are per beat and already restricted to valid beats and
    enabled sections.
    """
    x = np.asarray(x, dtype=np.complex128)
    valid = np.asarray(valid, bool)
    over = []
    for stage in range(2):
        counts = over_threshold(x, valid, cfg.stage_threshold[stage], lanes)
        over.append(np.where(valid & cfg.stage_enable[stage], counts, 0))
    if cfg.clip_enable:
        u, clipped = hard_clip(x, cfg.clip_level)
        clipped = clipped.reshape(-1, lanes) & valid[:, None]
    else:
        u = x
        clipped = np.zeros((valid.size, lanes), bool)
    return CfrResult(u=u, clipped=clipped, over=tuple(over))
