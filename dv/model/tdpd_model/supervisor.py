# =============================================================================
# supervisor.py : NMSE words and the verdict on a set
# =============================================================================

import math

NMSE_MAX = 0x7FFF
NMSE_MIN = -0x8000
SUM_BITS = 48
LOG_INDEX_BITS = 8
LOG_FRACTION_BITS = 8
LOG_ONE = 1 << 16
DB_PER_OCTAVE = 197283


def _log_table():
    table = []
    for i in range((1 << LOG_INDEX_BITS) + 1):
        scaled = LOG_ONE * math.log2(1 + i / (1 << LOG_INDEX_BITS)) + 0.5
        assert abs(scaled - round(scaled)) > 1e-6, "log table entry near a rounding tie"
        table.append(math.floor(scaled))
    return table


LOG_TABLE = _log_table()


# -----------------------------------------------------------------------------
# NMSE arithmetic
# -----------------------------------------------------------------------------
def log_word(energy):
    """Lambda(E), log2 E with 16 fraction bits, for 0 < E < 2^48."""
    top = energy.bit_length() - 1
    m = (energy << (SUM_BITS - 1 - top)) & ((1 << SUM_BITS) - 1)
    i = (m >> (SUM_BITS - 1 - LOG_INDEX_BITS)) & 0xFF
    f = (m >> (SUM_BITS - 1 - LOG_INDEX_BITS - LOG_FRACTION_BITS)) & 0xFF
    slope = LOG_TABLE[i + 1] - LOG_TABLE[i]
    return (top << 16) + LOG_TABLE[i] + ((slope * f) >> LOG_FRACTION_BITS)


def nmse_word(err_energy, ref_energy):
    """NMSE in dB with 8 fraction bits of two 48-bit sums, saturated to 16 bits."""
    if ref_energy == 0:
        return NMSE_MAX
    if err_energy == 0:
        return NMSE_MIN
    difference = log_word(err_energy) - log_word(ref_energy)
    db = (DB_PER_OCTAVE * difference + (1 << 23)) >> 24
    return max(NMSE_MIN, min(NMSE_MAX, db))


# -----------------------------------------------------------------------------
# References and verdict
# -----------------------------------------------------------------------------
class References:
    """N_best, N_level, the pending baseline and the recheck flag, as after reset."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.best_known = False
        self.best = NMSE_MAX
        self.level = NMSE_MAX
        self.baseline = True
        self.kept = False
        self.recheck = False

    def cold_start(self):
        self.best_known = False
        self.best = NMSE_MAX
        self.level = NMSE_MAX
        self.baseline = True
        self.kept = False

    def start(self):
        if not self.best_known:
            self.baseline = True
            self.kept = False

    def apply(self):
        self.baseline = True
        self.kept = False

    def swap(self):
        # a firmware swap puts a verified set on air, so no set is held
        self.best_known = False
        self.best = NMSE_MAX
        self.level = NMSE_MAX
        self.recheck = False

    def rollback(self):
        self.baseline = True
        self.kept = self.best_known
        self.recheck = False

    def take_baseline(self, n, margin):
        """A baseline capture: after a rollback the references rise only past N_best + M."""
        self.baseline = False
        if not self.kept or n > self.best + margin:
            self.best = n
            self.level = n
        self.best_known = True

    def verdict(self, n, margin, recheck_margin, accept_level, apply_pending):
        """Accept, hold or reject of a verifying capture with NMSE n."""
        accept = (not self.best_known or n <= accept_level
                  or n <= min(self.level + margin, self.best + 2 * margin))
        if accept:
            self.level = self.level + ((n - self.level) >> 2) if self.best_known else n
            self.best = min(self.best, n)
            self.best_known = True
            self.recheck = False
            return "accept"
        if (recheck_margin != 0 and n <= self.level + recheck_margin and not self.recheck
                and not apply_pending):
            self.recheck = True
            return "hold"
        return "reject"
