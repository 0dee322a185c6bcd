# =============================================================================
# common.py : shared steps of the top-level cases
# =============================================================================

from dataclasses import dataclass
from typing import Callable

from tdpd_model import regmap
from tdpd_model.actuator import ActConfig
from tdpd_model.case import Case


@dataclass
class Entry:
    build: Callable
    seed: int
    description: str


def install(case, cfg, coef, readback=4):
    """Apply the structure, load the set into the shadow and swap it in.

    The structure goes first, because an apply that changes it puts the
    identity set on air and would replace a set loaded before it.
    """
    if cfg != case.active_act:
        case.comment("structure %s" % (cfg,))
        case.set_act(cfg)
        case.apply()
    case.comment("load the shadow bank %d" % case.banks.shadow)
    bank = case.banks.shadow
    case.load_shadow(coef)
    slots = sorted(set(case.rng.choice(len(coef), readback, replace=False).tolist()) | {0})
    case.read_back(bank, slots)
    case.comment("swap it in")
    case.swap()


def new_case(name, seed, description):
    case = Case(name, seed, description)
    case.read(regmap.ID, 0x54445044)
    case.read(regmap.LATENCY, 94)
    return case


def cycle_configs():
    """Structures that together take every order, memory, lag, lead and cross order."""
    table = [
        # order memory lag lead cross
        (1, 0, 0, 0, 1),
        (1, 7, 4, 4, 1),
        (2, 1, 1, 0, 1),
        (3, 2, 0, 1, 2),
        (4, 3, 2, 3, 3),
        (5, 4, 3, 2, 4),
        (6, 5, 4, 4, 5),
        (7, 6, 1, 2, 6),
        (8, 7, 2, 1, 7),
        (9, 0, 3, 4, 3),
        (10, 1, 4, 0, 7),
        (11, 2, 0, 3, 5),
        (12, 3, 1, 4, 2),
        (13, 7, 4, 4, 7),
        (13, 0, 0, 0, 1),
        # a cross order above P - 1 acts as P - 1, and P = 1 has no cross terms
        (3, 1, 2, 2, 7),
        (1, 3, 2, 1, 7),
    ]
    return [ActConfig(*row).check() for row in table]

