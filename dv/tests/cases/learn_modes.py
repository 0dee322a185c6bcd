# =============================================================================
# learn_modes.py : learning through mode changes, stimuli and path faults
# =============================================================================

import os

from tdpd_model import obs, regmap, supervisor
from tdpd_model.actuator import ActConfig
from tdpd_model.learncheck import section_lines
from tdpd_model.stream import beat_hex

from .common import Entry
from .loop_cases import (CLIP_LEVEL, EVENT_ACCEPTED, EVENT_CAPTURE_DONE, EVENT_FROZEN,
                         EVENT_PACHAR_DONE, EVENT_ROLLED_BACK, FREEZE_OVERRANGE,
                         FROZEN, IRQ_STATUS1, IRQ_STATUS3, LEARN_STEP, MODE_CHAR, MODE_LEARN,
                         PA_READY, PACHAR_STEP, REASON_MASK, REASON_SHIFT, RMS_DBFS, RUNNING,
                         SETTLE_LINES, SNR_DB, SUP_ACCEPTED, SUP_COMMITS, SUP_CYCLES, SUP_FREEZES,
                         SUP_MODE, SUP_RECHECKS, SUP_ROLLBACKS, SUP_STATUS, SUP_TIMEOUTS,
                         STATE_MASK, STATE_SHIFT, STATE_STOPPED, TIMEOUT_MASK, VERIFY_PENDING,
                         Built, LoopCase, LoopSettings, capture_cycles, char_pass_cycles,
                         evaluate_cycles, loop_stimulus, nmse_bucket, path_settings, stop_verified)

# -----------------------------------------------------------------------------
# Registers and fields
# -----------------------------------------------------------------------------
SUP_SYSTEM_NMSE = regmap.SUP_SYSTEM_NMSE
BASELINE = regmap.SUP_STATUS_BASELINE
BEST_KNOWN = regmap.SUP_STATUS_BEST_KNOWN
MODE_FROZEN = regmap.MODE_FROZEN

BANK_VERIFIED = regmap.BANK_STATUS_VERIFIED
BANK_LEARNED_ACTIVE = regmap.BANK_STATUS_LEARNED_ACTIVE
BANK_BUSY = regmap.BANK_STATUS_BUSY
BANK_NMSE_KNOWN = regmap.BANK_STATUS_NMSE_KNOWN
BANK_LEARNED_SHADOW = regmap.BANK_STATUS_LEARNED_SHADOW

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
# Steps of the float twin at this drive, 2^-4 for order 0 and 2^-3 above,
# and 2^-4 for the cross terms. The second vector halves every step.
STEPS = (4,) + (3,) * 12
STEPS_HALF = (5,) + (4,) * 12
CROSS_STEP = 4
LENGTH_K = 4
BLOCK_4K = 1024 * LENGTH_K - 528
WINDOW = 1024
# After a structure change the identity set stays on air for at least a
# capture, a correlation and a PA pass, then the same with a learning pass.
IDENTITY_LEAST = 2 * (256 * LENGTH_K + 17 * WINDOW + BLOCK_4K)

# Sample period of the learning engine: 48 cycles is the budget at full size,
# used as the bound of every pass; 24 at order 13, memory 3 is used to size
# the streams.
LEARN_PERIOD_BOUND = 48
LEARN_PERIOD = 24

# System NMSE bands: the identity set on the Wiener-Hammerstein PA measures
# about -14 dB, and the float twin reaches -37 dB with its first commit.
IDENTITY_BAND = (-16.0, -8.0)
LEARNED_BAND = (-64.0, -32.0)


def learn_pass_bound(block, pa_memory):
    return LEARN_PERIOD_BOUND * (block + pa_memory + 8) + 162


def learn_steps(steps):
    main = [(13 * q + k, steps[k]) for q in range(8) for k in range(13)]
    return main + [(slot, CROSS_STEP) for slot in range(104, 160)]


