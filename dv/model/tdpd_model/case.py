# =============================================================================
# case.py : top-level case builder and writer
# =============================================================================

import json
import os
from dataclasses import asdict, dataclass

import numpy as np

from . import envelope, regmap, transmit
from .actuator import ActConfig
from .banks import Banks, WRITTEN, word, read_word
from .cfr import CfrConfig, Schedule
from .envelope import EnvConfig, EnvRegime, EnvSchedule, Reset
from .stream import LANES, expect_lines, stream_lines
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
# Envelope lines compared ahead of transmit line 0 and after the last line.
# The testbench samples the supply from the cycle of the tx command, 96 lines
# ahead of line 0. The stream starts at least 200 cycles after the last apply
# before it, so the first compared line is already in that apply's settings.
ENV_PRE_LINES = 90
ENV_POST_LINES = 5
# An apply command written at `at line` completes at the edge of line + 1 and,
# with the supervisor at the safe point and nothing to drain, is applied two
# edges later.
APPLY_COMPLETE = 1
APPLY_EDGE = 2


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
        self.last_at = None
        self.commands = ["# %s: %s" % (name, description), "# seed %d" % seed]

    def comment(self, text):
        self.commands.append("# " + text)

    def write(self, addr, data):
        self.commands.append("write %05x %08x" % (addr, data & 0xFFFFFFFF))

    def write_err(self, addr, data):
        self.commands.append("write_err %05x %08x" % (addr, data & 0xFFFFFFFF))

    def write_strb(self, addr, data, strb):
        self.commands.append("write_strb %05x %08x %x" % (addr, data & 0xFFFFFFFF, strb))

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
        self.last_at = line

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
        self.resets = []
        self.shadow_env = EnvConfig()
        self.active_env = EnvConfig()
        self.env_tables = [list(envelope.RESET_TABLE), list(envelope.RESET_TABLE)]
        self.env_checked = False
        self.env_schedule = None
        self.env_applies = []
        self.env_last_apply = None
        self.env_replaced = None
        self.env_replaced_until = None
        self.env_idle_clamped = 0
        self.env_count_read = False
        self.meta_extra = {}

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

    def _commit_apply(self, held=()):
        structure = self.shadow_act != self.active_act
        before = self.env_regime()
        self.active_act = self.shadow_act
        self.active_cfr = self.shadow_cfr
        self.env_replaced = self.active_env.bank if self.shadow_env.bank != self.active_env.bank else None
        self.active_env = self.shadow_env
        if structure:
            self.banks.structure_change(held)
        else:
            for operation in held:
                getattr(self.banks, operation)()
        after = self.env_regime()
        if self.env_checked and not self.streaming and after != before:
            self.env_idle_clamped += idle_transition_clamped(before, after)
        return structure

    def apply(self, wait=True, held=()):
        """Apply command. held names the bank operations that meet its identity load."""
        self.write(regmap.COMMAND, regmap.CMD_APPLY)
        structure = self._commit_apply(held)
        if wait:
            self.poll(regmap.STATUS, 0, regmap.STATUS_APPLY_PENDING)
            self.check_bank_status()
            if self.env_replaced is not None:
                self.comment("the replaced shaping table bank is free 20 edges after the apply")
                self.wait(envelope.SETTLE_EDGES + 4)
                self.env_release()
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
    # envelope settings and shaping tables
    # -------------------------------------------------------------------------
    def env_check(self):
        """Compare the supply stream with the model from here on."""
        if self.env_checked:
            return
        assert not self.streaming, "the supply stream is checked from before the transmit stream"
        self.env_checked = True
        self.commands.append("env_expect env_expect.txt %d" % ENV_PRE_LINES)
        self.commands.append("env_dump env_dump.txt")
        self.checks.append("env_expect")

    def env_regime(self):
        return EnvRegime(env=self.active_env, clip_enable=self.active_cfr.clip_enable,
                         clip_level=self.active_cfr.clip_level,
                         table=tuple(self.env_tables[self.active_env.bank]))

    def set_env(self, cfg, every=False):
        """Write the shadow fields that differ from the shadow (all with every)."""
        self.env_check()
        cfg.check()
        old = self.shadow_env.fields()
        for name, value in cfg.fields().items():
            if every or old[name] != value:
                self.write(envelope.SHADOW[name], value)
        self.shadow_env = cfg

    def read_env(self, active=False):
        cfg = self.active_env if active else self.shadow_env
        offset = envelope.ACTIVE_OFFSET if active else 0
        for name, value in cfg.fields().items():
            self.read(envelope.SHADOW[name] + offset, value)

    def env_writable(self, bank):
        if self.env_replaced is not None and self.env_replaced_until is not None and \
                self.last_at is not None and self.last_at > self.env_replaced_until:
            self.env_release()
        return bank not in (self.active_env.bank, self.shadow_env.bank, self.env_replaced)

    def write_env_table(self, bank, index, value, slope, strb=0xF, expect=None):
        """One table word; refused unless the bank is free. Returns whether it was taken."""
        self.env_check()
        word = envelope.table_word(value, slope)
        taken = self.env_writable(bank)
        assert expect is None or expect == taken, "the case expects the other outcome"
        addr = envelope.table_address(bank, index)
        if not taken:
            if strb == 0xF:
                self.write_err(addr, word)
            else:
                self.commands.append("write_strb_err %05x %08x %x" % (addr, word, strb))
            return False
        if strb == 0xF:
            self.write(addr, word)
            self.env_tables[bank][index] = word
        else:
            self.write_strb(addr, word, strb)
            mask = sum(0xFF << (8 * b) for b in range(4) if strb >> b & 1)
            self.env_tables[bank][index] = (self.env_tables[bank][index] & ~mask) | (word & mask)
        return True

    def load_env_table(self, bank, words):
        for index, word in enumerate(words):
            value, slope = envelope.word_parts(word)
            if self.env_tables[bank][index] != word:
                self.write_env_table(bank, index, value, slope, expect=True)

    def read_env_table(self, bank, indices):
        for index in indices:
            self.read(envelope.table_address(bank, index), self.env_tables[bank][index])

    def env_release(self):
        """The bank replaced by the last apply is free again (20 edges have passed)."""
        self.env_replaced = None
        self.env_replaced_until = None

    def env_apply_at(self, line, env=None, cfr=None, prepare=200, poll=True):
        """Apply at a transmit line, with the apply edge predicted and logged."""
        if prepare:
            self.at(max(0, line - prepare))
        if env is not None:
            self.set_env(env)
        if cfr is not None:
            self.set_cfr(cfr)
        self.at(line)
        self.commands.append("logw %05x %08x" % (regmap.COMMAND, regmap.CMD_APPLY))
        cfr_changes = self.shadow_cfr != self.active_cfr
        self._commit_apply()
        self._env_event(line)
        if cfr_changes:
            self._event(line, "apply")
        if poll:
            self.poll(regmap.STATUS, 0, regmap.STATUS_APPLY_PENDING)

    def _env_event(self, line):
        if self.env_schedule is None:
            return
        edge = line + APPLY_COMPLETE + APPLY_EDGE
        if self.env_last_apply is not None:
            edge = max(edge, self.env_last_apply + envelope.SETTLE_EDGES)
        self.env_last_apply = edge
        self.env_replaced_until = edge + envelope.SETTLE_EDGES if self.env_replaced is not None else None
        self.env_applies.append({"line": line, "complete": line + APPLY_COMPLETE, "apply": edge})
        self.env_schedule.apply.append(edge)
        self.env_schedule.regimes.append(self.env_regime())
        self.env_cfr.append(self.active_cfr)

    def read_clamped_count(self):
        """Read the clamped-code counter at the end of the case."""
        self.env_count_read = True

    def reset_at(self, line, length):
        """Reset in traffic: lines line to line + length - 1 sample rst_n low."""
        assert length >= 1 and self.streaming and not self.windows
        self.at(line)
        self.commands.append("reset %d" % length)
        reset = Reset(first=line, edge0=line + length)
        self.resets.append(reset)
        self.banks = Banks()
        self.shadow_act = self.active_act = ActConfig()
        self.shadow_cfr = self.active_cfr = CfrConfig()
        self.shadow_env = self.active_env = EnvConfig()
        self.env_tables = [list(envelope.RESET_TABLE), list(envelope.RESET_TABLE)]
        self.env_replaced = None
        self.env_last_apply = None
        if self.env_schedule is not None:
            self.env_schedule.apply.append(reset.edge0 - 1)
            self.env_schedule.regimes.append(self.env_regime())
        self.regimes.append(self.regime())
        return reset

    # -------------------------------------------------------------------------
    # stream and events
    # -------------------------------------------------------------------------
    def start_stream(self, valid, data, settle=200):
        self.valid = np.asarray(valid, bool)
        self.data = np.asarray(data)
        self.regimes = [self.regime()]
        self.env_schedule = EnvSchedule(regimes=[self.env_regime()])
        self.env_cfr = [self.active_cfr]
        self.env_last_apply = None
        self.env_replaced = None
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
        self._env_event(line)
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
        if self.resets:
            return self._run_model_resets()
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
        self._run_env_model()
        return results

    def _run_model_resets(self):
        """Transmit output with resets in traffic, one regime on each side of them.

        A line sampled in reset or in the first cycle after it is not taken,
        and a beat that is in the pipeline at a reset edge is lost.
        """
        assert len(self.regimes) == 1 + len(self.resets) and not self.windows
        lines = len(self.valid)
        taken = self.valid.copy()
        for reset in self.resets:
            taken[reset.first:reset.edge0 + 1] = False
        out_valid = np.zeros(lines, bool)
        out_data = np.zeros((lines, LANES), np.complex128)
        starts = [0] + [reset.edge0 + 1 for reset in self.resets]
        ends = [reset.first for reset in self.resets] + [lines]
        results = []
        for start, end, regime in zip(starts, ends, self.regimes):
            segment = np.zeros(lines, bool)
            segment[start:end] = True
            result = transmit.run(taken & segment, self.data, regime)
            results.append(result)
            out_valid[start:end] = result.valid[start:end]
            out_data[start:end] = result.data[start:end]
        line = np.arange(lines)
        for reset in self.resets:
            lost = (line + transmit.LATENCY - 1 >= reset.first) & (line < reset.edge0)
            out_valid[lost] = False
            out_data[lost] = 0
        self.results = results
        self.expect = (out_valid, out_data, np.ones(lines, bool))
        self._run_env_model(taken=taken)
        return results

    def env_clip_input(self, taken=None):
        """v over the stream lines, from the CFR model of each apply and reset segment."""
        valid = self.valid if taken is None else taken
        lines = len(valid)
        if not self.resets:
            schedule = Schedule(configs=list(self.env_cfr), apply=[e["apply"] for e in self.env_applies])
            return envelope.clip_input(valid, self.data, schedule)
        v = np.zeros((lines, LANES), np.complex128)
        starts = [0] + [reset.edge0 + 1 for reset in self.resets]
        ends = [reset.first for reset in self.resets] + [lines]
        for start, end, regime in zip(starts, ends, self.regimes):
            segment = np.zeros(lines, bool)
            segment[start:end] = True
            v[start:end] = envelope.clip_input(valid & segment, self.data, regime.cfr)[start:end]
        return v

    def _run_env_model(self, taken=None):
        if not self.env_checked:
            return
        assert not self.env_applies or not any(any(c.stage_enable) for c in self.env_cfr), \
            "an apply under traffic with peak cancellation on waits for a drain"
        lines = len(self.valid)
        first = -ENV_PRE_LINES
        count = ENV_PRE_LINES + lines + ENV_POST_LINES
        v = np.zeros((count, LANES), np.complex128)
        v[ENV_PRE_LINES:ENV_PRE_LINES + lines] = self.env_clip_input(taken)
        result = envelope.run(v, self.env_schedule, first_line=first, resets=self.resets)
        self.env_v = v
        self.env_result = result
        self.env_expect = (result.valid, result.codes, np.ones(count, bool))
        self.figures["env lines"] = count
        self.figures["env clamped beats"] = int(result.clamped.sum())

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
        if self.env_count_read:
            assert self.env_checked
            for regime in (self.env_schedule.regimes[0], self.env_schedule.regimes[-1]):
                idle = envelope.run(np.zeros((4, LANES)), EnvSchedule(regimes=[regime]))
                assert not idle.clamped.any(), "an idle code outside the stream is clamped"
            value = self.env_idle_clamped + int(self.env_result.clamped.sum())
            self.read(envelope.STAT_COUNT_CLAMPED, value)
            self.figures["clamped-code count"] = value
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
        if self.env_checked:
            env_valid, env_codes, env_compare = self.env_expect
            with open(os.path.join(outdir, "env_expect.txt"), "w") as handle:
                handle.write("\n".join(envelope.expect_lines(env_valid, env_codes, env_compare)) + "\n")
            arrays["env_v"] = self.env_v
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
        if self.env_checked:
            meta["env"] = {
                "first_line": -ENV_PRE_LINES,
                "regimes": [env_regime_dict(r) for r in self.env_schedule.regimes],
                "apply": list(self.env_schedule.apply),
                "applies": self.env_applies,
                "resets": [asdict(r) for r in self.resets],
            }
        meta.update(self.meta_extra)
        with open(os.path.join(outdir, "case.json"), "w") as handle:
            json.dump(meta, handle, indent=1)


def idle_transition_clamped(before, after, lines=128):
    """Clamped beats of an apply taken on zero input, which must settle unclamped.

    The apply edge puts the first group of v in the new settings half way
    through the lines, so that both settings settle on either side.
    """
    schedule = EnvSchedule(regimes=[before, after], apply=[lines // 2 + envelope.CLIP_LOAD])
    result = envelope.run(np.zeros((lines, LANES)), schedule)
    assert not result.clamped[:8].any() and not result.clamped[-8:].any(), \
        "the idle code of the settings before or after an apply is clamped"
    return int(result.clamped.sum())


def env_regime_dict(regime):
    return {"env": asdict(regime.env), "clip_enable": bool(regime.clip_enable),
            "clip_level": int(regime.clip_level), "table": [int(w) for w in regime.table]}


def env_schedule_from(meta):
    entry = meta["env"]
    regimes = [EnvRegime(env=EnvConfig.from_dict(r["env"]), clip_enable=r["clip_enable"],
                         clip_level=r["clip_level"], table=tuple(r["table"])) for r in entry["regimes"]]
    resets = [Reset(**r) for r in entry["resets"]]
    return EnvSchedule(regimes=regimes, apply=list(entry["apply"])), resets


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

