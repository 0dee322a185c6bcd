# =============================================================================
# loop_cases.py : closed-loop adaptation cases at the top level
# =============================================================================

import json
import os
from dataclasses import asdict, dataclass, field

import numpy as np

from tdpd_model import (cfr, envelope, etplant, loopcheck, obs, ofdm, regmap, supervisor,
                        transmit, twin)
from tdpd_model.actuator import ActConfig, identity_set
from tdpd_model.case import CommandFile
from tdpd_model.cfr import CfrConfig
from tdpd_model.obs import ObsSettings
from tdpd_model.stream import LANES, beat_hex, expect_lines

from .common import Entry
from .cfr_cases import papr_settings
from .stat_cases import oob_configure, oob_measure

# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------
IRQ_STATUS1 = regmap.IRQ_STATUS1
IRQ_STATUS3 = regmap.IRQ_STATUS3

CAP_LENGTH_K = regmap.CAP_LENGTH_K
CAP_POWER_LOW = regmap.CAP_POWER_LOW
CAP_LOOP_DELAY = regmap.CAP_LOOP_DELAY
ALIGN_WINDOW = regmap.ALIGN_WINDOW
ENG_PA_ORDER = regmap.ENG_PA_ORDER
ENG_PA_MEMORY = regmap.ENG_PA_MEMORY
SUP_MODE = regmap.SUP_MODE
SUP_PA_NMSE_LIMIT = regmap.SUP_PA_NMSE_LIMIT
SUP_DIVERGENCE_MARGIN = regmap.SUP_DIVERGENCE_MARGIN
SUP_RETRY_INTERVAL = regmap.SUP_RETRY_INTERVAL
SUP_ROLLBACK_LIMIT = regmap.SUP_ROLLBACK_LIMIT
SUP_RECHECK_MARGIN = regmap.SUP_RECHECK_MARGIN
SUP_ACCEPT_LEVEL = regmap.SUP_ACCEPT_LEVEL

SUP_STATUS = regmap.SUP_STATUS
SUP_PASS_TIMEOUT = regmap.SUP_PASS_TIMEOUT
SUP_CYCLES = regmap.SUP_CYCLES
SUP_ACCEPTED = regmap.SUP_ACCEPTED
SUP_COMMITS = regmap.SUP_COMMITS
SUP_ROLLBACKS = regmap.SUP_ROLLBACKS
SUP_FREEZES = regmap.SUP_FREEZES
SUP_TIMEOUTS = regmap.SUP_TIMEOUTS
SUP_PA_NMSE = regmap.SUP_PA_NMSE
SUP_RECHECKS = regmap.SUP_RECHECKS

RUNNING = regmap.SUP_STATUS_RUNNING
FROZEN = regmap.SUP_STATUS_FROZEN
PA_READY = regmap.SUP_STATUS_PA_READY
STATE_SHIFT = regmap.SUP_STATUS_STATE_SHIFT
STATE_MASK = regmap.SUP_STATUS_STATE_MASK
REASON_SHIFT = 24
REASON_MASK = 0x7 << REASON_SHIFT
TIMEOUT_MASK = regmap.SUP_STATUS_TIMEOUT_MASK

STATE_STOPPED = regmap.SUP_STATE_STOPPED
STATE_IDLE = regmap.SUP_STATE_IDLE
STATE_CHAR_PASS = 9

FREEZE_OVERRANGE = regmap.FREEZE_OVERRANGE
FREEZE_LOW_POWER = regmap.FREEZE_LOW_POWER
FREEZE_ALIGN = regmap.FREEZE_ALIGN
FREEZE_ABORT = regmap.FREEZE_ABORT

MODE_CHAR = regmap.MODE_CHAR
MODE_LEARN = regmap.MODE_LEARN

# supervisor events in byte 3 of IRQ_STATUS1
EVENT_FROZEN = regmap.IRQ_SUP_FROZEN
EVENT_ROLLED_BACK = regmap.IRQ_SUP_ROLLED_BACK
EVENT_ACCEPTED = regmap.IRQ_SUP_ACCEPTED
EVENT_TIMEOUT = regmap.IRQ_SUP_TIMEOUT
# PA characterization done (window 4, byte 0) and alignment fail (window 6, byte 2)
EVENT_PACHAR_DONE = regmap.IRQ_PACHAR_DONE
EVENT_ALIGN_FAIL = 1 << 17
# capture done (window 12, byte 0 of IRQ_STATUS3)
EVENT_CAPTURE_DONE = regmap.IRQ_CAP_DONE
EVENT_CAPTURE_ABORT = regmap.IRQ_CAP_ABORT

PACHAR_BASE = regmap.WIN_PACHAR
PACHAR_STATUS = regmap.PACHAR_STATUS
PACHAR_ERR_LO = regmap.PACHAR_ERR_LO
PACHAR_ERR_HI = regmap.PACHAR_ERR_HI
PACHAR_REF_LO = regmap.PACHAR_REF_LO
PACHAR_REF_HI = regmap.PACHAR_REF_HI
PACHAR_STEP = PACHAR_BASE + 0x2000
LEARN_STEP = 0x50000 + 0x2000

# -----------------------------------------------------------------------------
# Loop settings
# -----------------------------------------------------------------------------
RMS_DBFS = -12.0
# A clip closer to the RMS raises the input's own adjacent-channel power
# (-42.9 dBc at 7.5 dB), which would cap the improvement the loop can show.
PAPR_DB = 9.0
CLIP_LEVEL = int(round(ofdm.FULL_SCALE * 10 ** ((RMS_DBFS + PAPR_DB) / 20)))
LOOP_CFR = CfrConfig(stage_enable=(True, True), stage_threshold=(CLIP_LEVEL, CLIP_LEVEL),
                     clip_enable=True, clip_level=CLIP_LEVEL)

# Observation path delay of 175.25 samples; u to the observation is 88 more.
PATH_DELAY_CYCLES = 43
PATH_DELAY_SAMPLES = 3
PATH_FRACTION = 0.25
LOOP_DELAY = 260

SNR_DB = 60.0
CAPTURE_K = 16
BLOCK = 1024 * CAPTURE_K - 528

# Sample periods of the engines and the correlation bound, from the Estimation
# engines and Alignment sections.
SEGMENT_LINES = 1 << 18
SETTLE_LINES = 3000


