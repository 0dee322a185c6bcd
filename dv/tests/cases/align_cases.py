# =============================================================================
# align_cases.py : alignment unit at the top level
# =============================================================================

from tdpd_model import align, obs, regmap
from tdpd_model.align import AlignConfig
from tdpd_model.obscase import (ALIGN_CONTROL, ALIGN_LENGTH, ALIGN_START, ALIGN_STATUS,
                                ALIGN_STOP, settings)

from .capture_cases import NOMINAL, base_config, check_delay, new_case, plan, variant
from .common import Entry

SHORT_WINDOW = 1024


def lag_case(delays, length_k=4, window=SHORT_WINDOW, expect_ok=True):
    """One capture and evaluate pass per residual delay."""
    def build(name, seed, obs_mode="file"):
        case = new_case(name, seed, "alignment at residual delays %s"
                        % ", ".join("%g" % d for d in delays), obs_mode)
        length = 1024 * length_k
        paths = [settings(NOMINAL + d) for d in delays]
        arms, total = plan(case, paths, length, window=window)
        case.build_streams(total)
        case.start_streams()
        case.configure(cap=base_config(length_k), align_cfg=AlignConfig(window=window))
        for index, delay in enumerate(delays):
            if index:
                case.path_switch(index)
            case.arm(arms[index])
            result = case.align()
            if expect_ok:
                check_delay(case, NOMINAL + delay)
            else:
                assert result.reason == align.ALIGN_EDGE, align.ALIGN_REASONS[result.reason]
        case.end()
        return case
    return build


def align_tone(name, seed, obs_mode="file"):
    case = new_case(name, seed, "a tone fails the uniqueness or curvature check", obs_mode)
    tone = {"kind": "tone", "frequency": 61.44e6, "amplitude": 0.3}
    arms, total = plan(case, [settings(NOMINAL + 3.25)] * 2, 4096, kinds=[tone, {}],
                       window=SHORT_WINDOW)
    case.build_streams(total)
    case.start_streams()
    case.configure(cap=base_config(4), align_cfg=AlignConfig(window=SHORT_WINDOW))
    case.arm(arms[0])
    result = case.align()
    assert result.reason in (align.ALIGN_UNIQUE, align.ALIGN_CURVATURE), \
        align.ALIGN_REASONS[result.reason]
    case.comment("OFDM afterwards aligns again")
    case.arm(arms[1])
    case.align()
    check_delay(case, NOMINAL + 3.25)
    case.end()
    return case


def align_dead(name, seed, obs_mode="file"):
    case = new_case(name, seed, "a dead observation fails the quality check", obs_mode)
    arms, total = plan(case, [settings(NOMINAL, dead=1)], 4096, window=SHORT_WINDOW)
    case.build_streams(total)
    case.start_streams()
    case.configure(cap=base_config(4), align_cfg=AlignConfig(window=SHORT_WINDOW))
    case.arm(arms[0])
    result = case.align()
    assert result.reason == align.ALIGN_QUALITY
    case.end()
    return case


def align_curvature(name, seed, obs_mode="file"):
    case = new_case(name, seed, "a curvature limit above the peak's fails the curvature check",
                    obs_mode)
    arms, total = plan(case, [settings(NOMINAL + 1.5)], 4096, window=SHORT_WINDOW)
    case.build_streams(total)
    case.start_streams()
    case.configure(cap=base_config(4),
                   align_cfg=AlignConfig(window=SHORT_WINDOW, min_curvature=0xFFFF))
    case.arm(arms[0])
    result = case.align()
    assert result.reason == align.ALIGN_CURVATURE, align.ALIGN_REASONS[result.reason]
    case.end()
    return case


def align_pa_noise(name, seed, obs_mode="file"):
    case = new_case(name, seed, "arctangent PA, observation gain, phase and noise", obs_mode)
    paths = [settings(NOMINAL - 77.375, pa=obs.PA_ARCTAN, gain=0.9, phase=40.0, snr=35.0,
                      signal_dbfs=-13.0, seed=seed),
             settings(NOMINAL + 140.6, pa=obs.PA_WH, gain=1.1, phase=-120.0, snr=30.0,
                      signal_dbfs=-13.0, seed=seed + 1)]
    arms, total = plan(case, paths, 8192, window=4096)
    case.build_streams(total)
    case.start_streams()
    norm = int(round(32768 / (1.5 * 0.9)))
    case.configure(cap=base_config(8), align_cfg=AlignConfig(norm_re=norm, norm_im=-3000))
    case.arm(arms[0])
    case.align()
    check_delay(case, NOMINAL - 77.375)
    case.comment("new factor after an apply")
    case.configure(align_cfg=AlignConfig(norm_re=20000, norm_im=5000))
    case.arm(arms[1])
    result = case.align()
    # the Wiener-Hammerstein sections add group delay of their own
    assert result.correlation.ok
    case.end()
    return case