def mode_settings(pa=obs.PA_WH, act=ActConfig(order=13, memory=3), pa_order=13, pa_memory=3,
                  length_k=LENGTH_K, window=WINDOW):
    settings = LoopSettings(pa=pa, pa_order=pa_order, pa_memory=pa_memory, act=act,
                            length_k=length_k, window=window, pa_limit_db=-25.0, retry=20000,
                            rollback_limit=4)
    settings.pa_steps = STEPS
    settings.learn_steps = learn_steps(STEPS)
    block = 1024 * length_k - 528
    settings.pass_timeout = learn_pass_bound(block, 7) * 5 // 4
    return settings


class Timing:
    """Cycle bounds of one capture cycle and estimates for sizing the stream."""

    def __init__(self, settings):
        block = 1024 * settings.length_k - 528
        front = capture_cycles(settings.length_k) + evaluate_cycles(block, settings.window)
        self.front = front
        self.bound = front + learn_pass_bound(block, settings.pa_memory)
        self.char = front + char_pass_cycles(settings.pa_order, settings.pa_memory, block)
        self.learn = front + LEARN_PERIOD * (block + settings.pa_memory + 8) + 162
        self.block = block


# -----------------------------------------------------------------------------
# Case with sections of zeros and tones in the stimulus
# -----------------------------------------------------------------------------
class ModeCase(LoopCase):

    def __init__(self, name, seed, description, settings):
        super().__init__(name, seed, description, settings)
        self.sections = []
        self.identity_spans = 0

    def write_folder(self, outdir):
        self.loop["sections"] = self.sections
        super().write_folder(outdir)
        if not self.sections:
            return
        meta = {"loop": self.loop}
        chunk = 1 << 18
        with open(os.path.join(outdir, "tx.txt"), "w") as handle:
            for lo in range(0, self.lines, chunk):
                hi = min(self.lines, lo + chunk)
                lines = section_lines(meta, self.segment, lo, hi)
                handle.write("".join("1 %s\n" % beat for beat in beat_hex(lines)))


def new_case(name, seed, description, settings, mode=MODE_LEARN):
    case = ModeCase(name, seed, description, settings)
    case.read(regmap.ID, 0x54445044)
    case.read(regmap.LATENCY, 94)
    case.configure(mode)
    case.obspath(path_settings(settings.pa))
    return case


def poll_nmse(case, band, cycles):
    value, mask = nmse_bucket(*band)
    case.comment("system NMSE in [%g, %g) dB" % band)
    case.poll(SUP_SYSTEM_NMSE, value, mask, cycles)


def await_accept(case, cycles):
    case.clear_events(IRQ_STATUS1, EVENT_ACCEPTED)
    case.comment("a learned set is accepted")
    case.poll(IRQ_STATUS1, EVENT_ACCEPTED, EVENT_ACCEPTED, cycles)


def apply_mode(case, writes, timing, structure):
    """Write shadow fields, apply under traffic, and check the apply's effect."""
    for addr, value in writes:
        case.write(addr, value)
    case.command(regmap.CMD_APPLY)
    case.comment("the apply takes effect within one capture cycle")
    case.poll(regmap.STATUS, 0, regmap.STATUS_APPLY_PENDING, 2 * timing.bound)
    for addr, value in writes:
        case.read(regmap.ACTIVE_OFFSET + addr, value)
    case.comment("verified set on air, PA model not ready, baseline pending")
    case.read(SUP_STATUS, BASELINE | RUNNING, BASELINE | RUNNING | PA_READY | VERIFY_PENDING)
    if structure:
        case.comment("identity set on air with the new structure, its NMSE not yet known")
        case.read(regmap.BANK_STATUS, BANK_VERIFIED,
                  BANK_VERIFIED | BANK_LEARNED_ACTIVE | BANK_BUSY | BANK_NMSE_KNOWN)
        case.identity_spans += 1
    else:
        case.read(regmap.BANK_STATUS, BANK_VERIFIED, BANK_VERIFIED | BANK_BUSY)


def structure_writes(act):
    return [(regmap.ACT_ORDER, act.order), (regmap.ACT_MEMORY, act.memory),
            (regmap.ACT_LAG, act.lag), (regmap.ACT_LEAD, act.lead),
            (regmap.ACT_CROSS_ORDER, act.cross_order)]


