# =============================================================================
# decim_loop.py : supervisor and closed loop at a decimated observation
# =============================================================================

from dataclasses import replace

import numpy as np

from tdpd_model import cfr, obs, regmap

from .cfr_cases import papr_settings
from .common import Entry
from .learn_modes import (BANK_BUSY, BANK_VERIFIED, BASELINE, LEARNED_BAND, Timing,
                          await_accept, begin, build_zero_tone, learn_steps, mode_settings,
                          new_case, poll_nmse, seal)
from .loop_cases import (BLOCK, EVENT_CAPTURE_ABORT, EVENT_CAPTURE_DONE, EVENT_FROZEN,
                         EVENT_PACHAR_DONE, EVENT_ROLLED_BACK, FREEZE_ABORT, FREEZE_LOW_POWER,
                         FREEZE_OVERRANGE, FROZEN, IRQ_STATUS1, IRQ_STATUS3, LEARN_COMMITS,
                         LEARN_ROLLBACKS, MEASURE_LINES, MODE_CHAR, MODE_LEARN, PA_READY,
                         REASON_MASK, REASON_SHIFT, RUNNING, SETTLE_LINES, STATE_CHAR_PASS,
                         STATE_IDLE, STATE_MASK, STATE_SHIFT, SUP_COMMITS, SUP_FREEZES,
                         SUP_ROLLBACKS, SUP_STATUS, SUP_TIMEOUTS, TIMEOUT_MASK, VERIFY_PENDING,
                         Built, LoopCase, learn_loop, learn_plan, learn_settings, loop_stimulus,
                         path_settings, short_char_settings, stop_verified)
from .stat_cases import obs_tap_case

# -----------------------------------------------------------------------------
# Decimation and steps
# -----------------------------------------------------------------------------
R4 = 2
R4_PA_STEPS = (4,) + (3,) * 12
R4_LEARN_STEPS = (2,) + (1,) * 12
# fraction of the path delay in 1/64 sample, as the float twin takes it
PATH_LAG = 16
# the path gives its beats on the lines k with k mod R equal to this
SAMPLE_PHASE = 1

EVENT_ALIGN_END = regmap.IRQ_ALIGN_PASS_END
BEST_KNOWN = regmap.SUP_STATUS_BEST_KNOWN
CAP_DECIMATION_SHIFT = regmap.CAP_STATUS_DECIMATION_SHIFT
CAP_DECIMATION_MASK = regmap.CAP_STATUS_DECIMATION_MASK
ALIGN_HOLDS = regmap.ALIGN_STATUS_HOLD | regmap.ALIGN_STATUS_DELAY_HOLD
STATE_LEARN_PASS = 13
DROP_COUNTS = (regmap.CFR_A_DROP_COUNT, regmap.CFR_B_DROP_COUNT)
CANCEL_COUNTS = (regmap.CFR_A_CANCEL_COUNT, regmap.CFR_B_CANCEL_COUNT)


def path_keys(r):
    """Keys of the testbench path that set the ADC to 1474.56 / 2^r Msps."""
    return {"decimation": 1 << r, "beat_phase": SAMPLE_PHASE % (1 << r)}


def decimated_path(pa, r, **changes):
    values = path_keys(r) if r else {}
    values.update(changes)
    return path_settings(pa, **values)


def switch_path(case, r):
    """Set the path to the rate of OBS_DECIMATION = r."""
    for key, value in path_keys(r).items():
        case.obskey(key, value)


def read_capture_rate(case, r):
    case.read(regmap.CAP_STATUS, r << CAP_DECIMATION_SHIFT, CAP_DECIMATION_MASK)


