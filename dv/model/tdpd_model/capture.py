# =============================================================================
# capture.py : capture unit at every observation decimation
# =============================================================================

import numpy as np

from . import obs
from .obs import CAP_GAP, CAP_OBS_MISS, CAP_OK, CAP_STOPPED, CAP_TIMEOUT, CFR_DELAY, TX_LATENCY
from .stream import LANES

DECIMATION_MAX = 3
OBS_EXTRA = 4
FIRST_BEAT_EDGE = 7
DONE_AFTER_TRIGGER = 95
DONE_AFTER_LAST_BEAT = 4
MODE_FROZEN = 0


def firmware_arm_taken(busy, running, mode):
    """Outcome of a firmware write of one to CAP_CONTROL.ARM.

    While adaptation runs the supervisor owns the unit in every mode, so the
    write is refused then, as it is on a busy unit or outside frozen mode.
    """
    return not busy and not running and mode == MODE_FROZEN


def rate(decimation):
    return 1 << decimation


def sample_count(length, decimation):
    """J, the observation samples that a complete capture writes."""
    if decimation == 0:
        return length
    return length // rate(decimation) + OBS_EXTRA


def first_beat_edge(trigger_edge, loop_delay):
    """k_0, the edge of the beat that holds s_0."""
    return trigger_edge + FIRST_BEAT_EDGE + loop_delay // LANES


def obs_first(first_edge, trigger_edge, loop_delay):
    """n_0 for the first beat accepted at first_edge."""
    k0 = first_beat_edge(trigger_edge, loop_delay)
    return LANES * (first_edge - k0) - loop_delay % LANES


def observation_energy(samples):
    """E_obs, the exact sum of I^2 + Q^2 over the written samples."""
    s = np.asarray(samples)
    re = s.real.astype(np.int64)
    im = s.imag.astype(np.int64)
    return int(np.dot(re, re)) + int(np.dot(im, im))


def adc_beats(samples, decimation, phase, edges):
    """Valid flags and beats of s_axis_obs for an ADC at 1474.56/R Msps.

    samples holds full-rate observation sample s at index s, as the groups
    of a full-rate observation flattened. The ADC gives a beat at every edge
    k with k mod R = phase, and the beat holds samples 4k + lR for lanes
    l = 0..3. Samples past the end of samples read zero.
    """
    step = rate(decimation)
    if not 0 <= phase < step:
        raise ValueError("observation phase %d is outside 0 to R - 1" % phase)
    samples = np.asarray(samples).ravel()
    k = np.arange(edges)
    valid = (k % step) == phase
    index = LANES * k[:, None] + step * np.arange(LANES)[None, :]
    padded = np.concatenate([samples, np.zeros(max(0, index.max() + 1 - samples.size), complex)])
    beats = np.where(valid[:, None], padded[index], 0)
    return valid, beats


# -----------------------------------------------------------------------------
# Aborts
# -----------------------------------------------------------------------------
def transmit_gap(streams, trigger_edge, words):
    """Edge and reason of the first u or y group to be written that is not valid."""
    events = []
    for first, group in ((trigger_edge + CFR_DELAY, streams.u_group),
                         (trigger_edge + TX_LATENCY, streams.y_group)):
        for w in range(words):
            if not group(first + w)[0]:
                events.append((first + w, CAP_GAP))
                break
    return events


def beat_events(streams, trigger_edge, cfg):
    """First beat edge k_1 and the first beat rule that breaks, at R > 1.

    The first valid beat of the window k_0 - R + 1 to k_0 is taken as k_1, so
    a second beat in that window breaks the rule of the due edges.
    """
    step = rate(cfg.decimation)
    words = cfg.length // LANES
    k0 = first_beat_edge(trigger_edge, cfg.loop_delay)
    window = [k for k in range(k0 - step + 1, k0 + 1) if streams.obs_group(k)[0]]
    if not window:
        return None, [(k0, CAP_OBS_MISS)]
    k1 = window[0]
    for k in range(k1 + 1, k1 + words + 1):
        due = (k - k1) % step == 0
        if streams.obs_group(k)[0] != due:
            return k1, [(k, CAP_OBS_MISS)]
    return k1, []


# -----------------------------------------------------------------------------
# Capture
# -----------------------------------------------------------------------------
def capture(streams, arm_edge, cfg, stop_edge=None):
    """Capture as the unit does after an arm taken at arm_edge, at every R.

    At r = 0 this is obs.capture(). At R > 1 the observation buffer holds
    the J = L / R + 4 ADC samples of the first beat and the due beats, ADC
    sample j at index j, and obs_first gives n_0.
    """
    decimation = cfg.decimation
    if not 0 <= decimation <= DECIMATION_MAX:
        raise ValueError("decimation r = %d is outside 0 to 3" % decimation)
    if decimation == 0:
        return obs.capture(streams, arm_edge, cfg, stop_edge)

    e, power = obs.trigger(streams, arm_edge, cfg)
    if e is None:
        return obs.CaptureResult(CAP_TIMEOUT, 0, 0, power, False,
                                 end_edge=arm_edge + cfg.timeout, decimation=decimation)
    length = cfg.length
    words = length // LANES
    step = rate(decimation)

    # earliest edge that samples an abort, smallest code on a tie
    events = transmit_gap(streams, e, words)
    k1, missed = beat_events(streams, e, cfg)
    events += missed
    if stop_edge is not None and stop_edge > arm_edge:
        events.append((stop_edge, CAP_STOPPED))
    if events:
        edge, reason = min(events)
        return obs.CaptureResult(reason, 0, 0, power, True, trigger_edge=e, end_edge=edge,
                                 decimation=decimation)

    u = np.concatenate([streams.u_group(e + CFR_DELAY + w)[1] for w in range(words)])
    y = np.concatenate([streams.y_group(e + TX_LATENCY + w)[1] for w in range(words)])
    samples = np.concatenate([streams.obs_group(k1 + t * step)[1]
                              for t in range(words // step + 1)])
    done = max(e + DONE_AFTER_TRIGGER + words, k1 + words + DONE_AFTER_LAST_BEAT) + 1
    return obs.CaptureResult(CAP_OK, length, obs.overrange_count(samples, cfg.overrange), power,
                             True, trigger_edge=e, end_edge=done, u=u, y=y, obs=samples,
                             energy=observation_energy(samples),
                             obs_first=obs_first(k1, e, cfg.loop_delay),
                             decimation=decimation, first_edge=k1)
