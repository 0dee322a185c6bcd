# =============================================================================
# capture_cases.py : capture unit at the top level
# =============================================================================

from tdpd_model import obs
from tdpd_model.obscase import (ALIGN_STATUS, BUFFER_BASE, CAP_CONTROL, CAP_STATUS, CAP_STOP,
                                ObsCase, settings)

from .common import Entry

# Coarse loop delay of the cases: u to the block output is 88 samples, and
# the observation path adds NOMINAL, so the residual lag is delay - NOMINAL.
NOMINAL = 300
LOOP_DELAY = 88 + NOMINAL
POWER_LOW = 1 << 20
QUIET = 600
ARM_AHEAD = 300
MARGIN = 400


def base_config(length_k, **changes):
    values = dict(length_k=length_k, window_log2=2, power_low=POWER_LOW, loop_delay=LOOP_DELAY)
    values.update(changes)
    return obs.CaptureConfig(**values)


def segment_lines(length):
    return obs.CFR_DELAY + length // 4 + (LOOP_DELAY + 600) // 4 + 64


def plan(case, paths, length, align_after=True, rms_dbfs=-15.0, kinds=None, window=4096,
         passes=None, extra=0):
    """Signal segments, one per path, spaced so that each capture and its
    alignment passes end before the next arm, with `extra` lines more for
    reads. Returns the arm line of every segment."""
    start = QUIET
    arms = []
    lines = segment_lines(length)
    for index, path in enumerate(paths):
        kind = kinds[index] if kinds else {}
        case.signal(start, lines, path, rms_dbfs=rms_dbfs, **kind)
        arms.append(start - ARM_AHEAD)
        spacing = lines + MARGIN + QUIET
        if align_after:
            count = passes[index] if passes else 1
            spacing += count * case.align_budget(length, window) + 2000
        else:
            spacing += 2000
        start += spacing + extra
    return arms, start


def new_case(name, seed, description, obs_mode="file"):
    case = ObsCase(name, seed, description, obs_mode=obs_mode)
    case.read(0x00000, 0x54445044)
    return case


def check_delay(case, applied, tolerance=3.0 / 64):
    case.check_delay(applied - NOMINAL, tolerance)


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def capture_1k(name, seed, obs_mode="file"):
    case = new_case(name, seed, "1K capture, every sample of the three buffers read back", obs_mode)
    arms, total = plan(case, [settings(NOMINAL)], 1024, align_after=False)
    case.build_streams(total)
    case.start_streams()
    case.configure(cap=base_config(1))
    case.arm(arms[0], busy_reads=True)
    case.read_buffers(range(1024))
    case.end()
    return case


def capture_16k(name, seed, obs_mode="file"):
    case = new_case(name, seed, "16K capture, every sample of the three buffers read back",
                    obs_mode)
    arms, total = plan(case, [settings(NOMINAL + 17.0)], 16384, align_after=False)
    case.build_streams(total)
    case.start_streams()
    case.configure(cap=base_config(16))
    case.arm(arms[0], busy_reads=True)
    case.read_buffers(range(16384))
    case.end()
    return case


