# =============================================================================
# pachar_model.py : bit-exact PA characterization arithmetic
# =============================================================================

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from tdpd_model import powtab  # noqa: E402

ORDERS = 13
MEMORY = 8
SLOTS = ORDERS * MEMORY
EXTRA_FRAC = 20
WORK_BITS = 38
COEF_BITS = 18
ERROR_BITS = 17
ENERGY_MASK = (1 << 48) - 1
STEP_RESET = 12


def sat(value, bits):
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    return min(max(value, low), high)


def order_shift(p):
    return p // 2


def powers(y):
    """T_0..T_12 of one complex sample (int re, int im)."""
    s = y[0] * y[0] + y[1] * y[1]
    rows = powtab.pow_rows([s])
    return [int(rows[p, 0]) for p in range(ORDERS)]


def basis_row(y):
    table = powers(y)
    row = []
    for p in range(ORDERS):
        re = (y[0] * table[p] + (1 << 14)) >> 15
        im = (y[1] * table[p] + (1 << 14)) >> 15
        row.append((re, im))
    return row


def round_work(w):
    return sat((w + (1 << (EXTRA_FRAC - 1))) >> EXTRA_FRAC, COEF_BITS)


def scale(g, d):
    half = (1 << (d - 1)) if d > 0 else 0
    return (g + half) >> d


class PaChar:
    def __init__(self):
        self.work = [[0, 0] for _ in range(SLOTS)]
        self.h = [[0, 0] for _ in range(SLOTS)]
        self.steps = [STEP_RESET] * SLOTS
        self.order = 5
        self.memory = 2
        self.err_energy = 0
        self.ref_energy = 0
        self.saturated = False

    def enabled(self, slot):
        return slot % ORDERS < self.order and slot // ORDERS <= self.memory

    def reset_model(self):
        self.work = [[0, 0] for _ in range(SLOTS)]
        self.h = [[0, 0] for _ in range(SLOTS)]

    def write_h(self, slot, part, value):
        value = sat(((value & ((1 << COEF_BITS) - 1)) ^ (1 << 17)) - (1 << 17), COEF_BITS)
        self.h[slot][part] = value
        self.work[slot][part] = value << EXTRA_FRAC

    def exported(self):
        return [tuple(self.h[s]) if self.enabled(s) else (0, 0) for s in range(SLOTS)]

    def run_block(self, tuples, complete=True):
        """tuples: list of ((yre, yim), (zre, zim)) taken by the engine."""
        for slot in range(SLOTS):
            if not self.enabled(slot):
                self.work[slot] = [0, 0]
                self.h[slot] = [0, 0]
        self.saturated = False
        history = []
        err_sum = 0
        ref_sum = 0
        for y, z in tuples:
            history.insert(0, basis_row(y))
            history = history[:MEMORY]
            acc_re = 0
            acc_im = 0
            phis = {}
            for slot in range(SLOTS):
                if not self.enabled(slot):
                    continue
                p = slot % ORDERS
                m = slot // ORDERS
                phi = history[m][p] if m < len(history) else (0, 0)
                phis[slot] = phi
                hr, hi = self.h[slot]
                acc_re += (hr * phi[0] - hi * phi[1]) << order_shift(p)
                acc_im += (hr * phi[1] + hi * phi[0]) << order_shift(p)
            e_re = sat(((z[0] << 17) - acc_re + (1 << 16)) >> 17, ERROR_BITS)
            e_im = sat(((z[1] << 17) - acc_im + (1 << 16)) >> 17, ERROR_BITS)
            err_sum += e_re * e_re + e_im * e_im
            ref_sum += z[0] * z[0] + z[1] * z[1]
            for slot, phi in phis.items():
                p = slot % ORDERS
                d = self.steps[slot] + order_shift(p) - 3
                g_re = e_re * phi[0] + e_im * phi[1]
                g_im = e_im * phi[0] - e_re * phi[1]
                for part, g in ((0, g_re), (1, g_im)):
                    total = self.work[slot][part] + scale(g, d)
                    clamped = sat(total, WORK_BITS)
                    if clamped != total:
                        self.saturated = True
                    self.work[slot][part] = clamped
                    self.h[slot][part] = round_work(clamped)
        if complete:
            self.err_energy = err_sum & ENERGY_MASK
            self.ref_energy = ref_sum & ENERGY_MASK
