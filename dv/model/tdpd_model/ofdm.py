# =============================================================================
# ofdm.py : NR-like OFDM, tone and zero stimulus
# =============================================================================

import numpy as np

SAMPLE_RATE = 1474.56e6
FULL_SCALE = 32768


def qam(rng, count, bits_per_symbol):
    side = 1 << (bits_per_symbol // 2)
    levels = 2 * np.arange(side) - (side - 1)
    points = (rng.choice(levels, count) + 1j * rng.choice(levels, count)).astype(complex)
    return points / np.sqrt(np.mean(np.abs(levels) ** 2) * 2)


MODULATION_BITS = {"qpsk": 2, "16qam": 4, "64qam": 6, "256qam": 8}


def nr_ofdm(samples, rng, carriers=((0.0, 3276, "64qam"),), scs=30e3,
            window=256, sample_rate=SAMPLE_RATE):
    """Float complex OFDM of unit mean power.

    carriers holds (centre offset in Hz, subcarrier count, modulation). The
    cyclic prefix is the NR normal one scaled to the FFT size, and symbols
    are shaped by raised-cosine edges of `window` samples that overlap.
    """
    size = int(round(sample_rate / scs))
    prefix = size * 144 // 2048
    period = size + prefix
    symbols = samples // period + 2
    ramp = 0.5 * (1 - np.cos(np.pi * (np.arange(window) + 0.5) / window))
    out = np.zeros(symbols * period + size + prefix + window, complex)
    for index in range(symbols):
        spectrum = np.zeros(size, complex)
        for offset, count, modulation in carriers:
            centre = int(round(offset / scs))
            bins = centre + np.arange(count) - count // 2
            spectrum[bins % size] = qam(rng, count, MODULATION_BITS[modulation])
        body = np.fft.ifft(spectrum) * np.sqrt(size)
        start = -(prefix + window // 2)
        extended = body[np.arange(start, size + window // 2) % size].copy()
        extended[:window] *= ramp
        extended[-window:] *= ramp[::-1]
        place = index * period
        out[place:place + extended.size] += extended
    skip = period // 2
    signal = out[skip:skip + samples]
    return signal / np.sqrt(np.mean(np.abs(signal) ** 2))


def to_fixed(signal, rms_dbfs):
    """Scale a unit-power float signal to an RMS in dBFS (0 dBFS is |x| = 1) and quantize."""
    scale = 10 ** (rms_dbfs / 20) * FULL_SCALE
    re = np.clip(np.round(signal.real * scale), -FULL_SCALE, FULL_SCALE - 1)
    im = np.clip(np.round(signal.imag * scale), -FULL_SCALE, FULL_SCALE - 1)
    return re + 1j * im


def tone(samples, frequency, amplitude=1.0, phase=0.0, sample_rate=SAMPLE_RATE):
    """Complex tone, amplitude in full-scale units (1.0 is the largest 16-bit value)."""
    n = np.arange(samples)
    signal = amplitude * np.exp(1j * (2 * np.pi * frequency / sample_rate * n + phase))
    re = np.clip(np.round(signal.real * FULL_SCALE), -FULL_SCALE, FULL_SCALE - 1)
    im = np.clip(np.round(signal.imag * FULL_SCALE), -FULL_SCALE, FULL_SCALE - 1)
    return re + 1j * im


def zeros(samples):
    return np.zeros(samples, complex)


def uniform(samples, rng, bits=16):
    """Uniform I and Q over the signed range of `bits` bits."""
    low = -(1 << (bits - 1))
    high = 1 << (bits - 1)
    return rng.integers(low, high, samples) + 1j * rng.integers(low, high, samples)


CORNER_VALUES = np.array([0, 1, -1, 2, -2, 181, -181, 32767, -32768, 23170, 23171, -23170, 16384, 11585])


def corners(samples, rng):
    """Samples drawn from the edges of the table and the sample range."""
    return rng.choice(CORNER_VALUES, samples) + 1j * rng.choice(CORNER_VALUES, samples)
