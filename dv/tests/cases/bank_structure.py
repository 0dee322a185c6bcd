# =============================================================================
# bank_structure.py : firmware swaps at a structure change's apply edge
# =============================================================================

import numpy as np

from tdpd_model import coefsets, regmap, stimulus
from tdpd_model.actuator import ActConfig
from tdpd_model.case import Case

from .common import Entry

SLOTS = [0, 1, 2, 3]
STOPPED_STATUS = regmap.SUP_STATUS_SAFE | regmap.SUP_STATUS_BASELINE
NMSE_UNKNOWN = 0x7FFF << regmap.BANK_STATUS_NMSE_SHIFT


def write_order(case, order):
    case.write(regmap.ACT_ORDER, order)
    case.shadow_act = ActConfig(order, 0, 0, 0, 1).check()


def prepare(case, on_air, shadow):
    """on_air into the active bank and shadow into the shadow, both verified by reads."""
    case.load_shadow(on_air, SLOTS)
    case.swap()
    case.load_shadow(shadow, SLOTS)
    case.read_back(case.banks.shadow, SLOTS)


def expect_swapped(case):
    """Both commands taken: the apply, the swap, and no refusal."""
    case.poll(regmap.STATUS, 0, regmap.STATUS_APPLY_PENDING, 200)
    case.read(regmap.ACT_ORDER + 0x200, case.active_act.order)
    case.read(regmap.BANK_STATUS, NMSE_UNKNOWN | case.banks.status())
    case.check_bank_status()
    case.read(regmap.SUP_STATUS, STOPPED_STATUS)
    case.read(regmap.IRQ_STATUS1, 0, regmap.IRQ_SUP_REFUSED)
    case.read(regmap.IRQ_STATUS0, regmap.IRQ_BANK_CHANGED, regmap.IRQ_BANK_CHANGED)
    case.write(regmap.IRQ_STATUS0, 0xFFFFFFFF)
    for bank in (0, 1):
        case.read_back(bank, SLOTS)


def swap_at_structure(name, seed):
    """A firmware swap that completes at the apply edge D and one edge after it.

    The first run is the input at reset edges: the apply completes at edge 14
    (X) and the swap at edge 16, which is D = X + 2. The others load sets of
    their own first, so the bank contents show the order of the two commands.
    """
    case = Case(name, seed, "firmware swaps at and after the apply edge of a structure change")
    rng = case.rng

    case.comment("from reset: order at edge 2, apply at edge 14, swap at edge 16 = D")
    write_order(case, 3)
    case.wait(10)
    case.apply(wait=False, held=("swap",))
    case.write(regmap.COMMAND, regmap.CMD_SWAP)
    expect_swapped(case)

    case.comment("swap at D, the transfer after the apply")
    prepare(case, coefsets.random_small(rng), coefsets.random_small(rng))
    write_order(case, 5)
    case.apply(wait=False, held=("swap",))
    case.write(regmap.COMMAND, regmap.CMD_SWAP)
    expect_swapped(case)

    case.comment("swap at D + 1")
    prepare(case, coefsets.random_small(rng), coefsets.random_small(rng))
    write_order(case, 6)
    case.apply(wait=False)
    case.wait(1)
    case.write(regmap.COMMAND, regmap.CMD_SWAP)
    case.banks.swap()
    expect_swapped(case)

    on_air(case)
    return case


def swap_before_structure(name, seed):
    """A firmware swap that completes one edge before the apply edge D.

    The swap needs D later than X + 2, so its apply follows an empty apply by
    fewer than 20 edges, which puts D at the earlier apply edge plus 20. The
    swap takes effect first and the identity load follows on the new roles.
    """
    case = Case(name, seed, "firmware swap one edge before the apply edge of a structure change")
    rng = case.rng

    case.comment("swap at D - 1, after an empty apply at X - 4")
    prepare(case, coefsets.random_small(rng), coefsets.random_small(rng))
    case.apply(wait=False)
    case.wait(2)
    write_order(case, 4)
    # the swap written below takes effect ahead of the identity load
    case.banks.swap()
    case.apply(wait=False)
    case.wait(13)
    case.write(regmap.COMMAND, regmap.CMD_SWAP)
    expect_swapped(case)

    on_air(case)
    return case


def on_air(case):
    case.comment("the set on air after the last swap")
    lines = 3000
    valid = np.ones(lines, bool)
    case.start_stream(valid, stimulus.ofdm_lines(case.rng, lines, -12.0))
    case.end_stream()


CASES = {
    "bank_swap_structure": Entry(swap_at_structure, 4101,
                                 "firmware swaps at and after a structure change's apply edge"),
    "bank_swap_early": Entry(swap_before_structure, 4102,
                             "firmware swap one edge before a structure change's apply edge"),
}
