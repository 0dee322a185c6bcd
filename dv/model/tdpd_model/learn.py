# =============================================================================
# learn.py : bit-exact predistorter learning engine
# =============================================================================

from dataclasses import dataclass

import numpy as np

from . import powtab
from .cfr import rsqrt

SLOTS = 160
PA_SLOTS = 104
ORDERS = 13
MAX_MEMORY = 7
MAX_CROSS = 4
CROSS_ORDERS = 7
LAG_BASE = 104
LEAD_BASE = 132

COEF_BITS = 18
WORK_EXTRA = 20
WORK_MIN = -(1 << 37)
WORK_MAX = (1 << 37) - (1 << 19) - 1
GAIN_BITS = 24
ERROR_BITS = 17
SUM_BITS = 48
UPDATE_DELAY = 4
STEP_RESET = 12

# slot kinds
MAIN, LAG, LEAD = 0, 1, 2


def rnd(value, bits):
    """floor((x + 2^(b-1)) / 2^b) on Python or NumPy integers."""
    return (value + (1 << (bits - 1))) >> bits


def sat(value, bits):
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    if isinstance(value, np.ndarray):
        return np.minimum(np.maximum(value, low), high)
    return min(max(value, low), high)


def clip(value, bits, stats, name):
    """sat_N that counts the clamped components in stats[name]."""
    result = sat(value, bits)
    if stats is not None and result != value:
        stats[name] = stats.get(name, 0) + 1
    return result


def cmul(a, b):
    return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])


# -----------------------------------------------------------------------------
# Slots
# -----------------------------------------------------------------------------
@dataclass(frozen=True)
class Config:
    order: int
    memory: int
    lag: int
    lead: int
    cross_order: int
    pa_order: int
    pa_memory: int

    @classmethod
    def of(cls, cfg):
        return cfg if isinstance(cfg, cls) else cls(**cfg)


def slot_term(slot):
    """(kind, order k, offset) of a weight slot."""
    if slot < LAG_BASE:
        return MAIN, slot % ORDERS, slot // ORDERS
    if slot < LEAD_BASE:
        offset = slot - LAG_BASE
        return LAG, offset % CROSS_ORDERS + 1, offset // CROSS_ORDERS + 1
    offset = slot - LEAD_BASE
    return LEAD, offset % CROSS_ORDERS + 1, offset // CROSS_ORDERS + 1


def slot_enabled(slot, cfg):
    cfg = Config.of(cfg)
    kind, k, offset = slot_term(slot)
    if kind == MAIN:
        return k < cfg.order and offset <= cfg.memory
    span = cfg.lag if kind == LAG else cfg.lead
    return cfg.order > 1 and offset <= span and k <= cfg.cross_order and k < cfg.order


def pa_slot_enabled(slot, cfg):
    cfg = Config.of(cfg)
    return slot % ORDERS < cfg.pa_order and slot // ORDERS <= cfg.pa_memory


def rows_of(sample):
    re, im = int(sample[0]), int(sample[1])
    return powtab.pow_rows_reference(re * re + im * im)


