# =============================================================================
# stimulus.py : transmit streams with gaps
# =============================================================================

import numpy as np

from . import ofdm
from .stream import LANES


def gap_pattern(rng, lines, gap_probability=0.002, longest=40, lead_in=0):
    """Valid flags with random gaps; each line starts a gap with the given probability."""
    valid = np.ones(lines, bool)
    valid[:lead_in] = False
    starts = np.flatnonzero(rng.random(lines) < gap_probability)
    for start in starts:
        valid[start:start + int(rng.integers(1, longest + 1))] = False
    return valid


def with_garbage(rng, valid, data):
    """Random data on lines without tvalid; the block must take them as zeros."""
    garbage = ofdm.uniform(data.size, rng).reshape(data.shape)
    return np.where(np.asarray(valid)[:, None], data, garbage)


def mixed(rng, lines):
    """Samples that cover the table and the sample range, in segments of different kinds."""
    samples = lines * LANES
    out = np.zeros(samples, complex)
    position = 0
    kinds = ["ofdm", "uniform", "corners", "small", "tone", "ofdm_hot"]
    while position < samples:
        length = min(int(rng.integers(2000, 12000)), samples - position)
        kind = kinds[int(rng.integers(len(kinds)))]
        if kind == "ofdm":
            segment = ofdm.to_fixed(ofdm.nr_ofdm(length, rng), float(rng.uniform(-20, -9)))
        elif kind == "ofdm_hot":
            segment = ofdm.to_fixed(ofdm.nr_ofdm(length, rng), float(rng.uniform(-6, -2)))
        elif kind == "uniform":
            segment = ofdm.uniform(length, rng, bits=int(rng.integers(2, 17)))
        elif kind == "corners":
            segment = ofdm.corners(length, rng)
        elif kind == "small":
            segment = ofdm.uniform(length, rng, bits=int(rng.integers(1, 6)))
        else:
            frequency = float(rng.uniform(-700e6, 700e6))
            segment = ofdm.tone(length, frequency, amplitude=float(rng.uniform(0.01, 1.0)))
        out[position:position + length] = segment
        position += length
    return out.reshape(lines, LANES)


def ofdm_lines(rng, lines, rms_dbfs=-12.0, carriers=((0.0, 3276, "64qam"),)):
    return ofdm.to_fixed(ofdm.nr_ofdm(lines * LANES, rng, carriers=carriers), rms_dbfs).reshape(lines, LANES)


FOUR_CARRIERS = ((-150e6, 3276, "64qam"), (-50e6, 3276, "qpsk"),
                 (50e6, 3276, "64qam"), (150e6, 3276, "qpsk"))
