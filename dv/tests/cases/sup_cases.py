# =============================================================================
# sup_cases.py : supervisor references across cold starts
# =============================================================================

import numpy as np

from tdpd_model import obs, regmap, stimulus
from tdpd_model.case import Case

from .common import Entry
from .stat_cases import OVERRANGE_LEVEL, state_field, supervisor_setup

RUNNING = regmap.SUP_STATUS_RUNNING
BASELINE = regmap.SUP_STATUS_BASELINE
BEST_KNOWN = regmap.SUP_STATUS_BEST_KNOWN
REFERENCES = RUNNING | BASELINE | BEST_KNOWN
STATE_MASK = regmap.SUP_STATUS_STATE_MASK
NO_BEST = 0x7FFF
DRIVE_DBFS = -18.0


def expect_cleared(case):
    """A cold start clears N_best and N_level and makes the next usable capture a baseline."""
    case.read(regmap.SUP_STATUS, RUNNING | BASELINE, REFERENCES)
    case.read(regmap.SUP_BEST_NMSE, NO_BEST)


def expect_baseline(case, cycles):
    """The baseline capture sets N_best from its measurement and clears the pending baseline.

    The identity set on this PA measures about -12 dB, so the sign bit of
    the 16-bit NMSE tells the measurement from the cleared 0x7FFF.
    """
    case.poll(regmap.SUP_STATUS, RUNNING | BEST_KNOWN, REFERENCES, cycles)
    case.read(regmap.SUP_BEST_NMSE, 0x8000, 0x8000)


def stop(case):
    case.write(regmap.COMMAND, regmap.COMMAND_STOP)
    case.poll(regmap.SUP_STATUS, state_field(regmap.SUP_STATE_STOPPED), STATE_MASK, 2000)


def cold_reference(name, seed):
    """Frozen mode: every cold start clears the references until its baseline capture.

    The first cold start comes from reset, where no best NMSE is held, and the
    second after a baseline has set one. Each is read back at once, before a
    capture can end, and again after the baseline capture.
    """
    case = Case(name, seed, "references cleared by cold starts until the baseline capture")
    lines = 60000
    data = stimulus.ofdm_lines(case.rng, lines, DRIVE_DBFS)
    valid = np.ones(lines, bool)
    case.read(regmap.ID, regmap.ID_RESET)
    case.read(regmap.SUP_STATUS, BASELINE, REFERENCES)
    supervisor_setup(case, regmap.MODE_FROZEN, 4, (5, 2))
    case.write(regmap.CAP_OVERRANGE, OVERRANGE_LEVEL)
    case.commands.append("obspath pa %d" % obs.PA_WH)
    case.apply()
    case.start_stream(valid, data)

    case.comment("cold start from reset")
    case.at(500)
    case.write(regmap.COMMAND, regmap.COMMAND_COLD_START)
    expect_cleared(case)
    expect_baseline(case, 25000)
    stop(case)
    case.read(regmap.SUP_STATUS, BEST_KNOWN, REFERENCES)

    case.comment("cold start with a best NMSE held")
    case.write(regmap.COMMAND, regmap.COMMAND_COLD_START)
    expect_cleared(case)
    expect_baseline(case, 25000)
    stop(case)

    case.end_stream()
    return case


def swap_reference(name, seed):
    """Frozen mode: firmware swaps with a best NMSE held, each followed by a baseline.

    A swap together with a cold start or a start in one write is taken with
    it, and a swap and a start in two writes leave the start with no best
    NMSE, so in every case the next usable capture is a baseline of the
    swapped-in set.
    """
    case = Case(name, seed, "references after firmware swaps with a start or cold start")
    lines = 90000
    data = stimulus.ofdm_lines(case.rng, lines, DRIVE_DBFS)
    valid = np.ones(lines, bool)
    case.read(regmap.ID, regmap.ID_RESET)
    supervisor_setup(case, regmap.MODE_FROZEN, 4, (5, 2))
    case.write(regmap.CAP_OVERRANGE, OVERRANGE_LEVEL)
    case.commands.append("obspath pa %d" % obs.PA_WH)
    case.apply()
    case.start_stream(valid, data)

    case.comment("a best NMSE from a first baseline")
    case.at(500)
    case.write(regmap.COMMAND, regmap.COMMAND_START)
    expect_baseline(case, 25000)
    stop(case)

    case.comment("swap with cold start in one write")
    case.write(regmap.COMMAND, regmap.COMMAND_SWAP | regmap.COMMAND_COLD_START)
    case.banks.swap()
    expect_cleared(case)
    case.read(regmap.BANK_STATUS, 0x7, 0x7)
    expect_baseline(case, 25000)
    stop(case)

    case.comment("swap, then start in a second write")
    case.write(regmap.COMMAND, regmap.COMMAND_SWAP)
    case.banks.swap()
    case.read(regmap.SUP_STATUS, 0, REFERENCES)
    case.read(regmap.BANK_STATUS, 0x4, 0x7)
    case.write(regmap.COMMAND, regmap.COMMAND_START)
    expect_cleared(case)
    expect_baseline(case, 25000)
    stop(case)

    case.comment("swap with start in one write")
    case.write(regmap.COMMAND, regmap.COMMAND_SWAP | regmap.COMMAND_START)
    case.banks.swap()
    expect_cleared(case)
    expect_baseline(case, 25000)
    stop(case)

    case.end_stream()
    return case


CASES = {
    "sup_swap_reference": Entry(swap_reference, 8302,
                                "references after firmware swaps with a start or cold start"),
    "sup_cold_reference": Entry(cold_reference, 8301,
                                "references cleared by cold starts until the baseline capture"),
}
