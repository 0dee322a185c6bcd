# =============================================================================
# learn_model.py : bit-exact learning engine model for the unit test
# =============================================================================
"""Learning engine arithmetic, written from the Predistorter learning section."""

import math

SLOTS = 160
PA_SLOTS = 104
ORDERS = 13
WEIGHT_FRAC = 20
W_MIN = -(1 << 37)
W_MAX = (1 << 37) - (1 << 19) - 1
UPDATE_DELAY = 4

# power table (Actuator section)
POW_A, POW_R, POW_F = 8, 10, 24
# reciprocal square root (CFR section)
RS_A, RS_R, RS_F = 9, 8, 16


def _pow_entry(k, j):
    radicand = (2 ** (2 * POW_F + 2) * j ** k) >> (POW_A * k)
    return (math.isqrt(radicand) + 1) // 2


POW_TABLE = {(k, j): _pow_entry(k, j)
             for k in range(1, ORDERS) for j in range(1 << (POW_A - 2), (1 << POW_A) + 1)}


def _rsqrt_entry(j):
    return (math.isqrt((1 << (2 * RS_F + RS_A + 2)) // j) + 1) // 2


RSQRT_TABLE = {j: _rsqrt_entry(j) for j in range(1 << (RS_A - 2), (1 << RS_A) + 1)}


def floor_div(value, shift):
    return value >> shift


def rnd(value, bits):
    if bits == 0:
        return value
    return (value + (1 << (bits - 1))) >> bits


def sat(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def crnd(c, bits):
    return (rnd(c[0], bits), rnd(c[1], bits))


def csat(c, bits):
    return (sat(c[0], bits), sat(c[1], bits))


def cmul(a, b):
    return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])


def cscale(a, k):
    return (a[0] * k, a[1] * k)


def cadd(a, b):
    return (a[0] + b[0], a[1] + b[1])


def csub(a, b):
    return (a[0] - b[0], a[1] - b[1])


def conj(a):
    return (a[0], -a[1])


def pow_rows(x):
    """T_0 .. T_12 of a sample (I, Q)."""
    s = x[0] * x[0] + x[1] * x[1]
    rows = [1 << 17]
    for k in range(1, ORDERS):
        if s == 0:
            rows.append(0)
            continue
        if s >= 1 << 30:
            rows.append(1 << 17)
            continue
        b = s.bit_length() - 1
        e = (29 - b) >> 1
        n = s << (2 * e)
        j = n >> (30 - POW_A)
        r = (n >> (30 - POW_A - POW_R)) % (1 << POW_R)
        v0 = POW_TABLE[k, j]
        v1 = POW_TABLE[k, j + 1]
        w = v0 + (((v1 - v0) * r) >> POW_R)
        h = e * k + POW_F - 17
        rows.append(rnd(w, h) if h > 0 else w << -h)
    return rows


def rsqrt(s):
    b = s.bit_length() - 1
    e = (31 - b) >> 1
    n = s << (2 * e)
    j = n >> (32 - RS_A)
    r = (n >> (32 - RS_A - RS_R)) % (1 << RS_R)
    v0 = RSQRT_TABLE[j]
    v1 = RSQRT_TABLE[j + 1]
    return v0 + (((v1 - v0) * r) >> RS_R), e


def order_shift(k):
    return k // 2


def slot_terms():
    """(kind, k, offset) of every slot: kind main/lag/lead, offset q or l."""
    terms = []
    for slot in range(SLOTS):
        if slot < 104:
            terms.append(("main", slot % 13, slot // 13))
        elif slot < 132:
            terms.append(("lag", (slot - 104) % 7 + 1, (slot - 104) // 7 + 1))
        else:
            terms.append(("lead", (slot - 132) % 7 + 1, (slot - 132) // 7 + 1))
    return terms


TERMS = slot_terms()


def slot_enabled(slot, cfg):
    kind, k, off = TERMS[slot]
    order, memory = cfg["order"], cfg["memory"]
    if kind == "main":
        return k < order and off <= memory
    cross = min(cfg["cross_order"], order - 1)
    depth = cfg["lag"] if kind == "lag" else cfg["lead"]
    return off <= depth and k <= cross


def pa_enabled(slot, cfg):
    return slot % 13 < cfg["pa_order"] and slot // 13 <= cfg["pa_memory"]


class Block:
    """One learning block. Samples, h and weights are lists of (re, im) ints."""

    def __init__(self, cfg, h, steps, weights):
        self.cfg = cfg
        self.h = [h[s] if pa_enabled(s, cfg) else (0, 0) for s in range(PA_SLOTS)]
        self.steps = steps
        self.enabled = [slot_enabled(s, cfg) for s in range(SLOTS)]
        self.big = list(weights)
        self.saturated = False

    def weights(self):
        return [crnd(c, WEIGHT_FRAC) for c in self.big]

    # forward value, actuator arithmetic
    def forward(self, u, rows, n):
        cfg = self.cfg
        w = self.weights()
        gains = []
        for q in range(8):
            g = (0, 0)
            for k in range(ORDERS):
                slot = 13 * q + k
                if self.enabled[slot]:
                    g = cadd(g, cscale(w[slot], rows(n - q)[k] << order_shift(k)))
            gains.append(g)
        cross = (0, 0)
        for slot in range(104, SLOTS):
            if self.enabled[slot]:
                kind, k, off = TERMS[slot]
                t = n - off if kind == "lag" else n + off
                cross = cadd(cross, cscale(w[slot], rows(t)[k] << order_shift(k)))
        gains[0] = cadd(gains[0], cross)
        y = (0, 0)
        for q in range(cfg["memory"] + 1):
            y = cadd(y, cmul(u(n - q), csat(crnd(gains[q], 12), 24)))
        return csat(crnd(y, 20), 16)

    def update(self, eps, u, rows, m):
        e1 = csat(crnd(eps, 11), 28)
        terms = [csat(crnd(cmul(e1, conj(u(m - q))), 15), 26) for q in range(8)]
        for slot in range(SLOTS):
            if not self.enabled[slot]:
                continue
            kind, k, off = TERMS[slot]
            if kind == "main":
                big, row = terms[off], rows(m - off)[k]
            elif kind == "lag":
                big, row = terms[0], rows(m - off)[k]
            else:
                big, row = terms[0], rows(m + off)[k]
            d = self.steps[slot] + order_shift(k) + 6
            delta = crnd(cscale(big, row), d)
            new = []
            for part in range(2):
                value = self.big[slot][part] + delta[part]
                if value > W_MAX or value < W_MIN:
                    self.saturated = True
                    value = max(W_MIN, min(W_MAX, value))
                new.append(value)
            self.big[slot] = tuple(new)


def run_block(cfg, h, steps, weights, u_list, yc_list, z_list):
    """Returns the final working weights, sums, saturation and a trace."""
    count = len(u_list)
    block = Block(cfg, h, steps, weights)
    mem = cfg["pa_memory"]
    pa_order = cfg["pa_order"]
    zero = (0, 0)

    def u(i):
        return u_list[i] if 0 <= i < count else zero

    u_rows_cache = {}

    def u_rows(i):
        if i not in u_rows_cache:
            u_rows_cache[i] = pow_rows(u(i))
        return u_rows_cache[i]

    yw = {}
    yw_rows = {}
    yc_rows = {}

    def y_w(i):
        return yw.get(i, zero)

    def y_c(i):
        return yc_list[i] if 0 <= i < count else zero

    def rows_w(i):
        return yw_rows.get(i, [0] * ORDERS) if i >= 0 else [0] * ORDERS

    def rows_c(i):
        if i < 0:
            return [0] * ORDERS
        if i not in yc_rows:
            yc_rows[i] = pow_rows(y_c(i))
        return yc_rows[i]

    def per_sample(t):
        y = y_w(t)
        if t < 0:
            return zero, zero
        square = crnd(cmul(y, y), 15)
        s = y[0] * y[0] + y[1] * y[1]
        if s == 0:
            rho = zero
        else:
            root, shift = rsqrt(s)
            rho = csat(crnd(cscale(y, root << shift), 16), 18)
        prod = csat(crnd(cmul(y, rho), 16), 18)
        return square, prod

    eps = {}
    err = 0
    ref = 0
    trace = []
    for i in range(count + mem + UPDATE_DELAY):
        if i < count:
            n = i
            yw[n] = block.forward(u, u_rows, n)
            yw_rows[n] = pow_rows(yw[n])
            diff = zero
            for m in range(mem + 1):
                gw = zero
                gc = zero
                for p in range(pa_order):
                    hp = block.h[13 * m + p]
                    gw = cadd(gw, cscale(hp, rows_w(n - m)[p] << order_shift(p)))
                    gc = cadd(gc, cscale(hp, rows_c(n - m)[p] << order_shift(p)))
                gw = csat(crnd(gw, 12), 24)
                gc = csat(crnd(gc, 12), 24)
                diff = cadd(diff, csub(cmul(y_w(n - m), gw), cmul(y_c(n - m), gc)))
            obs = csub(u(n), z_list[n])
            e = csat(crnd(csub(cscale(obs, 1 << 20), diff), 20), 17)
            err += e[0] * e[0] + e[1] * e[1]
            ref += u(n)[0] ** 2 + u(n)[1] ** 2
            betas = []
            for r in range(mem + 1):
                t = n - r
                rows = rows_w(t)
                s_sum = zero
                b_sum = zero
                for k in range(pa_order):
                    hk = block.h[13 * r + k]
                    if k >= 2:
                        s_sum = cadd(s_sum, cscale(hk, k * rows[k - 2] << order_shift(k)))
                    b_sum = cadd(b_sum, cscale(conj(hk), (k + 2) * rows[k] << order_shift(k)))
                s1 = csat(crnd(s_sum, 12), 26)
                b1 = csat(crnd(b_sum, 12), 26)
                square, prod = per_sample(t)
                a_sum = cadd(cscale(cmul(block.h[13 * r + 1], prod), 32), cmul(square, s1))
                a1 = csat(crnd(a_sum, 15), 26)
                beta = cadd(cmul(conj(e), a1), cmul(e, b1))
                betas.append(beta)
                if t >= 0:
                    eps[t] = cadd(eps.get(t, zero), beta)
            trace.append({"yw": yw[n], "e": e, "betas": betas})
        m = i - mem - UPDATE_DELAY
        if 0 <= m < count:
            block.update(eps.get(m, zero), u, u_rows, m)
    return {
        "weights": block.big,
        "rounded": block.weights(),
        "err": err % (1 << 48),
        "ref": ref % (1 << 48),
        "saturated": block.saturated,
        "trace": trace,
    }
