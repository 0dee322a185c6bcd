# =============================================================================
# refusals.py : refused bank and configuration writes
# =============================================================================

import numpy as np

from tdpd_model import coefsets, regmap, stimulus
from tdpd_model.actuator import ActConfig, identity_set
from tdpd_model.banks import REFUSED_ACTIVE, WRITTEN, word

from .common import Entry, install, new_case

BANK_REFUSED_EVENT = 1 << 24

# SUP_STATUS fields
SUP_RUNNING = 1 << 8
SUP_SAFE = 1 << 9
SUP_STATE = 0x1F << 16


def refused_slot_write(case, bank, slot, value):
    outcome = case.banks.write(bank, slot, 0, value)
    assert outcome == REFUSED_ACTIVE
    case.write_err(regmap.slot_address(bank, slot), word(value))


def bank_refusals(name, seed):
    case = new_case(name, seed, "writes refused on the active bank, unmapped slots and bad config values")
    rng = case.rng
    cfg = ActConfig(6, 3, 1, 2, 3)
    set_a = coefsets.random_small(rng)
    install(case, cfg, set_a)
    active = case.banks.active
    shadow = case.banks.shadow

    case.comment("refusal flag, event and interrupt")
    case.write(regmap.IRQ_STATUS0, 0xFFFFFFFF)
    case.write(regmap.BANK_FLAGS, 0xF)
    case.read(regmap.BANK_FLAGS, 0, 0xF)
    case.write(regmap.IRQ_ENABLE0, BANK_REFUSED_EVENT)
    case.irq(0)
    refused_slot_write(case, active, 0, 0)
    case.read(regmap.BANK_FLAGS, regmap.FLAG_ACTIVE, 0xF)
    case.read(regmap.IRQ_STATUS0, BANK_REFUSED_EVENT | regmap.IRQ_ACCESS_ERROR,
              BANK_REFUSED_EVENT | regmap.IRQ_ACCESS_ERROR)
    case.irq(1)
    case.write(regmap.BANK_FLAGS, regmap.FLAG_ACTIVE)
    case.read(regmap.BANK_FLAGS, 0, 0xF)
    case.write(regmap.IRQ_STATUS0, 0xFFFFFFFF)
    case.read(regmap.IRQ_STATUS0, 0, BANK_REFUSED_EVENT)
    case.wait(2)
    case.irq(0)
    case.write(regmap.IRQ_ENABLE0, 0)

    case.comment("unmapped and misaligned bank words")
    case.write_err(regmap.slot_address(shadow, 160), 1)
    case.read_err(regmap.slot_address(shadow, 160))
    case.write_err(regmap.slot_address(shadow, 3) + 2, 1)
    case.write_err(regmap.BANK_BASE + 0x9000, 1)
    case.read(regmap.BANK_FLAGS, 0, 0xF)

    case.comment("configuration values out of range keep the shadow value")
    for addr, value in ((regmap.ACT_ORDER, 0), (regmap.ACT_ORDER, 14), (regmap.ACT_LAG, 5),
                        (regmap.ACT_LEAD, 5), (regmap.ACT_CROSS_ORDER, 0)):
        case.write_err(addr, value)
    case.read(regmap.ACT_ORDER, cfg.order)
    case.read(regmap.ACT_LAG, cfg.lag)
    case.read(regmap.ACT_LEAD, cfg.lead)
    case.read(regmap.ACT_CROSS_ORDER, cfg.cross_order)

    case.comment("the second set into the shadow, with refused writes to the active bank under traffic")
    set_b = coefsets.random_small(rng)
    case.load_shadow(set_b)
    lines = 12000
    valid = stimulus.gap_pattern(rng, lines, gap_probability=0.001)
    data = stimulus.with_garbage(rng, valid, stimulus.ofdm_lines(rng, lines, -10.0))
    case.start_stream(valid, data)
    case.at(1000)
    for slot in cfg.enabled_slots():
        refused_slot_write(case, active, slot, int(rng.integers(-1 << 17, 1 << 17)))
    case.read(regmap.BANK_FLAGS, regmap.FLAG_ACTIVE, 0xF)
    case.read_back(active, cfg.enabled_slots()[:8])
    case.end_stream()

    case.comment("after the stream: swap, then the old active bank is writable")
    case.swap()
    case.write(regmap.BANK_FLAGS, 0xF)
    refused_slot_write(case, case.banks.active, 5, 77)
    case.load_shadow(set_a, slots=[0, 1, 2])
    case.read_back(case.banks.shadow, [0, 1, 2])

    case.comment("copy of the active bank into the shadow")
    case.write(regmap.BANK_CONTROL, regmap.BANK_COPY)
    case.banks.copy()
    case.read_back(case.banks.shadow, list(range(0, 160, 7)))
    case.read(regmap.BANK_FLAGS, regmap.FLAG_ACTIVE, 0xF)

    case.comment("a structure change writes the identity into the shadow and swaps it in")
    case.set_act(ActConfig(4, 1, 0, 0, 1))
    case.apply()
    assert np.array_equal(case.banks.active_set(), identity_set())
    case.read_back(case.banks.active, list(range(0, 160, 9)))

    case.comment("slot writes and copies are refused while adaptation runs")
    shadow = case.banks.shadow
    case.write(regmap.BANK_FLAGS, 0xF)
    case.write(regmap.COMMAND, regmap.CMD_START)
    case.poll(regmap.SUP_STATUS, SUP_RUNNING, SUP_RUNNING)
    case.write_err(regmap.slot_address(shadow, 1), 0x123)
    case.read(regmap.BANK_FLAGS, regmap.FLAG_RUNNING, 0xF)
    case.write_err(regmap.BANK_CONTROL, regmap.BANK_COPY)
    case.read(regmap.BANK_FLAGS, regmap.FLAG_RUNNING, 0xF)
    case.read_back(shadow, [1])
    case.write(regmap.COMMAND, regmap.CMD_STOP)
    case.poll(regmap.SUP_STATUS, SUP_SAFE, SUP_STATE | SUP_RUNNING | SUP_SAFE, 3000)
    case.write(regmap.BANK_FLAGS, 0xF)
    assert case.banks.write(shadow, 1, 0, 0x123) == WRITTEN
    case.write(regmap.slot_address(shadow, 1), 0x123)
    case.read_back(shadow, [1])
    case.read(regmap.BANK_FLAGS, 0, 0xF)
    case.comment("the protected-shadow row needs a committed learned set and is not reached here")
    return case


CASES = {
    "bank_refusals": Entry(bank_refusals, 4001, "refused writes on the active bank and bad config values"),
}
