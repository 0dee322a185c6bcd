# =============================================================================
# supervisor.py : NMSE words and the verdict on a set
# =============================================================================

import math

from . import regmap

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
# Capture result and freeze reason
# -----------------------------------------------------------------------------
FREEZE_NONE = regmap.FREEZE_NONE
FREEZE_OVERRANGE = regmap.FREEZE_OVERRANGE
FREEZE_LOW_POWER = regmap.FREEZE_LOW_POWER
FREEZE_ALIGN = regmap.FREEZE_ALIGN
FREEZE_ABORT = regmap.FREEZE_ABORT

# checks of an unusable capture in the order the supervisor makes them
UNUSABLE_ORDER = (("abort", FREEZE_ABORT), ("overrange", FREEZE_OVERRANGE),
                  ("low_power", FREEZE_LOW_POWER), ("align", FREEZE_ALIGN))
PRODUCT_BITS = 48


def written_samples(length, decimation_log2):
    """J, the observation samples that a capture of length L writes at r."""
    if length == 0:
        return 0
    if decimation_log2 == 0:
        return length
    return (length >> decimation_log2) + 4


def power_low(energy, floor, length, decimation_log2):
    """E_obs below SUP_OBS_POWER_FLOOR times J, the product exact in 48 bits."""
    product = floor * written_samples(length, decimation_log2)
    assert product < 1 << PRODUCT_BITS
    return energy < product


def first_failed(failed):
    """Freeze reason of the first failed check among the names in failed."""
    unknown = set(failed) - {name for name, _ in UNUSABLE_ORDER}
    if unknown:
        raise ValueError("unknown checks %s" % sorted(unknown))
    for name, reason in UNUSABLE_ORDER:
        if name in failed:
            return reason
    return FREEZE_NONE


def capture_verdict(aborted, overrange, energy, floor, length, decimation_log2):
    """Freeze reason of the capture result alone, and whether the alignment starts."""
    failed = set()
    if aborted:
        failed.add("abort")
    if overrange > 0:
        failed.add("overrange")
    if not aborted and power_low(energy, floor, length, decimation_log2):
        failed.add("low_power")
    reason = first_failed(failed)
    return reason, reason == FREEZE_NONE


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
