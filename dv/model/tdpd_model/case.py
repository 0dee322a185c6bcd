# =============================================================================
# case.py : top-level case builder and writer
# =============================================================================

import json
import os
from dataclasses import asdict, dataclass

import numpy as np

from . import regmap, transmit
from .actuator import ActConfig
from .banks import Banks, WRITTEN, word, read_word
from .cfr import CfrConfig
from .stream import expect_lines, stream_lines
from .transmit import Regime

# Lines of the transmit stream around an event at line N in which the switch
# may fall. Lines sampled up to 94 cycles before the command are still in the
# pipeline, and the command itself takes a few APB cycles.
WINDOW_BEFORE = 100
WINDOW_AFTER = 60
# Extra lines around a window whose output depends on samples on both sides
CONTEXT_BEFORE = 3
CONTEXT_AFTER = 2
# Cycles budgeted per APB write to a unit window when scheduling under traffic
WRITE_BUDGET = 12


@dataclass
class Window:
    line: int
    lo: int
    hi: int
    note: str


class CommandFile:
    """Lines of the command file of a case, headed by its name and seed."""

    def __init__(self, name, seed, description):
        self.name = name
        self.seed = seed
        self.description = description
        self.commands = ["# %s: %s" % (name, description), "# seed %d" % seed]

    def comment(self, text):
        self.commands.append("# " + text)

    def write(self, addr, data):
        self.commands.append("write %05x %08x" % (addr, data & 0xFFFFFFFF))

    def write_err(self, addr, data):
        self.commands.append("write_err %05x %08x" % (addr, data & 0xFFFFFFFF))

    def read(self, addr, data, mask=0xFFFFFFFF):
        self.commands.append("read %05x %08x %08x" % (addr, data & mask, mask))

    def read_err(self, addr):
        self.commands.append("read_err %05x" % addr)

    def poll(self, addr, data, mask, cycles=2000):
        self.commands.append("poll %05x %08x %08x %d" % (addr, data & mask, mask, cycles))

    def log(self, addr):
        self.commands.append("log %05x" % addr)

    def logw(self, addr, data):
        self.commands.append("logw %05x %08x" % (addr, data & 0xFFFFFFFF))

    def wait(self, cycles):
        self.commands.append("wait %d" % cycles)

    def at(self, line):
        self.commands.append("at %d" % line)

    def irq(self, value):
        self.commands.append("irq %d" % value)


