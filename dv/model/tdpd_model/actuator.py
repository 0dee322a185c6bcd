# =============================================================================
# actuator.py : bit-exact GMP actuator, output gain and float twin
# =============================================================================

from dataclasses import dataclass

import numpy as np

from . import powtab

SLOTS = 160
MAIN_SLOTS = 104
MAX_ORDER = 13
MAX_MEMORY = 7
MAX_CROSS = 4
MAX_CROSS_ORDER = 7
COEF_BITS = 18
COEF_FRAC = 15
COEF_ONE = 1 << COEF_FRAC
COEF_MIN = -(1 << (COEF_BITS - 1))
COEF_MAX = (1 << (COEF_BITS - 1)) - 1

GAIN_SHIFT = 16
GAIN_BITS = 24
OUTPUT_SHIFT = 20
SAMPLE_MIN = -(1 << 15)
SAMPLE_MAX = (1 << 15) - 1
UNITY_GAIN = 1 << 16
HISTORY = MAX_MEMORY + 1
LOOKAHEAD = MAX_CROSS


def order_shift(k):
    return k // 2


def main_slot(k, q):
    return MAX_ORDER * q + k


def lag_slot(k, m):
    return MAIN_SLOTS + MAX_CROSS_ORDER * (m - 1) + (k - 1)


def lead_slot(k, m):
    return MAIN_SLOTS + MAX_CROSS * MAX_CROSS_ORDER + MAX_CROSS_ORDER * (m - 1) + (k - 1)


@dataclass(frozen=True)
class ActConfig:
    order: int = 1
    memory: int = 0
    lag: int = 0
    lead: int = 0
    cross_order: int = 1

    def check(self):
        assert 1 <= self.order <= MAX_ORDER
        assert 0 <= self.memory <= MAX_MEMORY
        assert 0 <= self.lag <= MAX_CROSS
        assert 0 <= self.lead <= MAX_CROSS
        assert 1 <= self.cross_order <= MAX_CROSS_ORDER
        return self

    @property
    def cross_enabled(self):
        return self.order > 1

    @property
    def cross_used(self):
        """Cross order in force; a programmed value above P - 1 acts as P - 1."""
        return min(self.cross_order, self.order - 1)

    def enabled_slots(self):
        """Slots that contribute under this configuration."""
        slots = [main_slot(k, q) for q in range(self.memory + 1) for k in range(self.order)]
        if self.cross_enabled:
            slots += [lag_slot(k, m) for m in range(1, self.lag + 1)
                      for k in range(1, self.cross_used + 1)]
            slots += [lead_slot(k, m) for m in range(1, self.lead + 1)
                      for k in range(1, self.cross_used + 1)]
        return sorted(slots)


def identity_set():
    coef = np.zeros((SLOTS, 2), dtype=np.int64)
    coef[main_slot(0, 0), 0] = COEF_ONE
    return coef


def coef_values(coef):
    """Real value of every slot as complex128, from its 18-bit pair and order weight."""
    coef = np.asarray(coef, dtype=np.int64)
    value = coef[:, 0].astype(np.float64) + 1j * coef[:, 1].astype(np.float64)
    weight = np.zeros(SLOTS)
    for q in range(MAX_MEMORY + 1):
        for k in range(MAX_ORDER):
            weight[main_slot(k, q)] = 2.0 ** (order_shift(k) - COEF_FRAC)
    for m in range(1, MAX_CROSS + 1):
        for k in range(1, MAX_CROSS_ORDER + 1):
            weight[lag_slot(k, m)] = 2.0 ** (order_shift(k) - COEF_FRAC)
            weight[lead_slot(k, m)] = 2.0 ** (order_shift(k) - COEF_FRAC)
    return value * weight


def quantize_values(values):
    """Nearest 18-bit pairs for complex slot values, saturated."""
    unit = coef_values(np.stack([np.ones(SLOTS, np.int64), np.zeros(SLOTS, np.int64)], 1)).real
    scaled = np.asarray(values) / unit
    re = np.clip(np.round(scaled.real), COEF_MIN, COEF_MAX).astype(np.int64)
    im = np.clip(np.round(scaled.imag), COEF_MIN, COEF_MAX).astype(np.int64)
    return np.stack([re, im], 1)


def _round_shift(value, shift):
    return (value + (np.int64(1) << (shift - 1))) >> shift


