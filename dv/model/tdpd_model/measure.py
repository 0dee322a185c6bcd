# =============================================================================
# measure.py : error, PAPR and spectrum measurements
# =============================================================================

from dataclasses import dataclass

import numpy as np


def db(value):
    return 10 * np.log10(value)


def error_dbc(actual, reference):
    """Error power of actual against reference, relative to the reference power."""
    actual = np.asarray(actual).ravel()
    reference = np.asarray(reference).ravel()
    return db(np.sum(np.abs(actual - reference) ** 2) / np.sum(np.abs(reference) ** 2))


def rms_dbfs(signal, full_scale=32768):
    return db(np.mean(np.abs(np.asarray(signal) / full_scale) ** 2))


def papr_db(signal, probability=1e-4):
    power = np.abs(np.asarray(signal).ravel()) ** 2
    return db(np.quantile(power, 1 - probability) / np.mean(power))


def welch(signal, segment=4096, sample_rate=1474.56e6):
    """Averaged periodogram with a Hann window and half overlap, two-sided and centred."""
    signal = np.asarray(signal).ravel()
    window = np.hanning(segment)
    step = segment // 2
    starts = range(0, signal.size - segment + 1, step)
    psd = np.zeros(segment)
    for start in starts:
        psd += np.abs(np.fft.fft(signal[start:start + segment] * window)) ** 2
    psd /= len(starts) * np.sum(window ** 2) * sample_rate
    freq = np.fft.fftshift(np.fft.fftfreq(segment, 1 / sample_rate))
    return freq, np.fft.fftshift(psd)


# -----------------------------------------------------------------------------
# CCDF, PAPR and EVM of the CFR cases
# -----------------------------------------------------------------------------
PAPR_PROBABILITY = 1e-4
# two-sided 95 % point of the normal approximation to the binomial count
CONFIDENCE_Z = 1.96


@dataclass
class Papr:
    db: float
    low_db: float
    high_db: float
    samples: int
    above: int


def ccdf(signal, levels_db):
    """Fraction of samples whose power exceeds each level, in dB above the mean power."""
    power = np.abs(np.asarray(signal).ravel()) ** 2
    ratio = np.sort(power / np.mean(power))
    thresholds = 10 ** (np.asarray(levels_db, float) / 10)
    above = ratio.size - np.searchsorted(ratio, thresholds, side="right")
    return above / ratio.size


def papr(signal, probability=PAPR_PROBABILITY):
    """PAPR at a CCDF probability, with a 95 % interval from the order statistics.

    The figure is the smallest level, in dB above the mean power, that no more
    than k = floor(q N) of the N samples exceed, that is the power of the
    sample of rank k + 1 from the top. The interval takes the ranks 1.96
    standard deviations of the count either side. Samples over a level come
    in runs at this oversampling, so the binomial variance is scaled by the
    mean run length, weighted by run size.
    """
    power = np.abs(np.asarray(signal).ravel()) ** 2
    count = power.size
    mean = np.mean(power)
    rank = int(np.floor(probability * count))
    if rank < 1 or mean == 0:
        raise ValueError("too few samples or zero power for the CCDF point")
    ordered = np.sort(power)[::-1]

    # run lengths of the samples above the level
    above = np.flatnonzero(power > ordered[rank])
    starts = np.flatnonzero(np.diff(above, prepend=-2) != 1)
    sizes = np.diff(np.append(starts, above.size))
    cluster = float(np.sum(sizes ** 2) / np.sum(sizes)) if sizes.size else 1.0
    spread = int(np.ceil(CONFIDENCE_Z * np.sqrt(rank * (1 - probability) * cluster)))

    def level(index):
        return float(db(ordered[min(index, count - 1)] / mean))

    return Papr(db=level(rank), low_db=level(rank + spread), high_db=level(max(rank - spread, 0)),
                samples=count, above=rank)


@dataclass
class Evm:
    percent: float
    gain: complex


def evm(output, reference):
    """RMS error of output against the reference scaled by its best complex gain.

    The gain g minimizes the sum of |y - g x|^2, and the error power is taken
    relative to the power of g x.
    """
    y = np.asarray(output, complex).ravel()
    x = np.asarray(reference, complex).ravel()
    gain = np.vdot(x, y) / np.vdot(x, x)
    error = np.sum(np.abs(y - gain * x) ** 2)
    return Evm(percent=float(100 * np.sqrt(error / np.sum(np.abs(gain * x) ** 2))), gain=complex(gain))