class Case(CommandFile):
    def __init__(self, name, seed, description):
        super().__init__(name, seed, description)
        self.rng = np.random.default_rng(seed)
        self.banks = Banks()
        self.shadow_act = ActConfig()
        self.active_act = ActConfig()
        self.shadow_cfr = CfrConfig()
        self.active_cfr = CfrConfig()
        self.valid = None
        self.data = None
        self.regimes = []
        self.windows = []
        self.checks = ["expect"]
        self.figures = {}
        self.streaming = False
        self.counter_reads = []

    # -------------------------------------------------------------------------
    # configuration and banks
    # -------------------------------------------------------------------------
    def set_act(self, cfg):
        cfg.check()
        self.write(regmap.ACT_ORDER, cfg.order)
        self.write(regmap.ACT_MEMORY, cfg.memory)
        self.write(regmap.ACT_LAG, cfg.lag)
        self.write(regmap.ACT_LEAD, cfg.lead)
        self.write(regmap.ACT_CROSS_ORDER, cfg.cross_order)
        self.shadow_act = cfg

    def set_cfr(self, cfg):
        self.write(regmap.CFR_A_ENABLE, int(cfg.stage_enable[0]))
        self.write(regmap.CFR_A_THRESHOLD, cfg.stage_threshold[0])
        self.write(regmap.CFR_B_ENABLE, int(cfg.stage_enable[1]))
        self.write(regmap.CFR_B_THRESHOLD, cfg.stage_threshold[1])
        self.write(regmap.CLIP_ENABLE, int(cfg.clip_enable))
        self.write(regmap.CLIP_LEVEL, cfg.clip_level)
        self.shadow_cfr = cfg

    def _commit_apply(self):
        structure = self.shadow_act != self.active_act
        self.active_act = self.shadow_act
        self.active_cfr = self.shadow_cfr
        if structure:
            self.banks.structure_change()
        return structure

    def apply(self, wait=True):
        self.write(regmap.COMMAND, regmap.CMD_APPLY)
        structure = self._commit_apply()
        if wait:
            self.poll(regmap.STATUS, 0, regmap.STATUS_APPLY_PENDING)
            self.check_bank_status()
        return structure

    def check_bank_status(self):
        banks = self.banks
        status = (banks.active << 8) | (banks.last_good << 9) | (int(banks.active == banks.last_good) << 10)
        self.read(regmap.STATUS, status, 0x700)
        self.read(regmap.BANK_STATUS, banks.status(), 0x7)

    def load_shadow(self, coef, slots=None, upper_noise=True):
        """Write slot pairs into the shadow bank. Bits [31:18] of the data carry noise."""
        bank = self.banks.shadow
        slots = range(len(coef)) if slots is None else slots
        count = 0
        for slot in slots:
            for part in (0, 1):
                value = int(coef[slot][part])
                data = word(value)
                if upper_noise:
                    data |= int(self.rng.integers(0, 1 << 14)) << 18
                outcome = self.banks.write(bank, slot, part, value)
                assert outcome == WRITTEN, outcome
                self.write(regmap.slot_address(bank, slot, part == 1), data)
                count += 1
        return count

    def read_back(self, bank, slots):
        for slot in slots:
            for part in (0, 1):
                value = self.banks.sets[bank][slot, part]
                self.read(regmap.slot_address(bank, slot, part == 1), read_word(value))

    def swap(self, wait=True):
        self.write(regmap.COMMAND, regmap.CMD_SWAP)
        self.banks.swap()
        if wait:
            self.poll(regmap.STATUS, self.banks.active << 8, regmap.STATUS_ACTIVE_BANK)
            self.check_bank_status()

    def regime(self):
        return Regime(coef=self.banks.active_set(), act=self.active_act, cfr=self.active_cfr)

    # -------------------------------------------------------------------------
    # stream and events
    # -------------------------------------------------------------------------
    def start_stream(self, valid, data, settle=200):
        self.valid = np.asarray(valid, bool)
        self.data = np.asarray(data)
        self.regimes = [self.regime()]
        self.wait(settle)
        self.commands.append("expect expect.txt")
        self.commands.append("dump dump.txt")
        self.commands.append("tx tx.txt")
        self.streaming = True

    def _event(self, line, note):
        window = Window(line=line, lo=max(0, line - WINDOW_BEFORE), hi=line + WINDOW_AFTER, note=note)
        if self.windows:
            assert window.lo - CONTEXT_BEFORE > self.windows[-1].hi + CONTEXT_AFTER, "events too close"
        self.windows.append(window)
        self.regimes.append(self.regime())

    def swap_at(self, line):
        self.at(line)
        self.swap(wait=False)
        self._event(line, "swap")
        self.poll(regmap.STATUS, self.banks.active << 8, regmap.STATUS_ACTIVE_BANK)

    def apply_at(self, line, act=None, cfr=None, prepare=200):
        self.at(max(0, line - prepare))
        if act is not None:
            self.set_act(act)
        if cfr is not None:
            self.set_cfr(cfr)
        self.at(line)
        self.apply(wait=False)
        self._event(line, "apply")
        self.poll(regmap.STATUS, 0, regmap.STATUS_APPLY_PENDING)

    def load_shadow_at(self, line, coef, slots=None):
        """Load the shadow under traffic; returns the first line by which the writes are done."""
        self.at(line)
        writes = self.load_shadow(coef, slots)
        return line + writes * WRITE_BUDGET

    def end_stream(self, settle=200):
        self.at(len(self.valid) - 1)
        self.wait(settle)
        self.read(regmap.ACT_STATUS, self.banks.active << 3, regmap.ACT_OUT_BANK)

    # -------------------------------------------------------------------------
    # model
    # -------------------------------------------------------------------------
    def run_model(self):
        lines = len(self.valid)
        results = [transmit.run(self.valid, self.data, regime) for regime in self.regimes]
        out_valid = self.valid.copy()
        out_data = np.zeros_like(results[0].data)
        compare = np.ones(lines, bool)
        owner = np.zeros(lines, np.int64)
        for index, window in enumerate(self.windows):
            owner[window.hi:] = index + 1
            compare[max(0, window.lo - CONTEXT_BEFORE):window.hi + CONTEXT_AFTER] = False
        for index, result in enumerate(results):
            mine = owner == index
            out_data[mine] = result.data[mine]
        self.results = results
        self.expect = (out_valid, out_data, compare)
        return results

    def finish(self):
        self.run_model()
        if self.counter_reads:
            assert not self.windows, "counters are read only with static settings"
            result = self.results[0]
            for addr, kind in self.counter_reads:
                if kind == "saturation":
                    value = transmit.saturation_count(result)
                    event = regmap.ACT_EVENT_SATURATED if value else 0
                    self.read(regmap.IRQ_STATUS0, event, regmap.ACT_EVENT_SATURATED)
                elif kind == "clip":
                    value = int(result.clipped.sum())
                else:
                    value = int(result.over[0 if kind == "over_a" else 1].sum())
                self.read(addr, value)
                self.figures[kind + " count"] = value
        self.commands.append("end")

    def write_folder(self, outdir):
        os.makedirs(outdir, exist_ok=True)
        valid, data, compare = self.expect
        with open(os.path.join(outdir, "cmd.txt"), "w") as handle:
            handle.write("\n".join(self.commands) + "\n")
        with open(os.path.join(outdir, "tx.txt"), "w") as handle:
            handle.write("\n".join(stream_lines(self.valid, self.data)) + "\n")
        with open(os.path.join(outdir, "expect.txt"), "w") as handle:
            handle.write("\n".join(expect_lines(valid, data, compare)) + "\n")
        arrays = {"valid": self.valid, "data": self.data}
        for index, regime in enumerate(self.regimes):
            arrays["coef%d" % index] = regime.coef
        np.savez_compressed(os.path.join(outdir, "model.npz"), **arrays)
        meta = {
            "name": self.name,
            "seed": self.seed,
            "description": self.description,
            "checks": self.checks,
            "figures": self.figures,
            "regimes": [{"act": asdict(r.act), "cfr": asdict(r.cfr), "gain": r.gain} for r in self.regimes],
            "windows": [asdict(w) for w in self.windows],
            "context": [CONTEXT_BEFORE, CONTEXT_AFTER],
        }
        with open(os.path.join(outdir, "case.json"), "w") as handle:
            json.dump(meta, handle, indent=1)


def load_regimes(outdir):
    """Regimes and windows of a written case folder."""
    with open(os.path.join(outdir, "case.json")) as handle:
        meta = json.load(handle)
    arrays = np.load(os.path.join(outdir, "model.npz"))
    regimes = []
    for index, entry in enumerate(meta["regimes"]):
        cfr = entry["cfr"]
        regimes.append(Regime(coef=arrays["coef%d" % index],
                              act=ActConfig(**entry["act"]),
                              cfr=CfrConfig.from_dict(cfr),
                              gain=entry["gain"]))
    windows = [Window(**w) for w in meta["windows"]]
    return meta, arrays, regimes, windows