def align_hold(name, seed, obs_mode="file"):
    case = new_case(name, seed, "phase hold kept across passes and released by an apply", obs_mode)
    paths = [settings(NOMINAL + 10.5, phase=30.0), settings(NOMINAL + 10.5, phase=75.0),
             settings(NOMINAL + 10.5, phase=75.0)]
    arms, total = plan(case, paths, 4096, window=SHORT_WINDOW)
    case.build_streams(total)
    case.start_streams()
    case.configure(cap=base_config(4), align_cfg=AlignConfig(window=SHORT_WINDOW))
    first = None
    for index in range(3):
        if index:
            case.path_switch(index)
        if index == 2:
            case.configure(align_cfg=AlignConfig(window=SHORT_WINDOW))
        case.arm(arms[index])
        result = case.align()
        if index == 0:
            first = (result.norm_re, result.norm_im)
        elif index == 1:
            assert (result.norm_re, result.norm_im) == first
        else:
            assert (result.norm_re, result.norm_im) != first
    case.end()
    return case


def align_apb_meet(name, seed, obs_mode="file"):
    case = new_case(name, seed, "APB reads of the buffers while the alignment reads them", obs_mode)
    arms, total = plan(case, [settings(NOMINAL - 33.75)], 4096, window=SHORT_WINDOW)
    case.build_streams(total)
    case.start_streams()
    case.configure(cap=base_config(4), align_cfg=AlignConfig(window=SHORT_WINDOW))
    case.arm(arms[0])
    reads = []
    for index in range(200):
        key = ("u", "y", "obs")[index % 3]
        reads.append((key, int(case.rng.integers(0, 4096))))
    case.align(reads_during=reads)
    check_delay(case, NOMINAL - 33.75)
    case.end()
    return case


def align_stale(length_k):
    def build(name, seed, obs_mode="file"):
        case = new_case(name, seed, "stale buffer data never read at L = %dK" % length_k,
                        obs_mode)
        length = 1024 * length_k
        paths = [settings(NOMINAL + 120.0, gain=1.5), settings(NOMINAL - 61.25)]
        arms, total = plan(case, paths, 16384, window=4096)
        case.build_streams(total)
        case.start_streams()
        case.comment("fill every buffer with an earlier capture")
        case.configure(cap=base_config(16))
        case.arm(arms[0])
        old = {key: case.buffers[key].copy() for key in case.buffers}
        case.configure(cap=base_config(length_k))
        case.arm(arms[1])
        if length < 16384:
            case.comment("samples past L keep the earlier capture")
            for key in old:
                case.known[key][length:] = True
                case.buffers[key][length:] = old[key][length:]
            case.read_buffers(range(length - 8, length + 8))
        case.align()
        check_delay(case, NOMINAL - 61.25)
        case.end()
        return case
    return build


def align_bad_length(name, seed, obs_mode="file"):
    case = new_case(name, seed, "lengths outside the rules fail at once", obs_mode)
    arms, total = plan(case, [settings(NOMINAL)], 1024, window=SHORT_WINDOW)
    case.build_streams(total)
    case.start_streams()
    case.configure(cap=base_config(1), align_cfg=AlignConfig(window=SHORT_WINDOW))
    case.arm(arms[0])
    for length in (1020, 1026, 16388):
        result = case.align(length=length)
        assert result.reason == align.ALIGN_QUALITY
    case.align(length=1024)
    check_delay(case, NOMINAL)
    case.end()
    return case