# -----------------------------------------------------------------------------
# Closed loop at R = 4
# -----------------------------------------------------------------------------
def build_learn_subnyq(name, seed):
    settings = learn_settings()
    settings.window = 4096
    settings.cfr = papr_settings(((0.0, 3276, "64qam"),))
    settings.obs_decimation = R4
    settings.pa_steps = R4_PA_STEPS
    settings.learn_steps = [(13 * q + k, R4_LEARN_STEPS[k]) for q in range(4) for k in range(13)]

    case = LoopCase(name, seed, "learn from a cold start at R = 4, Wiener-Hammerstein PA, order "
                    "13, memory 3, 2^19 updates, CFR with both stages and the clip", settings)
    case.read(regmap.ID, 0x54445044)
    case.read(regmap.LATENCY, 94)
    case.configure(MODE_LEARN)
    case.obspath(decimated_path(obs.PA_WH, R4))
    verify, char, learn, budget = learn_plan(case, LEARN_COMMITS, LEARN_ROLLBACKS)
    # A PA pass at R = 4 sees a quarter of the errors, so the budget allows
    # four times the characterization passes of R = 1.
    budget += 3 * 3 * char
    start = SETTLE_LINES + MEASURE_LINES
    measure = start + budget + 2 * verify + 6000 + 20000
    lines = measure + MEASURE_LINES + 1000
    case.start_stream(loop_stimulus(seed, lines))

    case.at(start)
    case.comment("cold start in learn mode")
    case.command(regmap.CMD_COLD_START)
    case.comment("%d commits of B updates each" % LEARN_COMMITS)
    case.poll(SUP_COMMITS, LEARN_COMMITS, 0xFFFFFFFF, budget)
    stop_verified(case, verify)
    case.comment("the last commit was verified, fewer than eight rollbacks, no timeout")
    case.read(SUP_COMMITS, LEARN_COMMITS)
    case.read(SUP_ROLLBACKS, 0, 0xFFFFFFFF ^ 0x7)
    case.read(SUP_STATUS, 0, TIMEOUT_MASK | REASON_MASK | FROZEN)
    case.read(SUP_TIMEOUTS, 0)
    case.read(regmap.STATUS, 0x400, 0x400)
    read_capture_rate(case, R4)
    case.read(regmap.ALIGN_STATUS, R4 << regmap.ALIGN_STATUS_DECIMATION_SHIFT,
              regmap.ALIGN_STATUS_DECIMATION_MASK)
    for counter in (regmap.SUP_CYCLES, regmap.SUP_ACCEPTED, regmap.SUP_ROLLBACKS,
                    regmap.SUP_RECHECKS):
        case.log(counter)
    case.finish(start + 2 * BLOCK)

    case.max_cycles = lines + 3 * learn
    case.checks = ["loop_clean", "loop_nmse", "loop_twin", "loop_acpr"]
    case.loop = learn_loop(settings, "wh", measure, list(R4_LEARN_STEPS), True)
    case.loop.update({"decimation": 1 << R4, "sample_phase": SAMPLE_PHASE, "lag": PATH_LAG})
    case.figures["cycle bounds (verify, char, learn, budget)"] = [verify, char, learn, budget]
    case.figures["lines"] = lines
    return Built(case)


# -----------------------------------------------------------------------------
# Unusable observation at R = 1 and R = 4
# -----------------------------------------------------------------------------
def unusable_phases(case, settings, cycle, phases, first_freeze):
    """Break the path during a PA pass, check the freeze and its retry, restore.

    Each phase adds two to SUP_FREEZES, and neither capture of a phase may
    start an alignment when the phase's reason is checked ahead of it.
    """
    count = first_freeze
    for label, broken, reason, restore, event, aligns in phases:
        case.comment("path %s during a PA pass, so the next capture sees it whole" % label)
        case.poll(SUP_STATUS, STATE_CHAR_PASS << STATE_SHIFT, STATE_MASK, 2 * cycle)
        for key, value in broken:
            case.obskey(key, value)
        case.clear_events(IRQ_STATUS1, EVENT_FROZEN | EVENT_PACHAR_DONE)
        case.comment("freeze with reason %d" % reason)
        case.poll(SUP_STATUS, FROZEN | (reason << REASON_SHIFT), FROZEN | REASON_MASK, 2 * cycle)
        case.read(IRQ_STATUS1, EVENT_FROZEN, EVENT_FROZEN)
        count += 1
        case.read(SUP_FREEZES, count)

        case.comment("the retry fails again with the same reason")
        case.poll(SUP_STATUS, STATE_IDLE << STATE_SHIFT, STATE_MASK, cycle)
        case.clear_events(IRQ_STATUS3, EVENT_CAPTURE_DONE | EVENT_CAPTURE_ABORT)
        case.clear_events(IRQ_STATUS1, EVENT_PACHAR_DONE | EVENT_ALIGN_END)
        case.poll(IRQ_STATUS3, event, EVENT_CAPTURE_DONE | EVENT_CAPTURE_ABORT,
                  settings.retry + cycle)
        case.poll(SUP_STATUS, STATE_IDLE << STATE_SHIFT, STATE_MASK, cycle)
        case.read(SUP_STATUS, FROZEN | (reason << REASON_SHIFT), FROZEN | REASON_MASK)
        count += 1
        case.read(SUP_FREEZES, count)
        if not aligns:
            case.comment("no alignment was started for the retry")
            case.read(IRQ_STATUS1, 0, EVENT_PACHAR_DONE | EVENT_ALIGN_END)
        if reason == FREEZE_LOW_POWER and ("dead", 1) in broken:
            case.read(regmap.CAP_OBS_ENERGY_LO, 0)
            case.read(regmap.CAP_OBS_ENERGY_HI, 0)

        case.comment("path restored while idle: the next capture clears the freeze")
        for key, value in restore:
            case.obskey(key, value)
        case.poll(SUP_STATUS, 0, FROZEN | REASON_MASK, settings.retry + 2 * cycle)
        case.clear_events(IRQ_STATUS1, EVENT_PACHAR_DONE)
        case.poll(IRQ_STATUS1, EVENT_PACHAR_DONE, EVENT_PACHAR_DONE, 2 * cycle)
        case.read(SUP_STATUS, RUNNING, RUNNING | FROZEN)
    return count


