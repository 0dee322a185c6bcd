# =============================================================================
# transmit.py : transmit path from input beats to output beats
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from . import actuator
from .cfr import CfrConfig, cfr_front
from .stream import LANES

LATENCY = 94


@dataclass(frozen=True)
class Regime:
    """One coefficient set with the modes that apply to it."""
    coef: np.ndarray = field(default_factory=actuator.identity_set)
    act: actuator.ActConfig = actuator.ActConfig()
    cfr: CfrConfig = CfrConfig()
    gain: int = actuator.UNITY_GAIN


@dataclass
class PathResult:
    valid: np.ndarray
    data: np.ndarray
    actuator_in: np.ndarray
    actuator_out: np.ndarray
    saturated: np.ndarray
    clipped: np.ndarray
    over: tuple


def gap_zeroed(valid, data):
    valid = np.asarray(valid, bool)
    data = np.asarray(data, np.complex128)
    return np.where(valid[:, None], data, 0)


def run(valid, data, regime):
    """Output beats aligned with input beats: line i is sampled LATENCY cycles after input line i."""
    valid = np.asarray(valid, bool)
    x = gap_zeroed(valid, data).ravel()
    front = cfr_front(x, valid, regime.cfr)
    u = front.u
    result = actuator.actuate(u.real, u.imag, regime.coef, regime.act)
    y = actuator.apply_gain(result.samples, regime.gain)
    y = np.where(np.repeat(valid, LANES), y, 0)
    return PathResult(valid=valid.copy(),
                      data=y.reshape(-1, LANES),
                      actuator_in=u.reshape(-1, LANES),
                      actuator_out=result.samples.reshape(-1, LANES),
                      saturated=result.saturated.reshape(-1, LANES),
                      clipped=front.clipped,
                      over=front.over)


def saturation_count(result, valid_only=True):
    flags = result.saturated
    if valid_only:
        flags = flags & result.valid[:, None]
    return int(flags.sum())