def align_stop(name, seed, obs_mode="file"):
    case = new_case(name, seed, "a stopped pass releases the phase hold", obs_mode)
    paths = [settings(NOMINAL - 20.25, phase=30.0), settings(NOMINAL - 20.25, phase=75.0)]
    arms, total = plan(case, paths, 4096, window=SHORT_WINDOW)
    case.build_streams(total)
    case.start_streams()
    case.configure(cap=base_config(4), align_cfg=AlignConfig(window=SHORT_WINDOW))
    case.arm(arms[0])
    first = case.align()
    case.path_switch(1)
    case.arm(arms[1])
    case.align_stop(500)
    second = case.align()
    assert (second.norm_re, second.norm_im) != (first.norm_re, first.norm_im)
    check_delay(case, NOMINAL - 20.25)
    case.end()
    return case


def align_start_busy(name, seed, obs_mode="file"):
    case = new_case(name, seed, "manual starts that meet a running pass", obs_mode)
    arms, total = plan(case, [settings(NOMINAL - 14.5)], 4096, window=SHORT_WINDOW)
    case.build_streams(total)
    case.start_streams()
    case.configure(cap=base_config(4), align_cfg=AlignConfig(window=SHORT_WINDOW))
    case.arm(arms[0])

    def second_start():
        case.comment("a start with another length while the pass runs")
        case.read(ALIGN_STATUS, 0x10001, 0x10003)
        case.write(ALIGN_LENGTH, 1024)
        case.write(ALIGN_CONTROL, ALIGN_START)
        case.read(ALIGN_STATUS, 0x10001, 0x10003)

    case.align(during=second_start)
    check_delay(case, NOMINAL - 14.5)
    case.comment("no pass follows, and LENGTH keeps the ignored value")
    case.wait(200)
    case.read(ALIGN_STATUS, 0x10002, 0x10003)
    case.read(ALIGN_LENGTH, 1024)
    case.comment("start with stop while busy stops the pass")
    case.align_stop(500, control=ALIGN_START | ALIGN_STOP)
    case.comment("start with stop while idle starts a pass")
    case.align(control=ALIGN_START | ALIGN_STOP)
    check_delay(case, NOMINAL - 14.5)
    case.end()
    return case


def align_pa(name, seed, obs_mode="file"):
    case = new_case(name, seed, "both PA models with gain and phase, no noise", obs_mode)
    paths = [settings(NOMINAL + 66.625, pa=obs.PA_ARCTAN, gain=0.8, phase=-150.0),
             settings(NOMINAL - 190.0, pa=obs.PA_WH, gain=0.7, phase=100.0)]
    arms, total = plan(case, paths, 4096, window=SHORT_WINDOW)
    case.build_streams(total)
    case.start_streams()
    case.configure(cap=base_config(4), align_cfg=AlignConfig(window=SHORT_WINDOW, norm_re=27307))
    case.arm(arms[0])
    case.align()
    check_delay(case, NOMINAL + 66.625)
    case.path_switch(1)
    case.configure(align_cfg=AlignConfig(window=SHORT_WINDOW, norm_re=-31000, norm_im=9000))
    case.arm(arms[1])
    result = case.align()
    assert result.correlation.ok
    case.end()
    return case


# -----------------------------------------------------------------------------
# Delay hold
# -----------------------------------------------------------------------------
HOLD_SHIFT = 4
HOLD_LENGTH = 4096
SHIFT_SHADOW = regmap.ALIGN_DELAY_SHIFT
SHIFT_ACTIVE = regmap.ALIGN_DELAY_SHIFT + regmap.ACTIVE_OFFSET


class HoldSteps:
    """Every successful pass with the delay before it, for the checks of a case."""

    def __init__(self, case):
        self.case = case
        self.steps = []

    def align(self, length=None, during=None):
        case = self.case
        state = {}

        # the holds as the pass starts
        def hold_state():
            if during is not None:
                during()
            state["held"] = case.unit.delay_hold
            state["kept"] = case.unit.norm if case.unit.hold else None

        before = case.unit.delay
        result = case.align(length=length, during=hold_state)
        corr = result.correlation
        if not corr.ok:
            return result
        step = {"before": before, "held": state["held"], "refined": corr.refined,
                "after": result.delay, "jump": result.jump,
                "norm": (result.norm_re, result.norm_im), "kept": state["kept"]}
        step["difference"] = corr.refined - before
        step["shift"] = case.align_active.delay_shift
        step["if_held"] = align.held_delay(before, corr.refined, step["shift"])[0]
        length = case.cap_length if length is None else length
        u = case.buffers["u"][:length]
        o = case.buffers["obs"][:length]
        cfg = case.align_active

        # what a unit without the hold, or measuring at d_a, would give
        tracked = align.stream_sums(u, o, corr.block, corr.refined, step["norm"],
                                    corr.decimation, corr.obs_first)
        step["stream_differs"] = tracked.err_energy != result.err_energy
        step["phase_differs"] = align.measured_phase(corr, cfg, result.delay) != result.phase
        step["fresh_norm"] = align.applied_norm(cfg, result.phase)
        self.steps.append(step)
        case.comment("d_a %d to %d, d_r %d%s" % (before, result.delay, corr.refined,
                                                  ", jump" if result.jump else ""))
        return result

    def find(self, **conditions):
        return [s for s in self.steps
                if all(s[key] == value for key, value in conditions.items())]