def _saturate(value, bits):
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    return np.clip(value, low, high), (value < low) | (value > high)


def _shifted(row, offset):
    """row(n + offset) over a padded sample axis, zero outside."""
    out = np.zeros_like(row)
    if offset > 0:
        out[..., :-offset] = row[..., offset:]
    elif offset < 0:
        out[..., -offset:] = row[..., :offset]
    else:
        out[...] = row
    return out


@dataclass
class ActResult:
    samples: np.ndarray
    saturated: np.ndarray
    gains_saturated: np.ndarray


def actuate(x_re, x_im, coef, cfg):
    """Fixed-point actuator over a flat sample stream.

    x_re, x_im are int arrays of the actuator input u with zeros already in
    gaps. Samples before the first and after the last are taken as zero.
    Returns the saturated 16-bit output Y before the output gain.
    """
    cfg.check()
    coef = np.asarray(coef, dtype=np.int64)
    x_re = np.asarray(x_re, dtype=np.int64)
    x_im = np.asarray(x_im, dtype=np.int64)
    count = x_re.size
    pad_front = HISTORY
    pad_back = LOOKAHEAD
    xr = np.concatenate([np.zeros(pad_front, np.int64), x_re, np.zeros(pad_back, np.int64)])
    xi = np.concatenate([np.zeros(pad_front, np.int64), x_im, np.zeros(pad_back, np.int64)])
    rows = powtab.pow_rows(xr * xr + xi * xi, powtab.ACTUATOR_POW_BITS)

    # coefficient times 2^s_k, as exact integers of weight 2^-36
    scale = np.array([1 << order_shift(k) for k in range(MAX_ORDER)], dtype=np.int64)

    def gain_sum(slot_of, orders, offset):
        slots = np.array([slot_of(k) for k in orders], dtype=np.int64)
        weight = scale[list(orders)]
        c_re = coef[slots, 0] * weight
        c_im = coef[slots, 1] * weight
        basis = _shifted(rows[list(orders)], offset)
        return c_re @ basis, c_im @ basis

    main = []
    for q in range(cfg.memory + 1):
        main.append(gain_sum(lambda k, q=q: main_slot(k, q), range(cfg.order), -q))

    cross_re = np.zeros(xr.size, np.int64)
    cross_im = np.zeros(xr.size, np.int64)
    if cfg.cross_enabled:
        cross_orders = range(1, cfg.cross_used + 1)
        for m in range(1, cfg.lag + 1):
            g_re, g_im = gain_sum(lambda k, m=m: lag_slot(k, m), cross_orders, -m)
            cross_re += g_re
            cross_im += g_im
        for m in range(1, cfg.lead + 1):
            g_re, g_im = gain_sum(lambda k, m=m: lead_slot(k, m), cross_orders, m)
            cross_re += g_re
            cross_im += g_im

    # rounded gains of weight 2^-20
    gains = []
    gain_sat = np.zeros(xr.size, bool)
    for q, (g_re, g_im) in enumerate(main):
        if q == 0:
            g_re = g_re + cross_re
            g_im = g_im + cross_im
        r_re, s_re = _saturate(_round_shift(g_re, GAIN_SHIFT), GAIN_BITS)
        r_im, s_im = _saturate(_round_shift(g_im, GAIN_SHIFT), GAIN_BITS)
        gain_sat |= s_re | s_im
        gains.append((r_re, r_im))

    # output of weight 2^-35
    y_re = np.zeros(xr.size, np.int64)
    y_im = np.zeros(xr.size, np.int64)
    for q, (g_re, g_im) in enumerate(gains):
        u_re = _shifted(xr, -q)
        u_im = _shifted(xi, -q)
        y_re += u_re * g_re - u_im * g_im
        y_im += u_re * g_im + u_im * g_re

    out_re, sat_re = _saturate(_round_shift(y_re, OUTPUT_SHIFT), 16)
    out_im, sat_im = _saturate(_round_shift(y_im, OUTPUT_SHIFT), 16)
    body = slice(pad_front, pad_front + count)
    samples = out_re[body] + 1j * out_im[body]
    return ActResult(samples=samples.astype(np.complex128),
                     saturated=(sat_re | sat_im)[body],
                     gains_saturated=gain_sat[body])


