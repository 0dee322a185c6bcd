# =============================================================================
# regmap.py : APB addresses and fields, read from the register map
# =============================================================================

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..", "sw"))

import gen_regs  # noqa: E402

# The names are those of sw/tdpd_regs.h without TDPD_, except that a register
# name gives the absolute APB address, window base included, and that each
# event EVENT_x also has IRQ_x, its bit in its IRQ_STATUS word.
MAP = gen_regs.load()

_ARRAYS = {}


def _names():
    names = dict(MAP.symbols)
    for reg in MAP.registers:
        base = MAP.windows[reg.window]
        if reg.count == 1:
            names[reg.symbol] = base + reg.offset
        else:
            _ARRAYS[reg.symbol] = reg
            for index in range(reg.count if reg.count <= gen_regs.SMALL_ARRAY else 0):
                names["%s%d" % (reg.symbol, index)] = MAP.address(reg, index)
    for symbol, window, event, _, _ in MAP.events:
        irq_name = "IRQ_" + symbol[len("EVENT_"):]
        assert irq_name not in names, irq_name
        names[irq_name] = irq_bit(window, event)
    return names


def irq_bit(window, event):
    return 1 << (8 * (window % 4) + event)


def address(symbol, index=0):
    """Absolute address of entry index of a register array."""
    return MAP.address(_ARRAYS[symbol], index)


def slot_address(bank, slot, imaginary=False):
    return address("BANK%d_%s" % (bank, "IM" if imaginary else "RE"), slot)


NAMES = _names()

# names of the earlier hand-written map
_ALIASES = {
    "CMD_START":           "COMMAND_START",
    "CMD_STOP":            "COMMAND_STOP",
    "CMD_COLD_START":      "COMMAND_COLD_START",
    "CMD_SWAP":            "COMMAND_SWAP",
    "CMD_CLEAR_TRIP":      "COMMAND_CLEAR_TRIP",
    "CMD_APPLY":           "COMMAND_APPLY",
    "ACT_BASE":            "WIN_ACT",
    "CFR_BASE":            "WIN_CFR",
    "BANK_BASE":           "WIN_COEF",
    "BANK_COPY":           "BANK_CONTROL_COPY",
    "FLAG_ACTIVE":         "BANK_FLAG_ACTIVE",
    "FLAG_PROTECTED":      "BANK_FLAG_PROTECTED",
    "FLAG_RUNNING":        "BANK_FLAG_RUNNING",
    "BANK_EVENT_REFUSED":  "IRQ_BANK_REFUSED",
    "BANK_EVENT_CHANGED":  "IRQ_BANK_CHANGED",
    "ACT_CLEAR_SAT":       "ACT_CONTROL_CLEAR_SAT",
    "ACT_AT_UNITY":        "ACT_STATUS_AT_UNITY",
    "ACT_OUT_BANK":        "ACT_STATUS_OUT_BANK",
    "ACT_EVENT_SATURATED": "IRQ_ACT_SATURATED",
}
NAMES.update({alias: NAMES[name] for alias, name in _ALIASES.items()})
globals().update(NAMES)