def hold_case(name, seed, description, residuals, passes, obs_mode):
    case = new_case(name, seed, description, obs_mode)
    case.delay_checks = True
    paths = [settings(NOMINAL + r, **extra) for r, extra in residuals]
    arms, total = plan(case, paths, HOLD_LENGTH, window=SHORT_WINDOW, passes=passes)
    case.build_streams(total + 2000)
    case.start_streams()
    return case, arms


def hold_config(shift=HOLD_SHIFT):
    return AlignConfig(window=SHORT_WINDOW, delay_shift=shift)


# Residual delays in samples. In the model D = d_r - d_a is 9, 8 and 7 on the
# passes over the second capture, -10, -9 and -8 over the third, then 40 and -60.
TRACK_RESIDUALS = [10.25, 10.390625, 10.125, 10.875, 9.359375]
TRACK_PASSES = [1, 3, 3, 1, 1]


def align_hold_track(name, seed, obs_mode="file"):
    residuals = [(r, {}) for r in TRACK_RESIDUALS]
    case, arms = hold_case(name, seed, "delay hold at shift 4 follows small moves of the path",
                           residuals, TRACK_PASSES, obs_mode)
    case.configure(cap=base_config(4), align_cfg=hold_config())
    case.read(SHIFT_SHADOW, HOLD_SHIFT)
    case.read(SHIFT_ACTIVE, HOLD_SHIFT)
    steps = HoldSteps(case)
    for index, count in enumerate(TRACK_PASSES):
        if index:
            case.path_switch(index)
        case.arm(arms[index])
        for _ in range(count):
            steps.align()
        check_delay(case, NOMINAL + TRACK_RESIDUALS[index])
    case.end()

    # rounding of the step at both signs, a step of more than one, no jump
    pairs = {(s["difference"], s["after"] - s["before"]) for s in steps.find(held=True)}
    for pair in ((8, 1), (7, 0), (-8, 0), (-9, -1)):
        assert pair in pairs, "no step D %d to %d in %s" % (pair + (sorted(pairs),))
    assert any(abs(after) >= 2 for _, after in pairs)
    assert not steps.find(jump=True)
    assert any(s["stream_differs"] for s in steps.steps)
    assert any(s["phase_differs"] for s in steps.steps)
    return case


# (residual delay, path phase in degrees), one capture and one pass each. In
# the model D is +151, +64, -65, -240 and +12 after the first capture.
JUMP_PATHS = [(20.25, 30.0), (22.6, 75.0), (23.609375, 120.0), (21.65625, 160.0),
              (17.9, -40.0), (18.09375, -40.0)]


def align_hold_jump(name, seed, obs_mode="file"):
    residuals = [(r, {"phase": phase}) for r, phase in JUMP_PATHS]
    case, arms = hold_case(name, seed, "loop delay jumps re-acquire the delay and the phase",
                           residuals, None, obs_mode)
    case.configure(cap=base_config(4), align_cfg=hold_config())
    steps = HoldSteps(case)
    for index, (residual, _) in enumerate(JUMP_PATHS):
        if index:
            case.path_switch(index)
        case.arm(arms[index])
        steps.align()
        check_delay(case, NOMINAL + residual)
    case.end()

    # a step of exactly one sample keeps both holds, one 1/64 more is a jump
    edge = steps.find(difference=64)
    assert edge and not edge[0]["jump"] and edge[0]["norm"] == edge[0]["kept"]
    assert edge[0]["fresh_norm"] != edge[0]["kept"]
    beyond = steps.find(difference=-65)
    assert beyond and beyond[0]["jump"] and beyond[0]["after"] == beyond[0]["refined"]
    assert beyond[0]["norm"] != beyond[0]["kept"]
    jumps = steps.find(jump=True)
    assert any(s["difference"] > 128 for s in jumps) and any(s["difference"] < -128 for s in jumps)
    for step in jumps:
        assert step["norm"] == step["fresh_norm"] and step["norm"] != step["kept"]
    assert any(s["held"] and not s["jump"] and s["after"] != s["refined"] for s in steps.steps)
    return case