# -----------------------------------------------------------------------------
# Forward value
# -----------------------------------------------------------------------------
class Forward:
    """The actuator arithmetic over one block, u zero outside 0..N-1."""

    def __init__(self, cfg, u):
        self.cfg = Config.of(cfg)
        self.u = [(int(a), int(b)) for a, b in u]
        self.rows = [rows_of(x) for x in self.u]
        self.slots = [s for s in range(SLOTS) if slot_enabled(s, self.cfg)]
        self.terms = [slot_term(s) for s in self.slots]

    def sample(self, i):
        return self.u[i] if 0 <= i < len(self.u) else (0, 0)

    def row(self, i, k):
        if 0 <= i < len(self.u):
            return self.rows[i][k]
        return powtab.POW_ONE if k == 0 else 0

    def value(self, coef, n, stats=None):
        """y(n) for the rounded coefficients coef[slot] = (re, im)."""
        gains = [[0, 0] for _ in range(MAX_MEMORY + 1)]
        for slot, (kind, k, offset) in zip(self.slots, self.terms):
            if kind == MAIN:
                q, t = offset, n - offset
            elif kind == LAG:
                q, t = 0, n - offset
            else:
                q, t = 0, n + offset
            scale = self.row(t, k) << (k // 2)
            gains[q][0] += coef[slot][0] * scale
            gains[q][1] += coef[slot][1] * scale
        acc = [0, 0]
        for q in range(self.cfg.memory + 1):
            g = (clip(rnd(gains[q][0], 12), GAIN_BITS, stats, "forward gain"),
                 clip(rnd(gains[q][1], 12), GAIN_BITS, stats, "forward gain"))
            p = cmul(self.sample(n - q), g)
            acc[0] += p[0]
            acc[1] += p[1]
        return (clip(rnd(acc[0], 20), 16, stats, "forward output"),
                clip(rnd(acc[1], 20), 16, stats, "forward output"))


def actuator_output(cfg, coef, u):
    """y_c of a block from the active set coef, as the engine's forward value."""
    forward = Forward(cfg, u)
    coef = [(int(a), int(b)) for a, b in coef]
    return [forward.value(coef, n) for n in range(len(u))]


# -----------------------------------------------------------------------------
# Block
# -----------------------------------------------------------------------------
def _pa_gain(h, pa_order, memory, rows):
    """sum over p of h_pm T_p 2^(s_p), exact."""
    re = im = 0
    for p in range(pa_order):
        hp = h[ORDERS * memory + p]
        scale = rows[p] << (p // 2)
        re += hp[0] * scale
        im += hp[1] * scale
    return re, im


def _phasor_terms(y, stats):
    """Q, rho and R of one y_w sample."""
    a, b = y
    q = (rnd(a * a - b * b, 15), rnd(2 * a * b, 15))
    s = a * a + b * b
    if s == 0:
        return q, (0, 0)
    root, shift = rsqrt(np.array([s]))
    scale = int(root[0]) << int(shift[0])
    rho = (clip(rnd(a * scale, 16), 18, stats, "rho"), clip(rnd(b * scale, 16), 18, stats, "rho"))
    prod = cmul(y, rho)
    return q, (clip(rnd(prod[0], 16), 18, stats, "R"), clip(rnd(prod[1], 16), 18, stats, "R"))


def run_block(cfg, h, steps, weights, u, yc, z, stats=None, observed=None):
    """One learning block from working weights W (160 pairs).

    Returns the working and rounded weights at the end, the saturation flag
    and the sums E_err and E_ref. stats, when given, counts the clamped
    components of every intermediate result by name. observed, when given,
    holds the flag of each tuple. An unobserved tuple has e(n) and every
    beta_r(n) zero and adds nothing to either sum, while y_w, D(n) and the
    per-sample terms are still formed.
    """
    cfg = Config.of(cfg)
    count = len(u)
    h = [(int(a), int(b)) if pa_slot_enabled(s, cfg) else (0, 0) for s, (a, b) in enumerate(h)]
    yc = [(int(a), int(b)) for a, b in yc]
    z = [(int(a), int(b)) for a, b in z]
    forward = Forward(cfg, u)
    work = [[int(a), int(b)] for a, b in weights]
    assert len(work) == SLOTS
    pa_order = cfg.pa_order
    pa_memory = cfg.pa_memory

    yc_rows = [rows_of(x) for x in yc]
    yw = []
    yw_rows = []
    phasor = []
    eps = [[0, 0] for _ in range(count)]
    err_energy = 0
    ref_energy = 0
    saturated = False

    def rounded():
        return [(rnd(a, WORK_EXTRA), rnd(b, WORK_EXTRA)) for a, b in work]

    for i in range(count + pa_memory + UPDATE_DELAY):
        if i < count:
            n = i
            y = forward.value(rounded(), n, stats)
            yw.append(y)
            yw_rows.append(rows_of(y))
            phasor.append(_phasor_terms(y, stats))

            # corrected error
            diff = [0, 0]
            for m in range(pa_memory + 1):
                if n - m < 0:
                    continue
                for sample, rows, sign in ((yw[n - m], yw_rows[n - m], 1),
                                           (yc[n - m], yc_rows[n - m], -1)):
                    g = _pa_gain(h, pa_order, m, rows)
                    g = (clip(rnd(g[0], 12), GAIN_BITS, stats, "model gain"),
                         clip(rnd(g[1], 12), GAIN_BITS, stats, "model gain"))
                    p = cmul(sample, g)
                    diff[0] += sign * p[0]
                    diff[1] += sign * p[1]
            un = forward.sample(n)
            if observed is None or observed[n]:
                e = (clip(rnd(((un[0] - z[n][0]) << 20) - diff[0], 20), ERROR_BITS, stats, "error"),
                     clip(rnd(((un[1] - z[n][1]) << 20) - diff[1], 20), ERROR_BITS, stats, "error"))
                err_energy += e[0] * e[0] + e[1] * e[1]
                ref_energy += un[0] * un[0] + un[1] * un[1]
            else:
                e = (0, 0)
            e_conj = (e[0], -e[1])

            # gradient terms of sample n, summed into eps(n - r)
            for r in range(pa_memory + 1):
                t = n - r
                if t < 0:
                    continue
                rows = yw_rows[t]
                q_term, r_term = phasor[t]
                s_sum = [0, 0]
                b_sum = [0, 0]
                for k in range(pa_order):
                    hk = h[ORDERS * r + k]
                    if k >= 2:
                        scale = k * (rows[k - 2] << (k // 2))
                        s_sum[0] += hk[0] * scale
                        s_sum[1] += hk[1] * scale
                    scale = (k + 2) * (rows[k] << (k // 2))
                    b_sum[0] += hk[0] * scale
                    b_sum[1] -= hk[1] * scale
                s_round = (clip(rnd(s_sum[0], 12), 26, stats, "S"),
                           clip(rnd(s_sum[1], 12), 26, stats, "S"))
                b_round = (clip(rnd(b_sum[0], 12), 26, stats, "B"),
                           clip(rnd(b_sum[1], 12), 26, stats, "B"))
                a_one = cmul(h[ORDERS * r + 1], r_term)
                a_two = cmul(q_term, s_round)
                a_sum = ((a_one[0] << 5) + a_two[0], (a_one[1] << 5) + a_two[1])
                a_round = (clip(rnd(a_sum[0], 15), 26, stats, "A"),
                           clip(rnd(a_sum[1], 15), 26, stats, "A"))
                first = cmul(e_conj, a_round)
                second = cmul(e, b_round)
                eps[t][0] += first[0] + second[0]
                eps[t][1] += first[1] + second[1]

        m = i - pa_memory - UPDATE_DELAY
        if 0 <= m < count:
            if _update(forward, work, eps[m], m, steps, stats):
                saturated = True

    return {"weights": [tuple(w) for w in work], "rounded": rounded(), "saturated": saturated,
            "err": err_energy % (1 << SUM_BITS), "ref": ref_energy % (1 << SUM_BITS)}


def _update(forward, work, eps, m, steps, stats):
    """Apply eps(m) to every enabled slot; True when a component was clamped."""
    eps_round = (clip(rnd(eps[0], 11), 28, stats, "eps"), clip(rnd(eps[1], 11), 28, stats, "eps"))
    terms = []
    for q in range(MAX_MEMORY + 1):
        x = forward.sample(m - q)
        p = cmul(eps_round, (x[0], -x[1]))
        terms.append((clip(rnd(p[0], 15), 26, stats, "E"), clip(rnd(p[1], 15), 26, stats, "E")))
    clamped = False
    for slot, (kind, k, offset) in zip(forward.slots, forward.terms):
        if kind == MAIN:
            term, t = terms[offset], m - offset
        elif kind == LAG:
            term, t = terms[0], m - offset
        else:
            term, t = terms[0], m + offset
        row = forward.row(t, k)
        shift = int(steps[slot]) + k // 2 + 6
        for part in range(2):
            value = work[slot][part] + rnd(term[part] * row, shift)
            if value > WORK_MAX or value < WORK_MIN:
                clamped = True
                value = min(WORK_MAX, max(WORK_MIN, value))
                if stats is not None:
                    stats["weight"] = stats.get("weight", 0) + 1
            work[slot][part] = value
    return clamped