def restart_at(case, r, cycle):
    """Stop, set the decimation and the path to it, cold start and wait for the baseline."""
    case.stop()
    case.comment("observation at R = %d" % (1 << r))
    case.write(regmap.OBS_DECIMATION, r)
    case.command(regmap.CMD_APPLY)
    case.poll(regmap.STATUS, 0, regmap.STATUS_APPLY_PENDING, 2000)
    case.read(regmap.ACTIVE_OFFSET + regmap.OBS_DECIMATION, r)
    if r:
        switch_path(case, r)
    case.clear_events(IRQ_STATUS1, EVENT_PACHAR_DONE)
    case.command(regmap.CMD_COLD_START)
    case.comment("the baseline and the first PA pass at this rate")
    case.poll(IRQ_STATUS1, EVENT_PACHAR_DONE, EVENT_PACHAR_DONE, 3 * cycle)
    case.read(SUP_STATUS, RUNNING | BEST_KNOWN, RUNNING | BEST_KNOWN | FROZEN)
    read_capture_rate(case, r)


# A silent observation carries the path noise alone, at -60 dBFS, a mean
# power of about 1,100 per sample against the floor of 2^20.
LOW_POWER_PHASES = [
    ("dead 1", [("dead", 1)], FREEZE_LOW_POWER, [("dead", 0)], EVENT_CAPTURE_DONE, False),
    ("silent", [("noise_dbfs", -60), ("silent", 1)], FREEZE_LOW_POWER,
     [("silent", 0), ("noise_dbfs", -2000)], EVENT_CAPTURE_DONE, False),
]