# (shift applied before the capture or None, residual delay, passes). In the
# model D is +23 and +11 at shift 1, +37 and +32 at shift 3, -40 twice at 11.
SHIFT_PATHS = [
    (1, -100.25, 1),
    (None, -99.890625, 2),
    (3, -99.5, 1),
    (None, -98.921875, 2),
    (11, -99.0, 1),
    (None, -99.625, 2),
]


def align_hold_shift(name, seed, obs_mode="file"):
    residuals = [(r, {}) for _, r, _ in SHIFT_PATHS]
    passes = [count for _, _, count in SHIFT_PATHS]
    case, arms = hold_case(name, seed, "delay hold at shifts 1, 3 and 11", residuals, passes,
                           obs_mode)
    case.configure(cap=base_config(4))
    steps = HoldSteps(case)
    for index, (shift, _, count) in enumerate(SHIFT_PATHS):
        if index:
            case.path_switch(index)
        if shift is not None:
            case.configure(align_cfg=hold_config(shift))
            case.read(SHIFT_ACTIVE, shift)
        case.arm(arms[index])
        for _ in range(count):
            steps.align()
    case.end()

    # every bit of the field must change some step when it is flipped
    held = [s for s in steps.steps if s["held"]]
    for bit in range(4):
        assert any(align.held_delay(s["before"], s["refined"], s["shift"] ^ (1 << bit))[0]
                   != s["after"] for s in held), "bit %d of the shift is not checked" % bit
    assert not steps.find(jump=True)
    return case


# (residual delay, path settings, pass budgets) of every capture
RELEASE_PATHS = [
    (-30.5, {}, 1),
    (-30.1875, {}, 1),
    (-30.1875, {"dead": 1}, 1),
    (-29.875, {}, 1),
    (-29.5625, {}, 3),
    (-29.875, {}, 3),
    (-29.5625, {}, 2),
    (-31.0, {"phase": 40.0}, 1),
    (-30.6875, {"phase": 80.0}, 1),
    (-29.40625, {}, 1),
    (-29.796875, {"phase": 40.0}, 1),
    (-26.5, {"phase": 80.0}, 1),
    (5.0, {}, 1),
]


def align_hold_release(name, seed, obs_mode="file"):
    residuals = [(r, extra) for r, extra, _ in RELEASE_PATHS]
    passes = [count for _, _, count in RELEASE_PATHS]
    case, arms = hold_case(name, seed, "failures, a stop, a bad length, applies and a reset "
                           "release the delay hold", residuals, passes, obs_mode)
    case.configure(cap=base_config(4), align_cfg=hold_config())
    steps = HoldSteps(case)
    released = []

    def capture(index):
        if index:
            case.path_switch(index)
        case.arm(arms[index])

    for index in (0, 1):
        capture(index)
        steps.align()

    case.comment("a dead observation fails and releases the hold, DELAY is kept")
    capture(2)
    result = steps.align()
    assert result.reason == align.ALIGN_QUALITY
    capture(3)
    steps.align()
    released.append(steps.steps[-1])

    case.comment("a stopped pass releases the hold")
    capture(4)
    steps.align()
    case.align_stop(500)
    steps.align()
    released.append(steps.steps[-1])

    case.comment("a length refused at once releases the hold")
    capture(5)
    steps.align()
    result = steps.align(length=1020)
    assert result.reason == align.ALIGN_QUALITY
    steps.align()
    released.append(steps.steps[-1])

    case.comment("an apply without a change releases the hold")
    capture(6)
    steps.align()
    case.configure()
    case.read_holds()
    steps.align()
    released.append(steps.steps[-1])

    case.comment("an apply while a correlation runs releases both holds at its end")
    capture(7)

    def apply_during():
        case.wait(500)
        case.configure()
        case.read(ALIGN_STATUS, 0x1, 0x1)

    # The pass jumps, so its update is the same whether it read the holds
    # before or after the apply. The pass after it must acquire afresh.
    steps.align(during=apply_during)
    applied = steps.steps[-1]
    assert not (case.unit.hold or case.unit.delay_hold)
    case.read_holds()
    capture(8)
    steps.align()
    released.append(steps.steps[-1])

    case.comment("shift 0 takes every d_r, a jump still releases the phase hold")
    case.configure(align_cfg=hold_config(0))
    case.read(SHIFT_ACTIVE, 0)
    for index in (9, 10, 11):
        capture(index)
        steps.align()
    zero = steps.steps[-3:]

    case.comment("reset clears DELAY and both holds")
    case.at(case.now + 200)
    case.reset(4)
    case.read_holds()
    case.configure(cap=base_config(4), align_cfg=hold_config())
    capture(12)
    steps.align()
    case.end()

    # every release must show, so d_a under a kept hold would read differently
    for step in released:
        assert not step["held"] and step["if_held"] != step["refined"]
        assert step["after"] == step["refined"]
    assert all(s["after"] == s["refined"] for s in zero)
    assert zero[1]["difference"] != 0 and not zero[1]["jump"]
    assert zero[1]["norm"] == zero[1]["kept"] != zero[1]["fresh_norm"]
    assert zero[2]["jump"] and zero[2]["norm"] != zero[2]["kept"]
    assert applied["held"] and applied["jump"] and applied["after"] == applied["refined"]
    assert applied["norm"] == applied["fresh_norm"] != applied["kept"]
    assert released[-1]["norm"] == released[-1]["fresh_norm"] != applied["norm"]
    assert steps.steps[-1]["before"] == 0 and not steps.steps[-1]["held"]
    return case