def db_word(value_db):
    """NMSE in dB as the signed 8.8 register value."""
    return int(round(value_db * 256)) & 0xFFFF


def nmse_bucket(low_db, high_db):
    """Mask and value of a read that holds exactly the NMSE words in [low, high) dB.

    The range must be aligned to a power of two in units of 1/256 dB, so
    that one masked compare covers it.
    """
    low = int(round(low_db * 256))
    high = int(round(high_db * 256))
    span = high - low
    assert span > 0 and span & (span - 1) == 0 and low % span == 0, (low_db, high_db)
    mask = (0xFFFFFFFF ^ (span - 1)) & 0xFFFFFFFF
    return low & 0xFFFFFFFF, mask


def pa_groups(order, memory):
    return len({(13 * m + p) // 8 for m in range(memory + 1) for p in range(order)})


def char_pass_cycles(order, memory, block=BLOCK):
    return (pa_groups(order, memory) + 16) * block + 11


# The learning engine is specified at 23.7 cycles per sample with actuator and
# PA model both of order 13, memory 3, and budgeted at 24. Both engines take
# every tuple of a learning pass together, so the slower one sets the pace.
LEARN_PERIOD_13_3 = 24


def learn_pass_cycles(act_order, act_memory, order, memory, block=BLOCK):
    """Block of B samples in N + M_pa + 8 periods, then the 162-cycle write-back."""
    assert (act_order, act_memory, order, memory) == (13, 3, 13, 3), "no period for this size"
    period = max(LEARN_PERIOD_13_3, pa_groups(order, memory) + 16)
    return period * (block + memory + 8) + 162


def capture_cycles(length_k=CAPTURE_K):
    return 1024 * length_k // 4 + 200


def evaluate_cycles(block=BLOCK, window=4096):
    """17 correlation passes of W samples and the checks, then the stream."""
    return 17 * min(window, block) + 12000 + block + 100


@dataclass
class LoopSettings:
    pa: int = obs.PA_WH
    pa_order: int = 13
    pa_memory: int = 3
    act: ActConfig = field(default_factory=ActConfig)
    length_k: int = CAPTURE_K
    window: int = 4096
    pa_limit_db: float = -32.0
    pa_steps: tuple = ()
    learn_steps: tuple = ()
    pass_timeout: int = 0x00100000
    retry: int = 20000
    margin_db: float = 1.0
    rollback_limit: int = 4
    recheck_db: float = 6.0
    accept_db: float = -128.0
    delay_shift: int = 0
    cfr: CfrConfig = LOOP_CFR
    obs_decimation: int = 0


def path_settings(pa, **changes):
    values = dict(pa=pa, delay_cycles=PATH_DELAY_CYCLES, delay_samples=PATH_DELAY_SAMPLES,
                  fraction=PATH_FRACTION, snr=SNR_DB, signal_dbfs=RMS_DBFS)
    values.update(changes)
    return ObsSettings(**values)


def loop_stimulus(seed, lines):
    """Consecutive OFDM segments of one 100 MHz carrier at the loop RMS, every line valid."""
    rng = np.random.default_rng(seed)
    segment = ofdm.to_fixed(ofdm.nr_ofdm(SEGMENT_LINES * LANES, rng), RMS_DBFS)
    return segment.reshape(-1, LANES), lines


def pa_steps(samples, order):
    """Step exponents of a memoryless PA model per order, as the float twin sets them."""
    steps = twin.normalized_steps(samples, twin.Structure(order, 0), 0.5, twin.PA_STEP_RANGE)
    return tuple(int(k) for k in steps)


def float_lms(h, phi, z, mu):
    """Strict complex LMS, one update per sample; returns the error energy."""
    energy = 0.0
    for n in range(z.size):
        e = z[n] - phi[n] @ h
        h += mu * e * np.conj(phi[n])
        energy += e.real * e.real + e.imag * e.imag
    return energy


def mp_basis(x, order, memory):
    """Columns 13 m + p order: x(n - m) |x(n - m)|^p, zero before the block."""
    columns = []
    for m in range(memory + 1):
        shifted = np.concatenate([np.zeros(m, complex), x[:x.size - m]])
        for p in range(order):
            columns.append(shifted * np.abs(shifted) ** p)
    return np.stack(columns, axis=1)


# -----------------------------------------------------------------------------
# Case builder
# -----------------------------------------------------------------------------
class LoopCase(CommandFile):
    """Commands over one long transmit stream of tiled OFDM segments.

    The output is compared line by line wherever the active set is known
    from the commands, which is every line of a characterize-only case and
    the lines before the first possible commit of a learn case.
    """

    def __init__(self, name, seed, description, settings):
        super().__init__(name, seed, description)
        self.settings = settings
        self.checks = []
        self.figures = {}
        self.loop = {}
        self.lines = 0
        self.compare_lines = 0
        self.segment = None
        self.max_cycles = 0
        self.env_regime = None

    # commands
    def obspath(self, settings):
        self.commands.extend(settings.commands())

    def obskey(self, key, value):
        self.commands.append("obspath %s %s" % (key, value))

    def command(self, bits):
        self.write(regmap.COMMAND, bits)

    def clear_events(self, addr, bits):
        self.write(addr, bits)

    # configuration
    def configure(self, mode):
        s = self.settings
        self.comment("loop configuration")
        self.write(regmap.ACT_ORDER, s.act.order)
        self.write(regmap.ACT_MEMORY, s.act.memory)
        if any(any(table) for table in s.cfr.pulse):
            self.comment("pulse tables, written while both stages are disabled")
            for stage, base in enumerate(("CFR_A_PULSE", "CFR_B_PULSE")):
                for tap, word in enumerate(s.cfr.pulse[stage]):
                    self.write(regmap.address(base, tap), word)
        self.write(regmap.CFR_A_ENABLE, int(s.cfr.stage_enable[0]))
        self.write(regmap.CFR_A_THRESHOLD, s.cfr.stage_threshold[0])
        self.write(regmap.CFR_A_GENERATORS, s.cfr.stage_generators[0])
        self.write(regmap.CFR_B_ENABLE, int(s.cfr.stage_enable[1]))
        self.write(regmap.CFR_B_THRESHOLD, s.cfr.stage_threshold[1])
        self.write(regmap.CFR_B_GENERATORS, s.cfr.stage_generators[1])
        self.write(regmap.CLIP_ENABLE, int(s.cfr.clip_enable))
        self.write(regmap.CLIP_LEVEL, s.cfr.clip_level)
        self.write(CAP_LENGTH_K, s.length_k)
        self.write(CAP_POWER_LOW, 0)
        self.write(CAP_LOOP_DELAY, LOOP_DELAY)
        self.write(ALIGN_WINDOW, s.window)
        self.write(regmap.ALIGN_DELAY_SHIFT, s.delay_shift)
        if s.obs_decimation:
            self.write(regmap.OBS_DECIMATION, s.obs_decimation)
        self.write(ENG_PA_ORDER, s.pa_order)
        self.write(ENG_PA_MEMORY, s.pa_memory)
        self.write(SUP_MODE, mode)
        self.write(SUP_PA_NMSE_LIMIT, db_word(s.pa_limit_db))
        self.write(SUP_DIVERGENCE_MARGIN, db_word(s.margin_db))
        self.write(SUP_ROLLBACK_LIMIT, s.rollback_limit)
        self.write(SUP_RECHECK_MARGIN, db_word(s.recheck_db))
        self.write(SUP_ACCEPT_LEVEL, db_word(s.accept_db))
        self.write(SUP_RETRY_INTERVAL, s.retry)
        self.write(SUP_PASS_TIMEOUT, s.pass_timeout)
        self.command(regmap.CMD_APPLY)
        self.poll(regmap.STATUS, 0, regmap.STATUS_APPLY_PENDING, 2000)
        self.read(regmap.ACTIVE_OFFSET + SUP_MODE, mode)
        self.read(regmap.ACTIVE_OFFSET + regmap.CLIP_LEVEL, s.cfr.clip_level)
        if s.obs_decimation:
            self.read(regmap.ACTIVE_OFFSET + regmap.OBS_DECIMATION, s.obs_decimation)

        self.comment("step exponents, written while stopped")
        for slot in range(104):
            p, m = slot % 13, slot // 13
            if p < s.pa_order and m <= s.pa_memory and s.pa_steps:
                self.write(PACHAR_STEP + 4 * slot, s.pa_steps[p])
        if s.learn_steps:
            for slot, step in s.learn_steps:
                self.write(LEARN_STEP + 4 * slot, step)

    def start_stream(self, stimulus):
        self.segment, self.lines = stimulus
        self.wait(100)
        self.commands.append("expect expect.txt")
        self.commands.append("dump dump.txt")
        self.commands.append("tx tx.txt")

    def cycle_bound(self, mode_pass_cycles):
        s = self.settings
        return (capture_cycles(s.length_k) + evaluate_cycles(1024 * s.length_k - 528, s.window)
                + mode_pass_cycles)

    # stop and read the counters that must hold
    def stop(self):
        self.command(regmap.CMD_STOP)
        self.poll(SUP_STATUS, STATE_STOPPED << STATE_SHIFT, STATE_MASK | RUNNING, 4000)

    def finish(self, compare_lines):
        self.compare_lines = min(compare_lines, self.lines)
        self.commands.append("end")

    # output
    def input_lines(self, lo, hi):
        index = np.arange(lo, hi) % self.segment.shape[0]
        return self.segment[index]

    def write_folder(self, outdir):
        os.makedirs(outdir, exist_ok=True)
        with open(os.path.join(outdir, "cmd.txt"), "w") as handle:
            handle.write("\n".join(self.commands) + "\n")
        segment_text = "".join("1 %s\n" % beat for beat in beat_hex(self.segment))
        full, rest = divmod(self.lines, self.segment.shape[0])
        with open(os.path.join(outdir, "tx.txt"), "w") as handle:
            for _ in range(full):
                handle.write(segment_text)
            if rest:
                handle.write("".join("1 %s\n" % beat for beat in beat_hex(self.segment[:rest])))

        # expected output over the compared prefix, with the identity set
        count = self.compare_lines
        valid = np.ones(count, bool)
        data = self.input_lines(0, count)
        regime = transmit.Regime(coef=identity_set(), act=self.settings.act, cfr=self.settings.cfr)
        result = transmit.run(valid, data, regime)
        with open(os.path.join(outdir, "expect.txt"), "w") as handle:
            handle.write("\n".join(expect_lines(valid, result.data, valid)) + "\n")

        # Supply codes of the same lines, from the clip input of the model.
        # The codes of the last lines look ahead into the stream, so the
        # input runs on for the padding of the path.
        if self.env_regime is not None:
            ahead = count + envelope.PAD_LINES
            v = envelope.clip_input(np.ones(ahead, bool), self.input_lines(0, ahead),
                                    self.settings.cfr)
            env = envelope.run(v, envelope.EnvSchedule(regimes=[self.env_regime]))
            with open(os.path.join(outdir, "env_expect.txt"), "w") as handle:
                handle.write("\n".join(envelope.expect_lines(env.valid[:count], env.codes[:count],
                                                              valid)) + "\n")

        np.savez_compressed(os.path.join(outdir, "model.npz"), valid=valid[:0], data=data[:0],
                            coef0=identity_set(), segment=self.segment)
        meta = {
            "name": self.name,
            "seed": self.seed,
            "description": self.description,
            "checks": self.checks,
            "figures": self.figures,
            "regimes": [{"act": asdict(self.settings.act), "cfr": asdict(self.settings.cfr),
                         "gain": 1 << 16}],
            "windows": [],
            "context": [0, 0],
            "lines": self.lines,
            "compare_lines": self.compare_lines,
            "max_cycles": self.max_cycles,
            "loop": self.loop,
        }
        with open(os.path.join(outdir, "case.json"), "w") as handle:
            json.dump(meta, handle, indent=1)


class Built:
    """What make_case expects of a built case."""

    def __init__(self, case):
        self.case = case
        self.valid = range(case.lines)
        self.commands = case.commands
        self.figures = case.figures

    def finish(self):
        pass

    def write_folder(self, outdir):
        self.case.write_folder(outdir)


# -----------------------------------------------------------------------------
# Characterize only
# -----------------------------------------------------------------------------
def float_char(settings, seed, blocks):
    """PA NMSE per block of the float LMS of the twin on the same kind of data."""
    segment, _ = loop_stimulus(seed, 0)
    x = segment.ravel()
    clipped, _ = cfr.hard_clip(x, CLIP_LEVEL)
    u_all = clipped / ofdm.FULL_SCALE
    order, memory = settings.pa_order, settings.pa_memory
    mu = np.tile(2.0 ** -np.array(settings.pa_steps, float), memory + 1)
    h = np.zeros(order * (memory + 1), complex)
    path = ObsSettings(pa=settings.pa, delay_samples=obs.MIN_DELAY)
    figures = []
    references = []
    for index in range(blocks):
        u = u_all[index * 16384:index * 16384 + BLOCK + obs.MIN_DELAY]
        z = obs.observe(u * ofdm.FULL_SCALE, path)[obs.MIN_DELAY:] / ofdm.FULL_SCALE
        err = float_lms(h, mp_basis(u[:BLOCK], order, memory), z[:BLOCK], mu)
        ref = np.sum(np.abs(z[:BLOCK]) ** 2)
        figures.append(round(float(10 * np.log10(err / ref)), 2))
        references.append(ref * 2 ** 30)
    return figures, min(references)


def char_case(name, seed, description, pa, order, memory, within):
    settings = LoopSettings(pa=pa, pa_order=order, pa_memory=memory, pa_limit_db=-32.0)
    segment, _ = loop_stimulus(seed, 0)
    clipped, _ = cfr.hard_clip(segment.ravel()[:200000], CLIP_LEVEL)
    settings.pa_steps = pa_steps(clipped / ofdm.FULL_SCALE, order)

    # the float LMS must reach the limit one block earlier than the case allows
    floats, e_ref = float_char(settings, seed, within)
    assert floats[within - 2] < settings.pa_limit_db - 2.0, floats

    case = LoopCase(name, seed, description, settings)
    case.read(regmap.ID, 0x54445044)
    case.configure(MODE_CHAR)
    case.obspath(path_settings(pa))
    cycle = case.cycle_bound(char_pass_cycles(order, memory))
    lines = SETTLE_LINES + (within + 1) * cycle + 20000
    case.start_stream(loop_stimulus(seed, lines))

    case.at(SETTLE_LINES)
    case.comment("cold start in characterize-only mode")
    case.command(regmap.CMD_COLD_START)
    case.read(SUP_STATUS, RUNNING, RUNNING | FROZEN)
    case.comment("PA model ready: PA NMSE below %.1f dB" % settings.pa_limit_db)
    case.poll(SUP_STATUS, PA_READY, PA_READY | FROZEN, within * cycle)
    case.stop()

    value, mask = nmse_bucket(-64.0, -32.0)
    case.comment("PA NMSE of the last pass in [-64, -32) dB")
    case.read(SUP_PA_NMSE, value, mask)
    # E_err below 0.8 times the least E_ref of the model blocks at the limit,
    # and E_ref above that least value, bound the PA NMSE below the limit from
    # the window alone (post-check loop_pa_energy)
    bound = 0.8 * e_ref * 10 ** (settings.pa_limit_db / 10)
    case.comment("E_err and E_ref of the last block, for the post-check")
    for addr in (PACHAR_ERR_LO, PACHAR_ERR_HI, PACHAR_REF_LO, PACHAR_REF_HI):
        case.log(addr)
    case.comment("no saturation, no freeze, no timeout, no commit, within %d cycles" % within)
    case.read(PACHAR_STATUS, 0, 0x3)
    case.read(SUP_STATUS, 0, REASON_MASK | TIMEOUT_MASK | FROZEN)
    case.read(SUP_CYCLES, 0, 0xFFFFFFFF ^ ((1 << int(np.ceil(np.log2(within + 1)))) - 1))
    case.read(SUP_COMMITS, 0)
    case.read(SUP_ROLLBACKS, 0)
    case.read(SUP_FREEZES, 0)
    case.read(SUP_TIMEOUTS, 0)
    case.read(regmap.STATUS, 0x400, 0x700)
    case.finish(lines)
    case.max_cycles = lines + 20000
    case.checks = ["loop_clean", "loop_pa_energy"]
    case.loop = {"pa_energy": {"err_bound": bound, "ref_least": 0.8 * e_ref,
                               "limit_db": settings.pa_limit_db,
                               "addresses": [PACHAR_ERR_LO, PACHAR_ERR_HI, PACHAR_REF_LO,
                                             PACHAR_REF_HI]}}
    case.figures["float PA NMSE per block (dB)"] = floats
    case.figures["PA steps"] = list(settings.pa_steps)
    case.figures["E_err bound"] = "%.4g (2^%.2f)" % (bound, np.log2(bound))
    return Built(case)


def build_char_arctan(name, seed):
    return char_case(name, seed, "characterize only, arctangent PA, order 13, memory 0",
                     obs.PA_ARCTAN, 13, 0, within=3)


def build_char_wh(name, seed):
    return char_case(name, seed, "characterize only, Wiener-Hammerstein PA, order 13, memory 3",
                     obs.PA_WH, 13, 3, within=3)


# -----------------------------------------------------------------------------
# Unusable observation
# -----------------------------------------------------------------------------
def short_char_settings(seed, **changes):
    """Settings of the short characterize-only cases (arctangent PA, order 5,
    4K capture) and the cycles of one capture cycle with its retry."""
    settings = LoopSettings(pa=obs.PA_ARCTAN, pa_order=5, pa_memory=0, length_k=4,
                            window=2048, pa_limit_db=-25.0, retry=10000, **changes)
    segment, _ = loop_stimulus(seed, 0)
    clipped, _ = cfr.hard_clip(segment.ravel()[:200000], CLIP_LEVEL)
    settings.pa_steps = pa_steps(clipped / ofdm.FULL_SCALE, 5)
    block = 1024 * settings.length_k - 528
    cycle = (capture_cycles(settings.length_k) + evaluate_cycles(block, settings.window)
             + char_pass_cycles(5, 0, block) + settings.retry)
    return settings, cycle


def build_unusable(name, seed):
    settings, cycle = short_char_settings(seed)

    case = LoopCase(name, seed, "dead, overranged and weak observation while running", settings)
    case.read(regmap.ID, 0x54445044)
    case.configure(MODE_CHAR)
    good = path_settings(obs.PA_ARCTAN, snr=-2000.0)
    case.obspath(good)
    # path change, checks that fail, path restore, capture event of the retry
    phases = [
        ("dead 1", [("dead", 1)], {"low_power", "align"}, [("dead", 0)], EVENT_CAPTURE_DONE),
        ("gain 3", [("gain", 3)], {"overrange"}, [("gain", 1)], EVENT_CAPTURE_DONE),
        ("dead 2", [("dead", 2)], {"abort"}, [("dead", 0)], EVENT_CAPTURE_ABORT),
        ("gain 0.01", [("gain", 0.01)], {"low_power"}, [("gain", 1)], EVENT_CAPTURE_DONE),
    ]
    phases = [(label, broken, supervisor.first_failed(failed), restore, event)
              for label, broken, failed, restore, event in phases]
    lines = SETTLE_LINES + (2 + 5 * len(phases) // 2) * cycle
    case.start_stream(loop_stimulus(seed, lines))

    case.at(SETTLE_LINES)
    case.command(regmap.CMD_COLD_START)
    case.comment("first usable capture: the baseline")
    case.poll(SUP_STATUS, 1 << 15, (1 << 15) | FROZEN, 2 * cycle)
    case.read(SUP_FREEZES, 0)

    # Every unusable capture is a freeze, a failed retry included, so each
    # phase below adds two to SUP_FREEZES.
    for index, (label, broken, reason, restore, event) in enumerate(phases):
        case.comment("path %s during a PA pass, so the next capture sees it whole" % label)
        case.poll(SUP_STATUS, STATE_CHAR_PASS << STATE_SHIFT, STATE_MASK, 2 * cycle)
        for key, value in broken:
            case.obskey(key, value)
        case.clear_events(regmap.IRQ_STATUS0 + 4, EVENT_FROZEN | EVENT_ALIGN_FAIL | EVENT_PACHAR_DONE)
        case.comment("freeze with reason %d" % reason)
        case.poll(SUP_STATUS, FROZEN | (reason << REASON_SHIFT), FROZEN | REASON_MASK, 2 * cycle)
        case.read(IRQ_STATUS1, EVENT_FROZEN, EVENT_FROZEN)
        case.read(SUP_FREEZES, 2 * index + 1)
        case.read(SUP_STATUS, RUNNING, RUNNING)

        case.comment("a retry after the interval fails again with the same reason")
        case.poll(SUP_STATUS, STATE_IDLE << STATE_SHIFT, STATE_MASK, cycle)
        case.clear_events(IRQ_STATUS3, EVENT_CAPTURE_DONE | EVENT_CAPTURE_ABORT)
        case.clear_events(IRQ_STATUS1, EVENT_PACHAR_DONE)
        case.poll(IRQ_STATUS3, event, EVENT_CAPTURE_DONE | EVENT_CAPTURE_ABORT, settings.retry + cycle)
        case.poll(SUP_STATUS, STATE_IDLE << STATE_SHIFT, STATE_MASK, cycle)
        case.read(SUP_STATUS, FROZEN | (reason << REASON_SHIFT), FROZEN | REASON_MASK)
        case.read(SUP_FREEZES, 2 * index + 2)
        case.read(IRQ_STATUS1, 0, EVENT_PACHAR_DONE)

        case.comment("path restored while idle: the next capture clears the freeze")
        for key, value in restore:
            case.obskey(key, value)
        case.poll(SUP_STATUS, 0, FROZEN | REASON_MASK, settings.retry + 2 * cycle)
        case.clear_events(IRQ_STATUS1, EVENT_PACHAR_DONE)
        case.poll(IRQ_STATUS1, EVENT_PACHAR_DONE, EVENT_PACHAR_DONE, 2 * cycle)
        case.read(SUP_STATUS, RUNNING, RUNNING | FROZEN)

    case.stop()
    case.read(SUP_FREEZES, 2 * len(phases))
    case.read(SUP_COMMITS, 0)
    case.read(SUP_ROLLBACKS, 0)
    case.read(SUP_TIMEOUTS, 0)
    case.read(regmap.STATUS, 0x400, 0x700)
    case.finish(lines)
    case.max_cycles = lines + 20000
    case.checks = ["loop_clean"]
    case.figures["cycle bound"] = cycle
    return Built(case)


# -----------------------------------------------------------------------------
# Engine pass bound
# -----------------------------------------------------------------------------
def build_timeout(name, seed):
    settings, cycle = short_char_settings(seed, pass_timeout=0)

    case = LoopCase(name, seed, "engine pass bound of zero, freeze and recovery", settings)
    case.read(regmap.ID, 0x54445044)
    case.configure(MODE_CHAR)
    case.obspath(path_settings(obs.PA_ARCTAN, snr=-2000.0))
    lines = SETTLE_LINES + 5 * cycle
    case.start_stream(loop_stimulus(seed, lines))

    case.at(SETTLE_LINES)
    case.command(regmap.CMD_COLD_START)
    case.comment("a bound of zero expires the first PA pass at once")
    case.poll(SUP_STATUS, FROZEN | (FREEZE_ABORT << REASON_SHIFT), FROZEN | REASON_MASK, 2 * cycle)
    # The stream pass (unit code 2) and the PA engine (3) share the bound, so
    # either code may be recorded.
    case.read(SUP_STATUS, RUNNING | (2 << 28), RUNNING | PA_READY | (6 << 28))
    case.read(IRQ_STATUS1, EVENT_TIMEOUT | EVENT_FROZEN, EVENT_TIMEOUT | EVENT_FROZEN)
    case.read(SUP_TIMEOUTS, 1)
    case.read(SUP_FREEZES, 1)

    case.comment("the retry captures, clears the freeze and expires again")
    case.clear_events(IRQ_STATUS1, EVENT_TIMEOUT | EVENT_FROZEN)
    case.poll(IRQ_STATUS1, EVENT_TIMEOUT | EVENT_FROZEN, EVENT_TIMEOUT | EVENT_FROZEN,
              settings.retry + cycle)
    case.poll(SUP_STATUS, STATE_IDLE << STATE_SHIFT, STATE_MASK, cycle)
    case.read(SUP_STATUS, FROZEN | (FREEZE_ABORT << REASON_SHIFT), FROZEN | REASON_MASK)
    case.read(SUP_TIMEOUTS, 2)
    case.read(SUP_FREEZES, 2)

    case.comment("with a bound that covers the pass the next cycle runs it and clears the freeze")
    case.write(SUP_PASS_TIMEOUT, 0x00100000)
    case.clear_events(IRQ_STATUS1, EVENT_PACHAR_DONE)
    case.poll(IRQ_STATUS1, EVENT_PACHAR_DONE, EVENT_PACHAR_DONE, settings.retry + 2 * cycle)
    case.read(SUP_STATUS, RUNNING, RUNNING | FROZEN | REASON_MASK | TIMEOUT_MASK)

    case.stop()
    case.read(SUP_TIMEOUTS, 2)
    case.read(SUP_FREEZES, 2)
    case.read(SUP_COMMITS, 0)
    case.read(SUP_ROLLBACKS, 0)
    case.read(regmap.STATUS, 0x400, 0x700)
    case.finish(lines)
    case.max_cycles = lines + 20000
    case.checks = ["loop_clean"]
    case.figures["cycle bound"] = cycle
    return Built(case)


# -----------------------------------------------------------------------------
# Learning
# -----------------------------------------------------------------------------
LEARN_TARGET_UPDATES = 1 << 19
LEARN_RUN_STEPS = (4,) + (3,) * 12
LEARN_COMMITS = -(-LEARN_TARGET_UPDATES // BLOCK)
MEASURE_LINES = 1 << 16
# The float twin reaches the PA limit on its second pass, and one more is
# allowed. Every rollback costs its verifying capture and a further pass.
CHAR_PASSES = 3
# rollbacks allowed for in the cycle budget of the 2^19-update run
LEARN_ROLLBACKS = 6
STATE_EVALUATE_PASS = 5
STATE_LEARN_PASS = 13
VERIFY_PENDING = 1 << 14
RECHECK = 1 << 21
# Least fall of the out-of-band to carrier power on the observation tap.
# The estimator sums every bin outside the widened carrier over 16 snapshots
# of 256 samples, so the path noise at 60 dB SNR and the CFR's own regrowth
# set a floor near -60 dB below the carrier that no predistorter lowers,
# and its fall is not the adjacent-channel figure. The 15 dB target is
# measured by loop_acpr; this limit only checks that the block's own
# estimator sees learning work.
OOB_FALL_DB = 10.0


def learn_settings():
    act = ActConfig(order=13, memory=3)
    settings = LoopSettings(pa=obs.PA_WH, pa_order=13, pa_memory=3, act=act, window=2048,
                            pa_limit_db=-25.0)
    # Steps of the float twin at this drive, 2^-4 for order 0 and 2^-3 above,
    # the same vector for both engines.
    settings.pa_steps = LEARN_RUN_STEPS
    settings.learn_steps = [(13 * q + k, LEARN_RUN_STEPS[k]) for q in range(4) for k in range(13)]
    longest = max(char_pass_cycles(13, 3), learn_pass_cycles(13, 3, 13, 3))
    settings.pass_timeout = int(1.25 * longest)
    settings.retry = 20000
    # A converged set reads from about -55 to -47 dB through the alignment, and
    # a diverged set or a stepped PA well above that, so sets at -48 dB or
    # better are kept whatever the verdict references.
    settings.accept_db = -48.0
    return settings


def learn_plan(case, commits, rollbacks):
    """Cycle bounds of a verify-only cycle, a char cycle, a learn cycle, and of
    a run to `commits` commits with up to `rollbacks` rollbacks."""
    s = case.settings
    verify = case.cycle_bound(2000)
    char = case.cycle_bound(char_pass_cycles(s.pa_order, s.pa_memory))
    learn = case.cycle_bound(learn_pass_cycles(13, 3, s.pa_order, s.pa_memory) + 2000)
    budget = (CHAR_PASSES + rollbacks) * char + rollbacks * verify + commits * learn
    return verify, char, learn, budget


def stop_verified(case, verify, recheck=False):
    """Wait for the verdict on the last commit, then stop before the next one.

    The stop comes during the engine pass that follows the verdict, so the
    set on air is the verified last commit, or the last good set after a
    rollback. With recheck the verdict may also wait for the capture and
    evaluate pass of one recheck.
    """
    case.comment("the verifying capture of the last commit is evaluated")
    case.poll(SUP_STATUS, (STATE_EVALUATE_PASS << STATE_SHIFT) | VERIFY_PENDING,
              STATE_MASK | VERIFY_PENDING, verify)
    case.poll(SUP_STATUS, 0, VERIFY_PENDING, (2 if recheck else 1) * verify)
    case.stop()
    return (3 if recheck else 2) * verify + 6000


LEARN_CHECKS = ["loop_clean", "loop_nmse", "loop_twin", "loop_acpr", "stat_oob", "stat_oob_fall"]


def learn_to_commits(case, start, budget, verify, measure, recheck=False):
    """Cold start at line `start`, stop once the last commit is verified, read
    the end state and measure the out-of-band power from line `measure`."""
    case.at(start)
    case.comment("cold start in learn mode")
    case.command(regmap.CMD_COLD_START)
    case.comment("%d commits of %d updates" % (LEARN_COMMITS, BLOCK))
    case.poll(SUP_COMMITS, LEARN_COMMITS, 0xFFFFFFFF, budget)
    stop_verified(case, verify, recheck)
    case.comment("the last commit was verified, fewer than eight rollbacks, no timeout")
    case.read(SUP_COMMITS, LEARN_COMMITS)
    case.read(SUP_ROLLBACKS, 0, 0xFFFFFFFF ^ 0x7)
    case.read(SUP_STATUS, 0, TIMEOUT_MASK | REASON_MASK | FROZEN)
    case.read(SUP_TIMEOUTS, 0)
    case.read(regmap.STATUS, 0x400, 0x400)
    for counter in (SUP_CYCLES, SUP_ACCEPTED, SUP_ROLLBACKS, SUP_RECHECKS):
        case.log(counter)
    oob_measure(case, measure, "after learning")
    # the first commit needs a char pass and a learn pass, each of B tuples at most one per cycle
    case.finish(start + 2 * BLOCK)


def learn_loop(settings, pa, measure, learn_steps, twin_cfr):
    """Settings and targets of a closed learn loop for its post-checks."""
    return {
        "pa": pa, "before": [SETTLE_LINES, SETTLE_LINES + MEASURE_LINES],
        "after": [measure, measure + MEASURE_LINES], "nmse_target": -40.0, "twin_margin": 1.5,
        "acpr_improvement": 15.0, "updates": LEARN_TARGET_UPDATES,
        "pa_steps": list(settings.pa_steps), "learn_steps": learn_steps,
        "clip_level": settings.cfr.clip_level, "rms_dbfs": RMS_DBFS, "snr": SNR_DB,
        "block": BLOCK, "pa_limit_db": settings.pa_limit_db, "margin_db": settings.margin_db,
        "rollback_limit": settings.rollback_limit, "recheck_db": settings.recheck_db,
        "accept_db": settings.accept_db, "measure_samples": MEASURE_LINES * LANES,
        "oob_fall_db": OOB_FALL_DB, "twin_cfr": twin_cfr,
    }


def build_learn_wh(name, seed, peak_cancellation=False):
    settings = learn_settings()
    # The widest correlation window scatters the fractional delay least
    settings.window = 4096
    description = ("learn from a cold start, Wiener-Hammerstein PA, order 13, memory 3, "
                   "2^19 updates")
    if peak_cancellation:
        settings.cfr = papr_settings(((0.0, 3276, "64qam"),))
        description += ", CFR with both peak-cancellation stages and the clip"
    case = LoopCase(name, seed, description, settings)
    case.read(regmap.ID, 0x54445044)
    oob_configure(case)
    case.configure(MODE_LEARN)
    case.obspath(path_settings(obs.PA_WH))
    verify, char, learn, budget = learn_plan(case, LEARN_COMMITS, LEARN_ROLLBACKS)
    start = SETTLE_LINES + MEASURE_LINES
    measure = start + budget + 2 * verify + 6000 + 20000
    lines = measure + MEASURE_LINES + 1000
    case.start_stream(loop_stimulus(seed, lines))
    oob_measure(case, SETTLE_LINES, "before learning")

    learn_to_commits(case, start, budget, verify, measure)
    case.max_cycles = lines + 3 * learn
    case.checks = list(LEARN_CHECKS)
    case.loop = learn_loop(settings, "wh", measure, [s for _, s in settings.learn_steps[:13]],
                           peak_cancellation)
    case.figures["cycle bounds (verify, char, learn, budget)"] = [verify, char, learn, budget]
    case.figures["lines"] = lines
    return Built(case)


# -----------------------------------------------------------------------------
# Learning on a tracked supply
# -----------------------------------------------------------------------------
# The PA model is fitted along the tracking curve, where the supply rises
# with |u|, and is steeper in the compressed segments than the slope that a
# weight change meets at a fixed supply, so each pass corrects less than
# the model predicts. Orders 2 and up therefore take twice the step of the
# other learn cases. On this plant and seed the float twin's final set
# measured -49.1 dB against G u with the raise and -47.1 dB without, and
# raising order 1 as well, or every order, added rollbacks and ended worse.
ET_LEARN_STEPS = (4, 3) + (2,) * 11


def write_envelope(case, settings):
    """Shaping table into bank 1, which reset leaves writable, and the mode fields."""
    regime = settings.regime
    case.comment("shaping table into bank 1, then the envelope mode fields")
    for index, word in enumerate(regime.table):
        case.write(envelope.table_address(1, index), word)
    config = envelope.EnvConfig(enable=True, bank=1, delay=regime.env.delay,
                                floor=regime.env.floor, ceiling=regime.env.ceiling,
                                fir=regime.env.fir).check()
    for field_name, value in config.fields().items():
        case.write(envelope.SHADOW[field_name], value)
    return config


def build_learn_et(name, seed):
    settings = learn_settings()
    settings.window = 4096
    settings.cfr = papr_settings(((0.0, 3276, "64qam"),))
    settings.learn_steps = [(13 * q + k, ET_LEARN_STEPS[k]) for q in range(4) for k in range(13)]
    level = settings.cfr.clip_level if settings.cfr.clip_enable else None
    design = etplant.Design()
    et = etplant.build(design, level)

    description = ("learn from a cold start on the ET plant, supply from m_axis_env, order 13, "
                   "memory 3, CFR on, 2^19 updates")
    case = LoopCase(name, seed, description, settings)
    case.read(regmap.ID, 0x54445044)
    case.comment("the supply leaves the reset code at the apply, before its expect file")
    case.commands.append("env_nocheck")
    oob_configure(case)
    config = write_envelope(case, et)
    case.configure(MODE_LEARN)
    for field_name, value in config.fields().items():
        case.read(envelope.SHADOW[field_name] + envelope.ACTIVE_OFFSET, value)

    case.env_regime = etplant.regime(config, et.regime.table, level)
    case.commands.append("env_expect env_expect.txt 0")
    case.obspath(path_settings(etplant.PA_WH_ET))
    modulator = et.modulator
    for key, value in (("pa_nominal", et.pa.nominal), ("pa_supply_phase", et.pa.phase_deg),
                       ("et_vmin", modulator.vmin), ("et_vmax", modulator.vmax),
                       ("et_bandwidth", modulator.bandwidth), ("et_delay", modulator.delay)):
        case.obskey(key, repr(float(value)))

    # The float twin rechecks the last commit on this plant, so the stop
    # allows for the further capture that a recheck takes.
    verify, char, learn, budget = learn_plan(case, LEARN_COMMITS, LEARN_ROLLBACKS)
    start = SETTLE_LINES + MEASURE_LINES
    measure = start + budget + 3 * verify + 6000 + 20000
    lines = measure + MEASURE_LINES + 1000
    before = [SETTLE_LINES, SETTLE_LINES + MEASURE_LINES]
    after = [measure, measure + MEASURE_LINES]
    for lo, hi in (before, after):
        case.commands.append("envrecord %d %d" % (lo - loopcheck.PRE_ROLL, hi - 1))
    case.start_stream(loop_stimulus(seed, lines))
    oob_measure(case, SETTLE_LINES, "before learning")

    learn_to_commits(case, start, budget, verify, measure, recheck=True)
    case.max_cycles = lines + 3 * learn
    case.checks = list(LEARN_CHECKS)
    case.loop = learn_loop(settings, "wh_et", measure, list(ET_LEARN_STEPS), True)
    case.loop["et"] = etplant.design_dict(design)
    case.figures["cycle bounds (verify, char, learn, budget)"] = [verify, char, learn, budget]
    case.figures["lines"] = lines
    case.figures["ENV_DELAY"] = config.delay
    return Built(case)


def build_pa_step(name, seed):
    settings = learn_settings()
    settings.rollback_limit = 0
    case = LoopCase(name, seed, "PA gain and phase step in mid-learning, rollback and resume",
                    settings)
    case.read(regmap.ID, 0x54445044)
    case.configure(MODE_LEARN)
    case.obspath(path_settings(obs.PA_WH))
    before_step = 6
    verify, char, learn, budget = learn_plan(case, before_step, 2)
    start = SETTLE_LINES + MEASURE_LINES
    step = start + budget + 2000
    # the cycle under way and the capture that sees the step
    rollback = 2 * learn
    recover = 6 * learn + 2 * char
    measure = step + rollback + recover + 6000 + 20000
    lines = measure + MEASURE_LINES + 1000
    case.start_stream(loop_stimulus(seed, lines))

    case.at(start)
    case.command(regmap.CMD_COLD_START)
    case.poll(SUP_COMMITS, before_step, 0xFFFFFFFF, budget)
    case.at(step)
    case.comment("PA steps by -1 dB and 20 degrees")
    case.obskey("pa_gain", "0.891251")
    case.obskey("pa_phase", "20")
    case.clear_events(IRQ_STATUS1, EVENT_ROLLED_BACK | EVENT_ACCEPTED)
    case.poll(IRQ_STATUS1, EVENT_ROLLED_BACK, EVENT_ROLLED_BACK, rollback)
    case.comment("rollback issued, then learning resumes and a new set is accepted")
    case.clear_events(IRQ_STATUS1, EVENT_ACCEPTED)
    case.poll(IRQ_STATUS1, EVENT_ACCEPTED, EVENT_ACCEPTED, recover)
    case.comment("stop in the pass after the acceptance, so the accepted set stays")
    case.stop()
    case.read(SUP_STATUS, 0, TIMEOUT_MASK | VERIFY_PENDING)
    case.read(SUP_TIMEOUTS, 0)
    case.at(measure)
    case.finish(start + 2 * BLOCK)
    case.max_cycles = lines + 3 * learn
    case.checks = ["loop_clean", "loop_recovery"]
    case.loop = {
        "pa": "wh", "before": [SETTLE_LINES, SETTLE_LINES + MEASURE_LINES],
        "after": [measure, measure + MEASURE_LINES], "pa_gain": 0.891251, "pa_phase": 20.0,
        "recovered_nmse": -30.0, "clip_level": CLIP_LEVEL, "rms_dbfs": RMS_DBFS,
    }
    case.figures["cycle bounds (verify, char, learn, budget)"] = [verify, char, learn, budget]
    case.figures["lines"] = lines
    return Built(case)


def build_diverge(name, seed):
    settings = learn_settings()
    settings.rollback_limit = 0
    settings.window = 4096
    case = LoopCase(name, seed, "PA step during a learning pass, rollback at the first "
                    "verifying capture", settings)
    case.read(regmap.ID, 0x54445044)
    case.configure(MODE_LEARN)
    case.obspath(path_settings(obs.PA_WH))
    before_step = 3
    verify, char, learn, budget = learn_plan(case, before_step, 2)
    start = SETTLE_LINES + MEASURE_LINES
    # the verifying capture's evaluate pass, its NMSE, the verdict and the
    # rollback, well short of a second capture and evaluate pass
    verdict = evaluate_cycles(BLOCK, settings.window) + 2000
    lines = start + budget + 2 * learn + verify + verdict + 20000
    case.start_stream(loop_stimulus(seed, lines))

    case.at(start)
    case.command(regmap.CMD_COLD_START)
    case.poll(SUP_COMMITS, before_step, 0xFFFFFFFF, budget)
    case.comment("a learning pass from a verified set is under way")
    case.poll(SUP_STATUS, STATE_LEARN_PASS << STATE_SHIFT, STATE_MASK | VERIFY_PENDING, 2 * learn)
    case.comment("PA steps by -1 dB and 20 degrees while the pass runs on the earlier capture")
    case.obskey("pa_gain", "0.891251")
    case.obskey("pa_phase", "20")
    case.clear_events(IRQ_STATUS1, EVENT_ROLLED_BACK | EVENT_ACCEPTED)
    case.comment("the committed set is judged by the first capture after the step")
    case.poll(SUP_STATUS, (STATE_EVALUATE_PASS << STATE_SHIFT) | VERIFY_PENDING,
              STATE_MASK | VERIFY_PENDING, learn + verify)
    case.poll(SUP_STATUS, 0, VERIFY_PENDING, verdict)
    case.comment("rolled back by that capture, without a recheck or an acceptance")
    case.read(IRQ_STATUS1, EVENT_ROLLED_BACK, EVENT_ROLLED_BACK | EVENT_ACCEPTED)
    case.read(SUP_STATUS, 0, RECHECK)
    case.stop()
    case.read(SUP_TIMEOUTS, 0)
    case.read(SUP_STATUS, 0, TIMEOUT_MASK | VERIFY_PENDING)
    for counter in (SUP_CYCLES, SUP_ACCEPTED, SUP_ROLLBACKS, SUP_RECHECKS):
        case.log(counter)
    case.finish(start + 2 * BLOCK)
    case.max_cycles = lines + 3 * learn
    case.checks = ["loop_clean"]
    case.figures["cycle bounds (verify, char, learn, budget, verdict)"] = [verify, char, learn,
                                                                          budget, verdict]
    case.figures["lines"] = lines
    return Built(case)


CASES = {
    "loop_char_arctan": Entry(build_char_arctan, 11, "characterize only, arctangent PA"),
    "loop_char_wh": Entry(build_char_wh, 12, "characterize only, Wiener-Hammerstein PA 13/3"),
    "loop_unusable": Entry(build_unusable, 13, "dead, overranged and weak observation, retry"),
    "loop_timeout": Entry(build_timeout, 16, "engine pass bound of zero, freeze and recovery"),
    "loop_learn_wh": Entry(build_learn_wh, 14, "learn 2^19 updates, WH PA 13/3, NMSE and ACPR"),
    "loop_learn_cfr": Entry(lambda name, seed: build_learn_wh(name, seed, peak_cancellation=True), 16,
                            "learn 2^19 updates, WH PA 13/3, peak cancellation on, NMSE and ACPR"),
    "loop_learn_et": Entry(build_learn_et, 18, "learn 2^19 updates on the ET plant, WH PA 13/3 on "
                           "the supply of m_axis_env, CFR on, NMSE and ACPR"),
    "loop_pa_step": Entry(build_pa_step, 15, "PA step in mid-learning, rollback and resume"),
    "loop_diverge": Entry(build_diverge, 17, "PA step in a learning pass, rollback at the first "
                          "verifying capture"),
}