def unusable_case(name, seed, description, rates, phases):
    settings, cycle = short_char_settings(seed)
    case = LoopCase(name, seed, description, settings)
    case.read(regmap.ID, 0x54445044)
    case.configure(MODE_CHAR)
    case.obspath(path_settings(obs.PA_ARCTAN, snr=-2000.0))
    lines = SETTLE_LINES + len(rates) * (3 + 5 * len(phases) // 2) * cycle
    case.start_stream(loop_stimulus(seed, lines))

    case.at(SETTLE_LINES)
    freezes = 0
    for index, r in enumerate(rates):
        if index == 0 and r == 0:
            case.command(regmap.CMD_COLD_START)
            case.comment("first usable capture: the baseline")
            case.poll(SUP_STATUS, BEST_KNOWN, BEST_KNOWN | FROZEN, 2 * cycle)
        else:
            restart_at(case, r, cycle)
        case.read(SUP_FREEZES, freezes)
        freezes = unusable_phases(case, settings, cycle, phases, freezes)

    case.stop()
    case.read(SUP_FREEZES, freezes)
    case.read(SUP_COMMITS, 0)
    case.read(SUP_ROLLBACKS, 0)
    case.read(SUP_TIMEOUTS, 0)
    case.finish(lines)
    case.max_cycles = lines + 20000
    case.checks = ["loop_clean"]
    case.figures["cycle bound"] = cycle
    return Built(case)


def build_low_power(name, seed):
    return unusable_case(name, seed, "dead ADC and silent observation at R = 1 and R = 4, "
                         "low-power freeze ahead of the alignment", [0, R4], LOW_POWER_PHASES)


def build_overrange(name, seed):
    phases = [("gain 3", [("gain", 3)], FREEZE_OVERRANGE, [("gain", 1)], EVENT_CAPTURE_DONE,
               False)]
    return unusable_case(name, seed, "overranged observation at R = 4", [R4], phases)


# -----------------------------------------------------------------------------
# Learning at R = 4
# -----------------------------------------------------------------------------
def r4_settings():
    settings = mode_settings()
    settings.obs_decimation = R4
    settings.pa_steps = R4_PA_STEPS
    settings.learn_steps = learn_steps(R4_LEARN_STEPS)
    return settings


def r4_case(name, seed, description):
    settings = r4_settings()
    case = new_case(name, seed, description, settings)
    switch_path(case, R4)
    return case, settings, Timing(settings)


def build_dead_link(name, seed):
    case, settings, timing = r4_case(name, seed, "tvalid low at R = 4 while a learned set "
                                     "awaits verification")
    begin(case)
    # A PA pass at R = 4 sees a quarter of the errors, so allow for more of them.
    await_accept(case, 16 * timing.bound)

    case.comment("a commit awaits verification")
    case.poll(SUP_STATUS, VERIFY_PENDING, VERIFY_PENDING, 3 * timing.bound)
    case.comment("link dead before the verifying capture")
    case.obskey("dead", 2)
    case.clear_events(IRQ_STATUS1, EVENT_ROLLED_BACK | EVENT_FROZEN)
    case.clear_events(IRQ_STATUS3, EVENT_CAPTURE_DONE | EVENT_CAPTURE_ABORT)
    case.poll(SUP_STATUS, FROZEN | (FREEZE_ABORT << REASON_SHIFT), FROZEN | REASON_MASK,
              2 * timing.bound)
    case.comment("missing observation abort, the unverified set rolled back before the freeze")
    case.read(IRQ_STATUS3, EVENT_CAPTURE_ABORT, EVENT_CAPTURE_DONE | EVENT_CAPTURE_ABORT)
    case.read(regmap.CAP_STATUS, (obs.CAP_OBS_MISS << 4) | (R4 << CAP_DECIMATION_SHIFT),
              0x70 | CAP_DECIMATION_MASK)
    case.read(regmap.CAP_LENGTH, 0)
    case.read(IRQ_STATUS1, EVENT_ROLLED_BACK | EVENT_FROZEN, EVENT_ROLLED_BACK | EVENT_FROZEN)
    case.read(SUP_STATUS, RUNNING, RUNNING | VERIFY_PENDING)
    case.read(regmap.BANK_STATUS, BANK_VERIFIED, BANK_VERIFIED | BANK_BUSY)

    case.comment("link restored: the freeze clears and learning resumes")
    case.obskey("dead", 0)
    case.poll(SUP_STATUS, 0, FROZEN | REASON_MASK, settings.retry + 2 * timing.bound)
    await_accept(case, 16 * timing.bound)
    case.stop()
    case.read(SUP_TIMEOUTS, 0)
    case.read(SUP_FREEZES, 1, 0xFFFFFFFF ^ 0x7)
    case.read(SUP_STATUS, 0, TIMEOUT_MASK)
    estimate = 4 * timing.char + 4 * timing.learn + settings.retry + 4 * timing.front
    built = seal(case, estimate, ["loop_clean"], margin=2.0)
    case.loop.update({"pa": "wh"})
    case.figures["lines"] = case.lines
    return built


# Stage thresholds of the drain case. The pulse tables of the loop cases are
# zero, so the thresholds change no sample, and at this level the stimulus
# of the case has a peak about every 82 lines and none dropped.
DRAIN_THRESHOLD = 16000
DRAIN_SEED = 1905
# cycles after the apply command in which the engine pass still runs
PENDING_CHECK = 2000


def build_apply(name, seed, drain=False):
    """R = 1 to R = 4 by an apply while learning, with the path switched right after it.

    The apply takes effect at the safe point, before the next arm, and the
    first beat of that capture is checked about 330 edges after the arm, so
    a path switched as soon as the apply reads done meets the new rate.
    """
    settings = mode_settings()
    if drain:
        settings.cfr = replace(settings.cfr, stage_threshold=(DRAIN_THRESHOLD, DRAIN_THRESHOLD))
    timing = Timing(settings)
    description = "OBS_DECIMATION applied while learning, R = 1 to 4"
    if drain:
        description += ", CFR peaks dropped only in the drain"
    case = new_case(name, seed, description, settings)
    begin(case)
    await_accept(case, 8 * timing.bound)
    poll_nmse(case, LEARNED_BAND, 4 * timing.bound)

    if drain:
        case.comment("apply during a learning pass, which suppresses its commit")
        case.poll(SUP_STATUS, STATE_LEARN_PASS << STATE_SHIFT, STATE_MASK, 2 * timing.bound)
        for counter in DROP_COUNTS + CANCEL_COUNTS:
            case.write(counter, 0)
    case.comment("R = 4 into the shadow, the steps of R = 1 kept")
    case.write(regmap.OBS_DECIMATION, R4)
    case.read(regmap.ACTIVE_OFFSET + regmap.OBS_DECIMATION, 0)
    case.command(regmap.CMD_APPLY)
    if drain:
        case.wait(PENDING_CHECK)
        case.comment("still pending away from the safe point, no peak dropped")
        case.read(regmap.STATUS, regmap.STATUS_APPLY_PENDING,
                  regmap.STATUS_APPLY_PENDING | regmap.STATUS_DRAINING)
        for counter in DROP_COUNTS:
            case.read(counter, 0)
        for counter in CANCEL_COUNTS:
            case.log(counter)
    case.comment("the apply takes effect within one capture cycle")
    case.poll(regmap.STATUS, 0, regmap.STATUS_APPLY_PENDING, 2 * timing.bound)
    switch_path(case, R4)
    if drain:
        case.comment("the drain of at most 32 edges drops fewer than 64 peaks per stage")
        for counter in DROP_COUNTS:
            case.read(counter, 0, 0xFFFFFFC0)
    case.read(regmap.ACTIVE_OFFSET + regmap.OBS_DECIMATION, R4)
    case.comment("verified set on air, PA model not ready, baseline pending, holds released")
    case.read(SUP_STATUS, BASELINE | RUNNING, BASELINE | RUNNING | PA_READY | VERIFY_PENDING)
    case.read(regmap.BANK_STATUS, BANK_VERIFIED, BANK_VERIFIED | BANK_BUSY)
    case.read(regmap.ALIGN_STATUS, 0, ALIGN_HOLDS)

    case.comment("the baseline at R = 4, a new PA model and learning at R = 4")
    case.poll(SUP_STATUS, 0, BASELINE, 2 * timing.bound)
    read_capture_rate(case, R4)
    case.read(regmap.ALIGN_STATUS, R4 << regmap.ALIGN_STATUS_DECIMATION_SHIFT,
              regmap.ALIGN_STATUS_DECIMATION_MASK)
    case.poll(SUP_STATUS, PA_READY, PA_READY, 16 * timing.bound)
    await_accept(case, 16 * timing.bound)
    case.stop()
    case.read(SUP_TIMEOUTS, 0)
    case.read(SUP_FREEZES, 0)
    case.read(SUP_STATUS, 0, TIMEOUT_MASK | REASON_MASK)
    estimate = 6 * timing.char + 8 * timing.learn + 4 * timing.front
    built = seal(case, estimate, ["loop_clean"], margin=2.0)
    case.loop.update({"pa": "wh"})
    case.figures["lines"] = case.lines
    if drain:
        front = cfr.cfr_front(case.segment.ravel(), np.ones(case.segment.shape[0], bool),
                              settings.cfr)
        assert not any(d.any() for d in front.dropped), "the stimulus drops peaks by itself"
        case.figures["peaks per stage in the stimulus tile"] = [int(p.sum()) for p in front.peaks]
    return built


def build_stat_tap(name, seed):
    return obs_tap_case(name, seed, decimation=R4, path_keys=path_keys(R4))


def build_zero_tone_r4(name, seed):
    return build_zero_tone(name, seed, settings=r4_settings(), path=path_keys(R4), warm=12)


CASES = {
    "loop_learn_subnyq": Entry(build_learn_subnyq, 16, "learn 2^19 updates at R = 4, WH PA "
                               "13/3, CFR on, NMSE and ACPR"),
    "obs_low_power": Entry(build_low_power, 1901, "dead ADC and silent observation at R = 1 "
                           "and 4, low-power freeze"),
    "obs_overrange_r4": Entry(build_overrange, 1902, "overranged observation at R = 4"),
    "obs_dead_link": Entry(build_dead_link, 1903, "tvalid low at R = 4, abort and rollback"),
    "obs_apply_learn": Entry(build_apply, 1904, "R = 1 to 4 applied while learning"),
    "stat_obs_tap_r4": Entry(build_stat_tap, 1906, "spectrum and histogram of the observation "
                             "input at R = 4"),
    "learn_zero_tone_r4": Entry(build_zero_tone_r4, 1907, "zero input and a full-scale tone "
                                "while learning at R = 4"),
    "obs_apply_drain": Entry(lambda name, seed: build_apply(name, seed, drain=True), DRAIN_SEED,
                             "R = 1 to 4 applied in a learning pass, CFR drain"),
}