SWEEP = [
    [-256.0, -255.5, -200.25],
    [-131.875, -64.5, -0.015625],
    [0.0, 0.5, 1.25],
    [37.71875, 99.0, 187.40625],
    [240.5, 255.25, 256.0],
]

CASES = {
    "align_lag_edges": Entry(lag_case([-256.0, 256.0], length_k=8, window=4096), 2201,
                             "integer lags at both ends of the range"),
    "align_lag_257": Entry(lag_case([-257.0, 257.0], expect_ok=False), 2202,
                           "lags of 257 fail at the edge"),
    "align_tone": Entry(align_tone, 2203, "tone fails"),
    "align_dead": Entry(align_dead, 2204, "dead observation fails"),
    "align_curvature": Entry(align_curvature, 2216, "curvature limit fails"),
    "align_pa_noise": Entry(align_pa_noise, 2205, "PA, gain, phase and noise"),
    "align_hold": Entry(align_hold, 2206, "phase hold"),
    "align_apb_meet": Entry(align_apb_meet, 2207, "APB reads meet the alignment"),
    "align_stale_1k": Entry(align_stale(1), 2208, "no stale read at L = 1K"),
    "align_stale_16k": Entry(align_stale(16), 2209, "no stale read at L = 16K"),
    "align_bad_length": Entry(align_bad_length, 2210, "bad lengths"),
    "align_stop": Entry(align_stop, 2211, "stopped pass"),
    "align_start_busy": Entry(align_start_busy, 2217, "manual start while a pass runs"),
    "align_pa": Entry(align_pa, 2212, "PA models without noise"),
    "align_pa_path": Entry(variant(align_pa, "path"), 2213,
                           "PA models in the testbench observation path"),
    "align_hold_path": Entry(variant(align_hold, "path"), 2214,
                             "phase hold through the testbench observation path"),
    "align_lag_edges_path": Entry(variant(lag_case([-256.0, 256.0], length_k=8, window=4096),
                                          "path"), 2215,
                                  "lags -256 and +256 through the testbench observation path"),
    "align_hold_track": Entry(align_hold_track, 2230, "delay hold follows small moves"),
    "align_hold_jump": Entry(align_hold_jump, 2231, "loop delay jumps re-acquire"),
    "align_hold_release": Entry(align_hold_release, 2232, "delay hold releases and shift 0"),
    "align_hold_shift": Entry(align_hold_shift, 2234, "delay hold at shifts 1, 3 and 11"),
    "align_hold_track_path": Entry(variant(align_hold_track, "path"), 2233,
                                   "delay hold through the testbench observation path"),
}
for _index, _delays in enumerate(SWEEP):
    CASES["align_sweep_%d" % _index] = Entry(lag_case(_delays), 2220 + _index,
                                             "fractional delays %s" % (_delays,))