def capture_gap(name, seed, obs_mode="file"):
    case = new_case(name, seed, "gaps before u(0) pass, gaps inside the block abort", obs_mode)
    arms, total = plan(case, [settings(NOMINAL), settings(NOMINAL), settings(NOMINAL)], 2048,
                       align_after=False)
    first, second, third = case.segments
    case.gap(first.start + 20, 5)
    case.gap(second.start + obs.CFR_DELAY + 300, 3)
    case.gap(third.start + obs.CFR_DELAY + 2048 // 4 - 1, 1)
    case.build_streams(total)
    case.start_streams()
    case.configure(cap=base_config(2))
    case.arm(arms[0])
    case.read_buffers(range(0, 2048, 61))
    case.arm(arms[1])
    case.arm(arms[2])
    case.end()
    return case


def capture_obs_miss(name, seed, obs_mode="file"):
    case = new_case(name, seed, "missing observation beats inside and outside the written range",
                    obs_mode)
    arms, total = plan(case, [settings(NOMINAL)] * 3, 2048, align_after=False)
    first, second, third = case.segments
    obs_first = first.start + obs.CFR_DELAY + (LOOP_DELAY - obs.CAP_LEAD_IN) // 4
    # one beat before the written range, then one inside, then the last one
    case.obs_gap(obs_first - 2, 1)
    obs_second = second.start + obs.CFR_DELAY + (LOOP_DELAY - obs.CAP_LEAD_IN) // 4
    case.obs_gap(obs_second + 100, 2)
    obs_third = third.start + obs.CFR_DELAY + (LOOP_DELAY - obs.CAP_LEAD_IN) // 4
    case.obs_gap(obs_third + 2048 // 4 - 1, 1)
    case.build_streams(total)
    case.start_streams()
    case.configure(cap=base_config(2))
    case.arm(arms[0])
    case.read_buffers(range(0, 2048, 97))
    case.arm(arms[1])
    case.arm(arms[2])
    case.end()
    return case


def capture_timeout(name, seed, obs_mode="file"):
    case = new_case(name, seed, "trigger timeout on silence and on a signal below the power window",
                    obs_mode)
    arms, total = plan(case, [settings(NOMINAL), settings(NOMINAL)], 1024, align_after=False,
                       rms_dbfs=-45.0)
    case.build_streams(total + 4000)
    case.start_streams()
    case.configure(cap=base_config(1, timeout=3000))
    case.comment("silence")
    case.arm(arms[0] - 100)
    case.comment("signal below the lower bound")
    case.arm(arms[1])
    case.end()
    return case


def capture_overrange(name, seed, obs_mode="file"):
    case = new_case(name, seed, "overranged observation counted at two thresholds", obs_mode)
    hot = settings(NOMINAL, gain=3.0)
    arms, total = plan(case, [hot, hot], 4096, align_after=False, rms_dbfs=-12.0)
    case.build_streams(total)
    case.start_streams()
    case.configure(cap=base_config(4))
    result = case.arm(arms[0])
    assert result.overrange > 0
    case.read_buffers(range(0, 4096, 31), keys=("obs",))
    case.configure(cap=base_config(4, overrange=32764))
    result = case.arm(arms[1])
    assert result.overrange > 0
    case.end()
    return case


def capture_dead(name, seed, obs_mode="file"):
    case = new_case(name, seed, "dead observation path, zeros and then tvalid low", obs_mode)
    arms, total = plan(case, [settings(NOMINAL, dead=1), settings(NOMINAL, dead=2)], 1024,
                       align_after=False)
    case.build_streams(total)
    case.start_streams()
    case.configure(cap=base_config(1, overrange=0))
    result = case.arm(arms[0])
    assert result.reason == obs.CAP_OK and result.overrange == 1024
    case.read_buffers(range(0, 1024, 13), keys=("obs",))
    result = case.arm(arms[1])
    assert result.reason == obs.CAP_OBS_MISS
    case.end()
    return case


def capture_stop(name, seed, obs_mode="file"):
    case = new_case(name, seed, "stop while waiting for the trigger, stop to an idle unit",
                    obs_mode)
    arms, total = plan(case, [settings(NOMINAL), settings(NOMINAL)], 1024, align_after=False)
    case.build_streams(total)
    case.start_streams()
    case.configure(cap=base_config(1))
    case.write(CAP_CONTROL, CAP_STOP)
    case.read(CAP_STATUS, 0, 0x177)
    case.arm(arms[0], stop_after=20)
    case.arm(arms[1])
    case.read_buffers(range(0, 1024, 7))
    case.end()
    return case


def capture_window(name, seed, obs_mode="file"):
    case = new_case(name, seed, "power window of 1024 samples, outcome only", obs_mode)
    arms, total = plan(case, [settings(NOMINAL)], 4096, align_after=False)
    case.build_streams(total)
    case.start_streams()
    case.configure(cap=base_config(2, window_log2=10))
    result = case.arm(arms[0], exact=False)
    assert result.reason == obs.CAP_OK
    case.end()
    return case


def capture_reset(name, seed, obs_mode="file"):
    case = new_case(name, seed, "reset in mid-capture, access in the first cycle after reset",
                    obs_mode)
    arms, total = plan(case, [settings(NOMINAL), settings(NOMINAL - 5.5)], 4096)
    first = case.segments[0]
    case.build_streams(total)
    case.start_streams()
    case.configure(cap=base_config(4))
    case.at(arms[0])
    case.write(CAP_CONTROL, 1)
    case.at(first.start + obs.CFR_DELAY + 200)
    case.read(CAP_STATUS, 0x3, 0x3)
    case.reset(4)
    case.comment("first cycle after reset")
    case.read(CAP_STATUS, 0)
    for key in ("u", "y", "obs"):
        case.read(BUFFER_BASE[key], 0, 0)
    case.read(ALIGN_STATUS, 0, 0)
    case.configure(cap=base_config(4))
    case.arm(arms[1])
    case.read_buffers(range(0, 4096, 41))
    case.align()
    check_delay(case, NOMINAL - 5.5)
    case.end()
    return case


def variant(builder, obs_mode):
    return lambda name, seed: builder(name, seed, obs_mode=obs_mode)


CASES = {
    "capture_1k": Entry(capture_1k, 2101, "1K capture read back in full"),
    "capture_16k": Entry(capture_16k, 2102, "16K capture read back in full"),
    "capture_gap": Entry(capture_gap, 2103, "transmit gaps before and inside the block"),
    "capture_obs_miss": Entry(capture_obs_miss, 2104, "missing observation beats"),
    "capture_timeout": Entry(capture_timeout, 2105, "trigger timeout"),
    "capture_overrange": Entry(capture_overrange, 2106, "overrange count"),
    "capture_dead": Entry(capture_dead, 2107, "dead observation path"),
    "capture_stop": Entry(capture_stop, 2108, "stop in the trigger wait"),
    "capture_reset": Entry(capture_reset, 2109, "reset in mid-capture"),
    "capture_window": Entry(capture_window, 2110, "long power window"),
    "capture_1k_path": Entry(variant(capture_1k, "path"), 2111,
                             "1K capture through the testbench observation path"),
    "capture_dead_path": Entry(variant(capture_dead, "path"), 2112,
                               "dead observation path in the testbench"),
}