def apply_gain(y, gain):
    """Output gain g (17-bit, 2^16 is unity) per sample, rounded half up and saturated."""
    gain = np.broadcast_to(np.asarray(gain, dtype=np.int64), np.shape(y))
    y_re = np.real(y).astype(np.int64)
    y_im = np.imag(y).astype(np.int64)
    out_re, _ = _saturate(_round_shift(y_re * gain, 16), 16)
    out_im, _ = _saturate(_round_shift(y_im * gain, 16), 16)
    return (out_re + 1j * out_im).astype(np.complex128)


def gmp_float(x, coef, cfg):
    """Float64 GMP with the same coefficients, x and y in full-scale units."""
    cfg.check()
    a = coef_values(coef)
    x = np.asarray(x, dtype=np.complex128)
    xp = np.concatenate([np.zeros(HISTORY, complex), x, np.zeros(LOOKAHEAD, complex)])
    mag = np.abs(xp)
    powers = np.stack([mag ** k for k in range(MAX_ORDER)])
    y = np.zeros(xp.size, complex)
    for q in range(cfg.memory + 1):
        basis = _shifted(xp * powers[:cfg.order], -q)
        y += a[[main_slot(k, q) for k in range(cfg.order)]] @ basis
    if cfg.cross_enabled:
        orders = list(range(1, cfg.cross_used + 1))
        cross = np.zeros(xp.size, complex)
        for m in range(1, cfg.lag + 1):
            cross += a[[lag_slot(k, m) for k in orders]] @ _shifted(powers[orders], -m)
        for m in range(1, cfg.lead + 1):
            cross += a[[lead_slot(k, m) for k in orders]] @ _shifted(powers[orders], m)
        y += xp * cross
    return y[HISTORY:HISTORY + x.size]


def actuate_reference(x, coef, cfg):
    """Slow per-sample actuator in Python integers, for checking actuate()."""
    cfg.check()
    x = [complex(v) for v in x]
    rows_cache = {}

    def sample(n):
        if 0 <= n < len(x):
            return int(x[n].real), int(x[n].imag)
        return 0, 0

    def rows(n):
        if n not in rows_cache:
            i, q = sample(n)
            rows_cache[n] = powtab.pow_rows_reference(i * i + q * q, powtab.ACTUATOR_POW_BITS)
        return rows_cache[n]

    def rnd(value, shift):
        return (value + (1 << (shift - 1))) // (1 << shift)

    def sat(value, bits):
        low = -(1 << (bits - 1))
        high = (1 << (bits - 1)) - 1
        return min(max(value, low), high), not low <= value <= high

    out = []
    flags = []
    for n in range(len(x)):
        gains = []
        for q in range(cfg.memory + 1):
            g_re = g_im = 0
            t = rows(n - q)
            for k in range(cfg.order):
                c = coef[main_slot(k, q)]
                g_re += int(c[0]) * t[k] * (1 << (k // 2))
                g_im += int(c[1]) * t[k] * (1 << (k // 2))
            if q == 0 and cfg.order > 1:
                for m in range(1, cfg.lag + 1):
                    t = rows(n - m)
                    for k in range(1, cfg.cross_used + 1):
                        c = coef[lag_slot(k, m)]
                        g_re += int(c[0]) * t[k] * (1 << (k // 2))
                        g_im += int(c[1]) * t[k] * (1 << (k // 2))
                for m in range(1, cfg.lead + 1):
                    t = rows(n + m)
                    for k in range(1, cfg.cross_used + 1):
                        c = coef[lead_slot(k, m)]
                        g_re += int(c[0]) * t[k] * (1 << (k // 2))
                        g_im += int(c[1]) * t[k] * (1 << (k // 2))
            gains.append((sat(rnd(g_re, GAIN_SHIFT), GAIN_BITS)[0],
                          sat(rnd(g_im, GAIN_SHIFT), GAIN_BITS)[0]))
        y_re = y_im = 0
        for q, (g_re, g_im) in enumerate(gains):
            u_re, u_im = sample(n - q)
            y_re += u_re * g_re - u_im * g_im
            y_im += u_re * g_im + u_im * g_re
        o_re, s_re = sat(rnd(y_re, 20), 16)
        o_im, s_im = sat(rnd(y_im, 20), 16)
        out.append(complex(o_re, o_im))
        flags.append(s_re or s_im)
    return np.array(out), np.array(flags)