def relearn(case, timing, identity):
    """Baseline of the new set, then learning that reaches the learned band."""
    if identity:
        poll_nmse(case, IDENTITY_BAND, 2 * timing.bound)
    await_accept(case, 8 * timing.bound)
    poll_nmse(case, LEARNED_BAND, 4 * timing.bound)


def finish_checks(case):
    case.comment("no timeout, no freeze, learning not stopped")
    case.read(SUP_TIMEOUTS, 0)
    case.read(SUP_FREEZES, 0)
    case.read(SUP_STATUS, 0, TIMEOUT_MASK | REASON_MASK)
    case.read(SUP_ROLLBACKS, 0, 0xFFFFFFFF ^ 0x7)


def seal(case, estimate, checks, fixed=0, margin=1.5):
    """Stream of `fixed` lines and the estimated length with a margin after the settling
    lines, compared while the identity set runs."""
    case.lines = SETTLE_LINES + fixed + int(margin * estimate)
    start = SETTLE_LINES
    case.finish(start + 2 * case.settings.length_k * 1024)
    case.max_cycles = case.lines + 40000
    case.checks = checks
    return Built(case)


def begin(case):
    """Stream start and cold start; the case sizes the stream at its end."""
    case.start_stream(loop_stimulus(case.seed, 0))
    case.at(SETTLE_LINES)
    case.comment("cold start in learn mode")
    case.command(regmap.CMD_COLD_START)
    case.read(SUP_STATUS, RUNNING, RUNNING | FROZEN)


