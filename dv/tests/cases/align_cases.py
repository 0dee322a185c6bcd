# =============================================================================
# align_cases.py : alignment unit at the top level
# =============================================================================

from tdpd_model import align, obs
from tdpd_model.align import AlignConfig
from tdpd_model.obscase import settings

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
    "align_pa": Entry(align_pa, 2212, "PA models without noise"),
    "align_pa_path": Entry(variant(align_pa, "path"), 2213,
                           "PA models in the testbench observation path"),
    "align_hold_path": Entry(variant(align_hold, "path"), 2214,
                             "phase hold through the testbench observation path"),
    "align_lag_edges_path": Entry(variant(lag_case([-256.0, 256.0], length_k=8, window=4096),
                                          "path"), 2215,
                                  "lags -256 and +256 through the testbench observation path"),
}
for _index, _delays in enumerate(SWEEP):
    CASES["align_sweep_%d" % _index] = Entry(lag_case(_delays), 2220 + _index,
                                             "fractional delays %s" % (_delays,))
