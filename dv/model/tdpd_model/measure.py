# =============================================================================
# measure.py : error, PAPR and spectrum measurements
# =============================================================================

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


def band_power(freq, psd, low, high):
    band = (freq >= low) & (freq < high)
    return np.sum(psd[band])