# -----------------------------------------------------------------------------
# Order, memory, cross terms, steps and modes changed while learning runs
# -----------------------------------------------------------------------------
def build_mode_changes(name, seed):
    settings = mode_settings()
    timing = Timing(settings)
    case = new_case(name, seed, "order, memory, cross terms, steps and mode changed while "
                    "learning, Wiener-Hammerstein PA", settings)
    case.identity_spans = 1
    begin(case)
    # a structure phase: baseline with a PA pass, learn, verify and learn on
    phase = timing.char + 2 * timing.learn + timing.front
    estimate = phase

    relearn(case, timing, identity=True)
    for act, label in ((ActConfig(order=7, memory=2), "order 7, memory 2"),
                       (ActConfig(order=13, memory=3), "order 13, memory 3"),
                       (ActConfig(order=13, memory=3, lag=2, lead=2, cross_order=3),
                        "two lagging and two leading cross terms of order 3"),
                       (ActConfig(order=13, memory=3), "cross terms off")):
        case.comment("structure change under traffic: %s" % label)
        apply_mode(case, structure_writes(act), timing, structure=True)
        relearn(case, timing, identity=True)
        estimate += phase

    case.comment("new step vector: stop, write the halved steps, start")
    case.stop()
    for slot in range(104):
        p, m = slot % 13, slot // 13
        if m <= settings.pa_memory:
            case.write(PACHAR_STEP + 4 * slot, STEPS_HALF[p])
    for slot, step in learn_steps(STEPS_HALF):
        case.write(LEARN_STEP + 4 * slot, step + 1 if slot >= 104 else step)
    case.read(LEARN_STEP + 4 * 14, STEPS_HALF[1])
    case.command(regmap.CMD_START)
    case.comment("learning resumes from the set on air, the best NMSE still held")
    case.read(SUP_STATUS, RUNNING | BEST_KNOWN, RUNNING | BEST_KNOWN)
    await_accept(case, 6 * timing.bound)
    poll_nmse(case, LEARNED_BAND, 4 * timing.bound)
    estimate += 2 * timing.learn

    case.comment("learn to frozen under traffic")
    apply_mode(case, [(SUP_MODE, MODE_FROZEN)], timing, structure=False)
    case.clear_events(IRQ_STATUS1, EVENT_ACCEPTED | EVENT_PACHAR_DONE)
    for _ in range(3):
        case.clear_events(IRQ_STATUS3, EVENT_CAPTURE_DONE)
        case.poll(IRQ_STATUS3, EVENT_CAPTURE_DONE, EVENT_CAPTURE_DONE, timing.bound)
    case.comment("three frozen cycles: no engine pass, no commit, the set holds")
    case.read(IRQ_STATUS1, 0, EVENT_ACCEPTED | EVENT_PACHAR_DONE)
    poll_nmse(case, LEARNED_BAND, timing.bound)
    estimate += 4 * timing.front

    case.comment("frozen to learn")
    apply_mode(case, [(SUP_MODE, MODE_LEARN)], timing, structure=False)
    await_accept(case, 8 * timing.bound)
    poll_nmse(case, LEARNED_BAND, 4 * timing.bound)
    estimate += phase

    case.comment("learn to characterize-only under traffic")
    apply_mode(case, [(SUP_MODE, MODE_CHAR)], timing, structure=False)
    case.clear_events(IRQ_STATUS1, EVENT_ACCEPTED | EVENT_PACHAR_DONE)
    for _ in range(3):
        case.clear_events(IRQ_STATUS3, EVENT_CAPTURE_DONE)
        case.poll(IRQ_STATUS3, EVENT_CAPTURE_DONE, EVENT_CAPTURE_DONE, timing.bound)
    case.comment("PA passes run, no commit")
    case.poll(IRQ_STATUS1, EVENT_PACHAR_DONE, EVENT_PACHAR_DONE, timing.bound)
    case.read(IRQ_STATUS1, 0, EVENT_ACCEPTED)
    estimate += 4 * timing.char

    case.stop()
    finish_checks(case)
    built = seal(case, estimate, ["loop_clean", "learn_identity"])
    case.loop.update({"pa": "wh", "identity_spans": case.identity_spans,
                      "identity_hold": IDENTITY_LEAST * 2 // 3})
    case.figures["cycle bound, char and learn cycle estimates"] = [timing.bound, timing.char,
                                                                   timing.learn]
    case.figures["lines"] = case.lines
    return built


# -----------------------------------------------------------------------------
# Arctangent PA against the float twin
# -----------------------------------------------------------------------------
ARCTAN_UPDATES = 1 << 16
ARCTAN_NMSE = -30.0
MEASURE_LINES = 1 << 16


def build_arctan(name, seed):
    act = ActConfig(order=13, memory=0)
    settings = mode_settings(pa=obs.PA_ARCTAN, act=act, pa_order=13, pa_memory=0,
                             length_k=16, window=2048)
    timing = Timing(settings)
    block = timing.block
    commits = -(-ARCTAN_UPDATES // block)
    case = new_case(name, seed, "learn on the arctangent PA, order 13, memory 0, %d updates"
                    % (commits * block), settings)
    begin(case)
    case.comment("%d commits of %d updates" % (commits, block))
    estimate = 3 * timing.char + (commits + 2) * timing.learn + 2 * timing.front
    case.poll(SUP_COMMITS, commits, 0xFFFFFFFF, int(1.3 * estimate))
    verify = timing.front + 20000
    stop_verified(case, verify)
    case.read(SUP_COMMITS, commits)
    case.read(SUP_TIMEOUTS, 0)
    case.read(SUP_STATUS, 0, TIMEOUT_MASK | REASON_MASK | FROZEN)
    for counter in (SUP_CYCLES, SUP_ACCEPTED, SUP_ROLLBACKS, SUP_RECHECKS):
        case.log(counter)
    measure = SETTLE_LINES + int(1.3 * estimate) + 2 * verify
    case.at(measure)
    case.lines = measure + MEASURE_LINES + 1000
    case.finish(SETTLE_LINES + 2 * block)
    case.max_cycles = case.lines + 40000
    case.checks = ["loop_clean", "learn_twin"]
    case.loop = {
        "pa": "arctan", "order": 13, "memory": 0, "pa_order": 13, "pa_memory": 0,
        "after": [measure, measure + MEASURE_LINES], "nmse_target": ARCTAN_NMSE,
        "twin_margin": 1.5, "updates": commits * block, "pa_steps": list(STEPS),
        "learn_steps": list(STEPS), "clip_level": CLIP_LEVEL, "rms_dbfs": RMS_DBFS,
        "snr": SNR_DB, "block": block, "pa_limit_db": settings.pa_limit_db,
        "margin_db": settings.margin_db, "rollback_limit": settings.rollback_limit,
        "recheck_db": settings.recheck_db, "accept_db": settings.accept_db,
        "measure_samples": MEASURE_LINES * 4,
    }
    case.figures["cycle bound, char and learn cycle estimates"] = [timing.bound, timing.char,
                                                                   timing.learn]
    case.figures["lines"] = case.lines
    return Built(case)


# -----------------------------------------------------------------------------
# Zero input and a full-scale tone in learn mode
# -----------------------------------------------------------------------------
TONE_CYCLES = 13


def build_zero_tone(name, seed):
    settings = mode_settings()
    timing = Timing(settings)
    case = new_case(name, seed, "zero input and a full-scale tone while learning", settings)
    begin(case)
    first = SETTLE_LINES + 6 * timing.learn
    # the cycle under way, then the first unusable capture and two retries
    episode = timing.learn + 3 * (timing.front + settings.retry)
    # A capture that straddles the end of a section can be judged diverged,
    # and its rollback makes the PA model not ready, so allow for a new one.
    recover = 2 * timing.char + 4 * timing.learn
    zero = (first, first + episode)
    tone = (zero[1] + recover, zero[1] + recover + episode)
    case.sections = [[zero[0], zero[1], "zero", 0.0, 0],
                     [tone[0], tone[1], "tone", 1.0, TONE_CYCLES]]
    await_accept(case, first - SETTLE_LINES - 1000)

    for (lo, hi), label, value, mask in (
            (zero, "zero input", supervisor.first_failed({"low_power", "align"}) << REASON_SHIFT,
             REASON_MASK),
            # the tone overranges the observation or fails the alignment
            (tone, "full-scale tone", FREEZE_OVERRANGE << REASON_SHIFT, 0x5 << REASON_SHIFT)):
        case.at(lo)
        case.comment("%s from line %d to %d" % (label, lo, hi))
        case.poll(SUP_STATUS, FROZEN | value, FROZEN | mask, hi - lo - 10000)
        case.comment("frozen with the verified set on air")
        case.read(SUP_STATUS, RUNNING, RUNNING | VERIFY_PENDING)
        case.read(regmap.BANK_STATUS, BANK_VERIFIED, BANK_VERIFIED | BANK_BUSY)
        case.clear_events(IRQ_STATUS1, EVENT_ACCEPTED | EVENT_PACHAR_DONE)
        case.at(hi - 5000)
        case.comment("no engine pass and no accepted set while the input lasted")
        case.read(IRQ_STATUS1, 0, EVENT_ACCEPTED | EVENT_PACHAR_DONE)
        case.read(SUP_STATUS, FROZEN, FROZEN)
        case.at(hi)
        case.comment("OFDM again: the freeze clears and the set holds its NMSE")
        case.poll(SUP_STATUS, 0, FROZEN | REASON_MASK, settings.retry + 2 * timing.bound)
        poll_nmse(case, LEARNED_BAND, 2 * timing.bound)
        await_accept(case, 6 * timing.bound)

    case.stop()
    case.read(SUP_TIMEOUTS, 0)
    case.read(SUP_STATUS, 0, TIMEOUT_MASK)
    case.read(SUP_ROLLBACKS, 0, 0xFFFFFFFF ^ 0x7)
    built = seal(case, 3 * timing.learn, ["loop_clean"], fixed=tone[1] - SETTLE_LINES)
    case.loop.update({"pa": "wh"})
    case.figures["zero and tone sections"] = [list(zero), list(tone)]
    case.figures["lines"] = case.lines
    return built


# -----------------------------------------------------------------------------
# Dead and overranged observation in mid-learning
# -----------------------------------------------------------------------------
def build_obs_faults(name, seed):
    settings = mode_settings()
    timing = Timing(settings)
    case = new_case(name, seed, "dead and overranged observation while a learned set awaits "
                    "verification", settings)
    begin(case)
    await_accept(case, 8 * timing.bound)
    estimate = timing.char + 2 * timing.learn + timing.front

    for label, broken, restore, failed in (("dead", ("dead", 1), ("dead", 0), {"low_power", "align"}),
                                           ("overranged", ("gain", 3), ("gain", 1), {"overrange"})):
        reason = supervisor.first_failed(failed)
        case.comment("a commit awaits verification")
        case.poll(SUP_STATUS, VERIFY_PENDING, VERIFY_PENDING, 3 * timing.bound)
        case.comment("observation path %s before the verifying capture" % label)
        case.obskey(*broken)
        case.clear_events(IRQ_STATUS1, EVENT_ROLLED_BACK | EVENT_FROZEN)
        case.poll(SUP_STATUS, FROZEN | (reason << REASON_SHIFT), FROZEN | REASON_MASK,
                  2 * timing.bound)
        case.comment("the unverified set was rolled back before the freeze")
        case.read(IRQ_STATUS1, EVENT_ROLLED_BACK | EVENT_FROZEN, EVENT_ROLLED_BACK | EVENT_FROZEN)
        case.read(SUP_STATUS, RUNNING, RUNNING | VERIFY_PENDING)
        case.read(regmap.BANK_STATUS, BANK_VERIFIED, BANK_VERIFIED | BANK_BUSY)
        case.read(regmap.STATUS, regmap.STATUS_VERIFIED, regmap.STATUS_VERIFIED)
        case.comment("path restored: the freeze clears and learning resumes")
        case.obskey(*restore)
        case.poll(SUP_STATUS, 0, FROZEN | REASON_MASK, settings.retry + 2 * timing.bound)
        await_accept(case, 8 * timing.bound)
        poll_nmse(case, LEARNED_BAND, 4 * timing.bound)
        estimate += settings.retry + 2 * timing.front + timing.char + 2 * timing.learn

    case.stop()
    case.read(SUP_TIMEOUTS, 0)
    case.read(SUP_FREEZES, 0, 0xFFFFFFFF ^ 0x7)
    case.read(SUP_STATUS, 0, TIMEOUT_MASK)
    built = seal(case, estimate, ["loop_clean"])
    case.loop.update({"pa": "wh"})
    case.figures["lines"] = case.lines
    return built


# -----------------------------------------------------------------------------
# Two learned sets meeting on air
# -----------------------------------------------------------------------------
SET_TAIL_LINES = 20000
# well inside the capture and evaluation that would verify the second set
SECOND_SET_CYCLES = 5000
SLOTS = 160


def build_set_change(name, seed):
    """Learned set to learned set on air, each read back through the bank window.

    The second commit is stopped before its verification, so the stop rolls
    it back. The active bank then holds the first learned set and the shadow
    the second, and the sets on air were the identity, the first, the second
    and the first again, which the post-check follows through the dump.
    """
    settings = mode_settings()
    timing = Timing(settings)
    case = new_case(name, seed, "two learned sets on air in turn, read back through the bank window",
                    settings)
    begin(case)

    case.comment("first commit, accepted by the next capture")
    case.poll(SUP_COMMITS, 1, 0xFFFFFFFF, 8 * timing.bound)
    case.log(SUP_COMMITS)
    await_accept(case, 2 * timing.bound)

    case.comment("second commit, on air for a while, stopped before its verification")
    case.poll(SUP_COMMITS, 2, 0xFFFFFFFF, 2 * timing.bound)
    case.log(SUP_COMMITS)
    case.read(SUP_ROLLBACKS, 0)
    case.wait(SECOND_SET_CYCLES)
    case.read(SUP_STATUS, VERIFY_PENDING, VERIFY_PENDING)
    case.logw(regmap.COMMAND, regmap.CMD_STOP)
    case.poll(SUP_STATUS, STATE_STOPPED << STATE_SHIFT, STATE_MASK | RUNNING, 4000)
    case.log(SUP_COMMITS)
    case.log(SUP_ROLLBACKS)

    case.comment("first set rolled back in, both banks marked as learned")
    learned = BANK_VERIFIED | BANK_LEARNED_ACTIVE | BANK_LEARNED_SHADOW
    case.read(regmap.BANK_STATUS, learned, learned | BANK_BUSY)
    case.log(regmap.BANK_STATUS)
    for bank in (0, 1):
        for slot in range(SLOTS):
            case.log(regmap.slot_address(bank, slot))
            case.log(regmap.slot_address(bank, slot, imaginary=True))
    case.log(regmap.BANK_STATUS)
    case.read(SUP_TIMEOUTS, 0)

    phase = timing.char + 2 * timing.learn + timing.front
    built = seal(case, phase, ["loop_clean", "learn_sets"], fixed=SET_TAIL_LINES)
    case.loop.update({"pa": "wh", "set_schedule": ["identity", "active", "shadow", "active"]})
    case.figures["lines"] = case.lines
    return built


# -----------------------------------------------------------------------------
# Rollback limit
# -----------------------------------------------------------------------------
EVENT_LEARNING_STOPPED = regmap.IRQ_SUP_LEARNING_STOPPED
FREEZE_ROLLBACKS = regmap.FREEZE_ROLLBACKS
SUP_CONSECUTIVE = regmap.SUP_CONSECUTIVE


def build_rollback_limit(name, seed):
    settings = mode_settings()
    settings.rollback_limit = 1
    timing = Timing(settings)
    case = new_case(name, seed, "rollback limit of one reached by a dead path at the first "
                    "verification", settings)
    begin(case)

    # No rollback can come before the first commit, because the set on air
    # is verified until then.
    case.comment("the first commit awaits verification")
    case.poll(SUP_STATUS, VERIFY_PENDING, VERIFY_PENDING, 8 * timing.bound)
    case.read(SUP_COMMITS, 1)
    case.read(regmap.STATUS, 1 << 11, (1 << 11) | regmap.STATUS_VERIFIED)
    case.obskey("dead", 1)
    case.clear_events(IRQ_STATUS1, EVENT_ROLLED_BACK | EVENT_FROZEN | EVENT_LEARNING_STOPPED)

    case.comment("the rollback reaches the limit: learning stops with its reason")
    case.poll(SUP_STATUS, FROZEN | (FREEZE_ROLLBACKS << REASON_SHIFT),
              FROZEN | REASON_MASK | RUNNING | STATE_MASK, 2 * timing.bound)
    case.read(IRQ_STATUS1, EVENT_ROLLED_BACK | EVENT_LEARNING_STOPPED,
              EVENT_ROLLED_BACK | EVENT_LEARNING_STOPPED)
    case.read(SUP_ROLLBACKS, 1)
    case.read(SUP_CONSECUTIVE, 1)
    case.read(regmap.BANK_STATUS, BANK_VERIFIED, BANK_VERIFIED | BANK_LEARNED_ACTIVE | BANK_BUSY)
    case.read(regmap.STATUS, regmap.STATUS_VERIFIED, regmap.STATUS_VERIFIED | (1 << 11))

    case.comment("path restored: a start clears the reason and runs again")
    case.obskey("dead", 0)
    case.command(regmap.CMD_START)
    case.read(SUP_STATUS, RUNNING, RUNNING | FROZEN | REASON_MASK)
    case.clear_events(IRQ_STATUS1, EVENT_PACHAR_DONE)
    case.poll(IRQ_STATUS1, EVENT_PACHAR_DONE, EVENT_PACHAR_DONE, 2 * timing.bound)
    case.stop()
    case.read(SUP_TIMEOUTS, 0)
    case.read(SUP_STATUS, 0, TIMEOUT_MASK)
    estimate = 4 * timing.char + timing.learn + 2 * timing.front
    built = seal(case, estimate, ["loop_clean"])
    case.loop.update({"pa": "wh"})
    case.figures["lines"] = case.lines
    return built


CASES = {
    "learn_set_change": Entry(build_set_change, 35, "learned set to learned set on air, sets read "
                              "through the bank window"),
    "learn_mode_changes": Entry(build_mode_changes, 31, "order, memory, cross terms, steps and "
                                "modes changed while learning"),
    "learn_arctan": Entry(build_arctan, 32, "learning on the arctangent PA against the float twin"),
    "learn_zero_tone": Entry(build_zero_tone, 33, "zero input and a full-scale tone in learn mode"),
    "learn_obs_faults": Entry(build_obs_faults, 34, "dead and overranged observation in "
                              "mid-learning, rollback first"),
    "learn_limit_stop": Entry(build_rollback_limit, 35, "rollback limit reached at the first "
                              "verification"),
}
