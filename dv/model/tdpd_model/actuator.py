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

    def check_fields(self):
        """Any value the unit's structure fields can carry (4, 3, 3, 3 and 3 bits)."""
        assert 0 <= self.order < 16
        assert 0 <= self.memory <= MAX_MEMORY
        assert 0 <= self.lag < 8 and 0 <= self.lead < 8
        assert 0 <= self.cross_order < 8
        return self

    # The register file refuses values outside the ranges, but the unit takes
    # every field value by the slot rule: k < P, q <= M, m <= L and k <= K_x.
    @property
    def order_used(self):
        return min(self.order, MAX_ORDER)

    @property
    def lag_used(self):
        return min(self.lag, MAX_CROSS)

    @property
    def lead_used(self):
        return min(self.lead, MAX_CROSS)

    @property
    def cross_enabled(self):
        return self.order > 1

    @property
    def cross_used(self):
        """Cross order in force; a programmed value above P - 1 acts as P - 1."""
        return max(0, min(self.cross_order, self.order - 1, MAX_CROSS_ORDER))

    def enabled_slots(self):
        """Slots that contribute under this configuration."""
        slots = [main_slot(k, q) for q in range(self.memory + 1) for k in range(self.order_used)]
        if self.cross_enabled:
            slots += [lag_slot(k, m) for m in range(1, self.lag_used + 1)
                      for k in range(1, self.cross_used + 1)]
            slots += [lead_slot(k, m) for m in range(1, self.lead_used + 1)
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


def exact_gains(x_re, x_im, coef, cfg):
    """G_0 + C and G_1 to G_M of every sample, exact integers of weight 2^-36.

    x_re, x_im are int arrays of the actuator input u with zeros already in
    gaps. Samples before the first and after the last are taken as zero.
    Returns a list of (re, im) arrays, one per tap q, over the padded axis.
    """
    cfg.check_fields()
    coef = np.asarray(coef, dtype=np.int64)
    xr, xi = _padded(x_re, x_im)
    rows = powtab.pow_rows(xr * xr + xi * xi, powtab.ACTUATOR_POW_BITS)

    # coefficient times 2^s_k
    scale = np.array([1 << order_shift(k) for k in range(MAX_ORDER)], dtype=np.int64)

    def gain_sum(slot_of, orders, offset):
        orders = list(orders)
        if not orders:
            return np.zeros(xr.size, np.int64), np.zeros(xr.size, np.int64)
        slots = np.array([slot_of(k) for k in orders], dtype=np.int64)
        weight = scale[orders]
        c_re = coef[slots, 0] * weight
        c_im = coef[slots, 1] * weight
        basis = _shifted(rows[orders], offset)
        return c_re @ basis, c_im @ basis

    gains = []
    for q in range(cfg.memory + 1):
        gains.append(gain_sum(lambda k, q=q: main_slot(k, q), range(cfg.order_used), -q))

    if cfg.cross_enabled:
        cross_orders = range(1, cfg.cross_used + 1)
        g_re, g_im = gains[0]
        for m in range(1, cfg.lag_used + 1):
            c_re, c_im = gain_sum(lambda k, m=m: lag_slot(k, m), cross_orders, -m)
            g_re = g_re + c_re
            g_im = g_im + c_im
        for m in range(1, cfg.lead_used + 1):
            c_re, c_im = gain_sum(lambda k, m=m: lead_slot(k, m), cross_orders, m)
            g_re = g_re + c_re
            g_im = g_im + c_im
        gains[0] = (g_re, g_im)
    return gains


def _padded(x_re, x_im):
    x_re = np.asarray(x_re, dtype=np.int64)
    x_im = np.asarray(x_im, dtype=np.int64)
    xr = np.concatenate([np.zeros(HISTORY, np.int64), x_re, np.zeros(LOOKAHEAD, np.int64)])
    xi = np.concatenate([np.zeros(HISTORY, np.int64), x_im, np.zeros(LOOKAHEAD, np.int64)])
    return xr, xi


def round_gain(g):
    """Half up to weight 2^-20 and saturated to 24 bits, with the saturation flag."""
    return _saturate(_round_shift(np.asarray(g, dtype=np.int64), GAIN_SHIFT), GAIN_BITS)


def round_output(y):
    """Half up to weight 2^-15 and saturated to 16 bits, with the saturation flag."""
    return _saturate(_round_shift(np.asarray(y, dtype=np.int64), OUTPUT_SHIFT), 16)


def exact_output(x_re, x_im, coef, cfg):
    """Y of every sample before its output rounding, exact (weight 2^-35).

    Returns y_re, y_im and the flag of a saturated gain, over the samples of x.
    """
    xr, xi = _padded(x_re, x_im)
    gains_saturated = np.zeros(xr.size, bool)
    y_re = np.zeros(xr.size, np.int64)
    y_im = np.zeros(xr.size, np.int64)
    for q, (g_re, g_im) in enumerate(exact_gains(x_re, x_im, coef, cfg)):
        r_re, s_re = round_gain(g_re)
        r_im, s_im = round_gain(g_im)
        gains_saturated |= s_re | s_im
        u_re = _shifted(xr, -q)
        u_im = _shifted(xi, -q)
        y_re += u_re * r_re - u_im * r_im
        y_im += u_re * r_im + u_im * r_re
    body = slice(HISTORY, HISTORY + np.size(x_re))
    return y_re[body], y_im[body], gains_saturated[body]


def actuate(x_re, x_im, coef, cfg):
    """Fixed-point actuator over a flat sample stream.

    x_re, x_im are int arrays of the actuator input u with zeros already in
    gaps. Samples before the first and after the last are taken as zero.
    Returns the saturated 16-bit output Y before the output gain.
    """
    y_re, y_im, gains_saturated = exact_output(x_re, x_im, coef, cfg)
    out_re, sat_re = round_output(y_re)
    out_im, sat_im = round_output(y_im)
    samples = out_re + 1j * out_im
    return ActResult(samples=samples.astype(np.complex128),
                     saturated=sat_re | sat_im,
                     gains_saturated=gains_saturated)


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


# -----------------------------------------------------------------------------
# Unit timing
# -----------------------------------------------------------------------------
# Edges counted after the edge at which a group is sampled at the unit input.
LANES = 4
LATENCY = 22
STRUCTURE_EDGE = 7
SET_EDGE = 8
COUNT_EDGE = 19
GAIN_EDGE = 19
OUT_TAG_AGE = LATENCY - SET_EDGE

STRUCTURE_FIELDS = ("order", "memory", "lag", "lead", "cross_order")

# exact Y values this close to a rounding tie (weight 2^-35) count as near ties
TIE_REACH = 8


def tie_distance(y):
    """Signed distance of an exact Y from the nearest rounding tie, weight 2^-35."""
    return (np.asarray(y, dtype=np.int64) % (1 << OUTPUT_SHIFT)) - (1 << (OUTPUT_SHIFT - 1))


def near_tie(y):
    return np.abs(tie_distance(y)) <= TIE_REACH


def gain_step(gain, target, step):
    """The gain one edge later, moved toward target by step or the rest."""
    if gain > target:
        return max(gain - step, target)
    if gain < target:
        return min(gain + step, target)
    return gain


class UnitStimulus:
    """Inputs of the unit at every rising edge.

    cfg holds one dict per edge with the structure fields, gain_floor and
    gain_step, bank the index of the set presented by the bank unit.
    """

    def __init__(self, cycles):
        self.valid = np.zeros(cycles, dtype=bool)
        self.data = np.zeros((cycles, LANES, 2), dtype=np.int64)
        self.bank = np.zeros(cycles, dtype=np.int64)
        self.tag = np.zeros(cycles, dtype=np.int64)
        self.cfg = [None] * cycles
        self.ramp_down = np.zeros(cycles, dtype=bool)
        self.ramp_up = np.zeros(cycles, dtype=bool)


def unit_gain(stim):
    """Gain g and ramp direction present at every edge, one entry more than edges."""
    cycles = stim.valid.size
    gain = np.zeros(cycles + 1, dtype=np.int64)
    falling = np.zeros(cycles + 1, dtype=bool)
    gain[0] = UNITY_GAIN
    for c in range(cycles):
        falling[c + 1] = falling[c]
        if stim.ramp_down[c]:
            falling[c + 1] = True
        elif stim.ramp_up[c]:
            falling[c + 1] = False
        floor = min(stim.cfg[c]["gain_floor"], UNITY_GAIN)
        target = floor if falling[c + 1] else UNITY_GAIN
        gain[c + 1] = gain_step(int(gain[c]), target, stim.cfg[c]["gain_step"])
    return gain, falling


def unit_run(stim, sets):
    """The unit from reset through stim, with sets the coefficient sets by index.

    Returns a dict indexed by rising edge: out_valid, out_data and out_tag at
    the output, gain and falling (unit_gain), saturated (saturated samples of
    the group sampled at each edge) and ties (samples of valid groups with a
    part within TIE_REACH of a rounding tie).
    """
    cycles = stim.valid.size
    flat = np.where(stim.valid[:, None, None], stim.data, 0).reshape(-1, 2)
    gain, falling = unit_gain(stim)

    # the groups of each set and structure, formed over the whole stream
    groups = {}
    for t in range(cycles - GAIN_EDGE):
        if stim.valid[t]:
            cfg = stim.cfg[t + STRUCTURE_EDGE]
            key = (int(stim.bank[t + SET_EDGE]), tuple(int(cfg[f]) for f in STRUCTURE_FIELDS))
            groups.setdefault(key, []).append(t)

    out_valid = np.zeros(cycles, dtype=bool)
    out_data = np.zeros((cycles, LANES, 2), dtype=np.int64)
    out_tag = np.zeros(cycles, dtype=np.int64)
    out_tag[OUT_TAG_AGE:] = stim.tag[:cycles - OUT_TAG_AGE]
    saturated = np.zeros(cycles, dtype=np.int64)
    ties = 0
    for (bank, structure), starts in groups.items():
        y_re, y_im, _ = exact_output(flat[:, 0], flat[:, 1], sets[bank], ActConfig(*structure))
        index = (LANES * np.array(starts)[:, None] + np.arange(LANES)).ravel()
        r_re, s_re = round_output(y_re[index])
        r_im, s_im = round_output(y_im[index])
        ties += int(np.sum(near_tie(y_re[index]) | near_tie(y_im[index])))
        flags = (s_re | s_im).reshape(-1, LANES)
        for row, t in enumerate(starts):
            saturated[t] = int(flags[row].sum())
            if t + LATENCY < cycles:
                g = int(gain[t + GAIN_EDGE])
                lanes = slice(LANES * row, LANES * row + LANES)
                out = apply_gain(r_re[lanes] + 1j * r_im[lanes], g)
                out_valid[t + LATENCY] = True
                out_data[t + LATENCY, :, 0] = out.real.astype(np.int64)
                out_data[t + LATENCY, :, 1] = out.imag.astype(np.int64)
    return {"out_valid": out_valid, "out_data": out_data, "out_tag": out_tag,
            "gain": gain, "falling": falling, "saturated": saturated, "ties": ties}
