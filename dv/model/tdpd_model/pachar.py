# =============================================================================
# pachar.py : bit-exact PA characterization engine
# =============================================================================

import numpy as np

from . import powtab

ORDERS = 13
MEMORY = 8
SLOTS = ORDERS * MEMORY

COEF_BITS = 18
WORK_BITS = 38
WORK_EXTRA = 20
ERROR_BITS = 17
SUM_BITS = 48
STEP_RESET = 12
STEP_MIN = 3
STEP_MAX = 34

SLOT_ORDER = np.array([slot % ORDERS for slot in range(SLOTS)], dtype=np.int64)
SLOT_MEMORY = np.array([slot // ORDERS for slot in range(SLOTS)], dtype=np.int64)
SLOT_SHIFT = SLOT_ORDER // 2


def sat(value, bits):
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    return np.minimum(np.maximum(value, low), high)


def enabled_slots(order, memory):
    return (SLOT_ORDER < order) & (SLOT_MEMORY <= memory)


def basis_rows(re, im):
    """phi_p of one sample for p = 0..12, as (re, im) int64 vectors."""
    rows = np.array(powtab.pow_rows_reference(int(re) * int(re) + int(im) * int(im)),
                    dtype=np.int64)
    half = 1 << 14
    return (int(re) * rows + half) >> 15, (int(im) * rows + half) >> 15


class PaChar:
    """Model state of the engine across blocks, driven like the block control."""

    def __init__(self):
        self.order = 5
        self.memory = 2
        self.steps = np.full(SLOTS, STEP_RESET, dtype=np.int64)
        self.work_re = np.zeros(SLOTS, dtype=np.int64)
        self.work_im = np.zeros(SLOTS, dtype=np.int64)
        self.err_energy = 0
        self.ref_energy = 0
        self.saturated = False
        self.tuples = 0

    # ---------------------------------------------------------------------
    # Window and control
    # ---------------------------------------------------------------------
    def reset_model(self):
        self.work_re[:] = 0
        self.work_im[:] = 0

    def set_step(self, slot, k):
        if not STEP_MIN <= k <= STEP_MAX:
            raise ValueError(f"step {k} out of range")
        self.steps[slot] = k

    def write_h(self, slot, part, value):
        """APB write of H_RE (part 0) or H_IM (part 1), bits [17:0] of value."""
        raw = int(value) & ((1 << COEF_BITS) - 1)
        if raw >= 1 << (COEF_BITS - 1):
            raw -= 1 << COEF_BITS
        work = self.work_im if part else self.work_re
        work[slot] = raw << WORK_EXTRA

    def rounded(self):
        half = 1 << (WORK_EXTRA - 1)
        return (sat((self.work_re + half) >> WORK_EXTRA, COEF_BITS),
                sat((self.work_im + half) >> WORK_EXTRA, COEF_BITS))

    def exported(self):
        """hmodel.h as (re, im) per slot, zero where the slot is disabled."""
        h_re, h_im = self.rounded()
        on = enabled_slots(self.order, self.memory)
        return [(int(h_re[s]), int(h_im[s])) if on[s] else (0, 0) for s in range(SLOTS)]

    # ---------------------------------------------------------------------
    # Block
    # ---------------------------------------------------------------------
    def run_block(self, tuples, complete=True, observed=None):
        """Run the tuples ((yr, yi), (zr, zi)) that the engine took after a start.

        A stopped block (complete False) processes every taken tuple but keeps
        the sums of the last completed block. observed, when given, holds the
        flag of each tuple. An unobserved tuple has e(n) zero, so it moves no
        coefficient and adds nothing to either sum.
        """
        on = enabled_slots(self.order, self.memory)
        self.work_re[~on] = 0
        self.work_im[~on] = 0
        self.saturated = False

        slots = np.nonzero(on)[0]
        order = SLOT_ORDER[slots]
        memory = SLOT_MEMORY[slots]
        shift = SLOT_SHIFT[slots]
        divide = self.steps[slots] + shift - 3
        bias = np.where(divide > 0, np.left_shift(1, np.maximum(divide - 1, 0)), 0)
        work_low = -(1 << (WORK_BITS - 1))
        work_high = (1 << (WORK_BITS - 1)) - 1

        history = []
        err_energy = 0
        ref_energy = 0
        for position, ((yr, yi), (zr, zi)) in enumerate(tuples):
            seen = observed is None or bool(observed[position])
            history.insert(0, basis_rows(yr, yi))
            del history[MEMORY:]
            phi_re = np.zeros(slots.size, dtype=np.int64)
            phi_im = np.zeros(slots.size, dtype=np.int64)
            for index, (m, p) in enumerate(zip(memory, order)):
                if m < len(history):
                    phi_re[index] = history[m][0][p]
                    phi_im[index] = history[m][1][p]

            # model output with the rounded coefficients
            h_re, h_im = self.rounded()
            h_re = h_re[slots] << shift
            h_im = h_im[slots] << shift
            acc_re = int(np.sum(h_re * phi_re - h_im * phi_im))
            acc_im = int(np.sum(h_re * phi_im + h_im * phi_re))
            if seen:
                err_re = int(sat(((int(zr) << 17) - acc_re + (1 << 16)) >> 17, ERROR_BITS))
                err_im = int(sat(((int(zi) << 17) - acc_im + (1 << 16)) >> 17, ERROR_BITS))
                err_energy += err_re * err_re + err_im * err_im
                ref_energy += int(zr) * int(zr) + int(zi) * int(zi)
            else:
                err_re = err_im = 0

            # update e phi*
            grad_re = err_re * phi_re + err_im * phi_im
            grad_im = err_im * phi_re - err_re * phi_im
            new_re = self.work_re[slots] + ((grad_re + bias) >> divide)
            new_im = self.work_im[slots] + ((grad_im + bias) >> divide)
            clamped = ((new_re < work_low) | (new_re > work_high)
                       | (new_im < work_low) | (new_im > work_high))
            if np.any(clamped):
                self.saturated = True
            self.work_re[slots] = sat(new_re, WORK_BITS)
            self.work_im[slots] = sat(new_im, WORK_BITS)

        if complete:
            self.err_energy = err_energy % (1 << SUM_BITS)
            self.ref_energy = ref_energy % (1 << SUM_BITS)
            self.tuples = len(tuples)
