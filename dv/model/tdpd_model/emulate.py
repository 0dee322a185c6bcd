# =============================================================================
# emulate.py : synthetic dumps for checking the post-checks
# =============================================================================

import numpy as np

from . import actuator, transmit
from .cfr import cfr_front
from .stream import LANES, stream_lines


def synthetic_dump(valid, data, regimes, switches):
    """Output lines of an ideal block whose switches fall at the given (beat, line) pairs."""
    valid = np.asarray(valid, bool)
    x = transmit.gap_zeroed(valid, data).ravel()
    lines = len(valid)
    cfr_owner = np.zeros(lines, np.int64)
    act_owner = np.zeros(lines, np.int64)
    for index, (beat, line) in enumerate(switches):
        cfr_owner[beat:] = index + 1
        act_owner[line:] = index + 1
    fronts = [cfr_front(x, valid, r.cfr).u.reshape(-1, LANES) for r in regimes]
    u = np.zeros((lines, LANES), complex)
    for index in range(len(regimes)):
        u[cfr_owner == index] = fronts[index][cfr_owner == index]
    out = np.zeros((lines, LANES), complex)
    flat = u.ravel()
    for index, regime in enumerate(regimes):
        result = actuator.actuate(flat.real, flat.imag, regime.coef, regime.act)
        y = actuator.apply_gain(result.samples, regime.gain).reshape(-1, LANES)
        mine = act_owner == index
        out[mine] = y[mine]
    out[~valid] = 0
    return out


def write_dump(path, valid, out):
    with open(path, "w") as handle:
        handle.write("\n".join(stream_lines(valid, out)) + "\n")
