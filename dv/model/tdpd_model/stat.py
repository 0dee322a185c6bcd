# =============================================================================
# stat.py : bit-exact statistics unit
# =============================================================================

from dataclasses import dataclass
from decimal import Decimal, getcontext

import numpy as np

LANES = 4
FFT_POINTS = 256
FFT_STAGES = 8
SNAPSHOT_PERIOD = 2048
SNAPSHOT_GROUPS = FFT_POINTS // LANES
TRANSFORM_DONE = 1500
PUBLISH_DELAY = 1700
POWER_DELAY = 3
TRIP_DELAY = 4
REFERENCE_DELAY = 3
HIST_ADD_DELAY = 8
RAMP_DOWN_DELAY = 2
RAMP_UP_DELAY = 1
HIST_BINS = 256
HIST_CLEAR_CYCLES = 256
LEVEL_STEPS = 32
MANTISSA_BITS = 15
COUNT_MAX = (1 << 32) - 1
COUNTERS = 8
MAX_AVERAGES = 8
SAMPLE_RATE_MHZ = 1474.56
MAX_DECIMATION_LOG2 = 3

TAP_INPUT = 0
TAP_CFR = 1
TAP_OUTPUT = 2
TAP_OBS = 3
TAPS = 4

# STAT_STATUS.HIST_STATE
STOPPED = 0
WAITING = 1
COUNTING = 2
CLEARING = 3

# counter indices
COUNT_ACT_SATURATED = 0
COUNT_CFR_CLIPPED = 1
COUNT_CFR_DROPPED = 2
COUNT_ENG_SATURATED = 3
COUNT_COMMITS = 4
COUNT_ROLLBACKS = 5
COUNT_FREEZES = 6
COUNT_TRIPS = 7
COUNT_ENV_CLAMPED = 8


# -----------------------------------------------------------------------------
# Configuration
# -----------------------------------------------------------------------------
@dataclass(frozen=True)
class StatConfig:
    window_log2: int = 10
    trip_level: int = 0xFFFFFFFF
    fft_tap: int = 0
    hist_tap: int = 0
    carriers: int = 0
    carrier_bins: tuple = (0, 0, 0, 0)
    obs_decimation: int = 0

    def register_values(self):
        """(configuration field, value) pairs in the order of the register table.

        OBS_DECIMATION is listed only when it is above 0, so a configuration
        at R = 1 writes the registers it wrote before the field existed.
        """
        values = [("STAT_POWER_WINDOW_LOG2", self.window_log2), ("STAT_TRIP_LEVEL", self.trip_level),
                  ("STAT_FFT_TAP", self.fft_tap), ("STAT_HIST_TAP", self.hist_tap),
                  ("STAT_CARRIERS", self.carriers)]
        values += [("STAT_CARRIER_BIN%d" % c, self.carrier_bins[c]) for c in range(4)]
        if self.obs_decimation:
            values.append(("OBS_DECIMATION", self.obs_decimation))
        return values

    @property
    def log2_window(self):
        return max(2, self.window_log2)

    @property
    def window_groups(self):
        return 1 << (self.log2_window - 2)

    def ranges(self):
        """(first, last) bin of every carrier below STAT_CARRIERS."""
        return [(self.carrier_bins[c] & 0xFF, (self.carrier_bins[c] >> 8) & 0xFF)
                for c in range(min(self.carriers, 4))]


def tap_code(value):
    return value & (TAPS - 1)


def carrier_field(first, last):
    return (first & 0xFF) | ((last & 0xFF) << 8)


# -----------------------------------------------------------------------------
# Sample and group power
# -----------------------------------------------------------------------------
def sample_power(data):
    data = np.asarray(data)
    re = np.real(data).astype(np.int64)
    im = np.imag(data).astype(np.int64)
    return re * re + im * im


def group_power(valid, data):
    """Sum of the four sample powers of every group, zero for a group that is not valid."""
    power = sample_power(data).sum(axis=1)
    return np.where(np.asarray(valid, bool), power, 0)


# -----------------------------------------------------------------------------
# Power meter and trip
# -----------------------------------------------------------------------------
@dataclass
class Windows:
    close: np.ndarray
    mean: np.ndarray


def meter(power, window_log2):
    """Windows that close over the groups of edges 0 to len(power) - 1.

    power holds the group power of every edge from reset release on.
    """
    log2 = max(2, window_log2)
    groups = 1 << (log2 - 2)
    count = len(power) // groups
    sums = np.asarray(power[:count * groups], np.int64).reshape(count, groups).sum(axis=1)
    close = np.arange(count, dtype=np.int64) * groups + groups - 1
    return Windows(close=close, mean=np.minimum(sums >> log2, COUNT_MAX))


def decimated_tap(tap, decimation_log2):
    """r that applies to a tap, zero for every tap but the observation."""
    assert 0 <= decimation_log2 <= MAX_DECIMATION_LOG2
    return decimation_log2 if tap_code(tap) == TAP_OBS else 0


def scale_hist_mean(sums, log2, decimation_log2):
    """Histogram tap meter mean, per ADC sample at r above 0: min(2^r sum / 2^k, 2^32 - 1)."""
    sums = np.asarray(sums, np.int64)
    r = np.asarray(decimation_log2, np.int64)
    return np.minimum(np.left_shift(sums, r) >> np.asarray(log2, np.int64), COUNT_MAX)


def meter_schedule(power, window_log2):
    """Windows under a meter window that may change from edge to edge.

    window_log2 holds the active k of every edge. A window closes at every
    edge j with j mod N(j) = N(j) - 1 and holds every group since the
    previous closing edge, so a change in mid-window closes a window of
    another length, whose sum is still divided by 2^k of its closing edge.
    """
    log2 = np.maximum(2, np.asarray(window_log2, np.int64))
    groups = np.left_shift(1, log2 - 2)
    edges = np.arange(len(power), dtype=np.int64)
    close = np.flatnonzero(edges % groups == groups - 1)
    running = np.cumsum(np.asarray(power, np.int64))
    sums = np.diff(np.concatenate([[0], running[close]]))
    return Windows(close=close.astype(np.int64), mean=np.minimum(sums >> log2[close], COUNT_MAX))


def schedule(length, first, changes):
    """Per-edge value from a first value and (edge, value) changes, each in force from its edge."""
    values = np.full(length, first, np.int64)
    for edge, value in sorted(changes):
        values[max(0, edge):] = value
    return values


def value_at(edges, values, edge, default=0):
    """The value of the latest entry whose edge is at most edge."""
    index = np.searchsorted(edges, edge, side="right") - 1
    return default if index < 0 else int(values[index])


def power_register(windows, edge):
    """STAT_POWER as held after edge."""
    return value_at(windows.close + POWER_DELAY, windows.mean, edge)


def trip_sets(windows, trip_level, clears=()):
    """Edges at which the trip flag sets, given the edges of the clear pulses.

    trip_level is one level, or the active level of every edge, read at the
    edge of the set. A clear at the edge of a set wins, and a window above
    the level sets the flag again only when it is clear.
    """
    mean = windows.mean
    edges = windows.close + TRIP_DELAY
    if np.ndim(trip_level):
        levels = np.asarray(trip_level, np.int64)
        edges = edges[edges < len(levels)]
        above = mean[:len(edges)] > levels[edges]
    else:
        above = mean > trip_level
    over = set(int(e) for e in edges[above])
    clears = set(int(e) for e in clears)
    sets = []
    flag = False
    for edge in sorted(over | clears):
        if edge in clears:
            flag = False
        elif not flag:
            flag = True
            sets.append(edge)
    return sets


def trip_flag(sets, clears, edge):
    last_set = max([s for s in sets if s <= edge], default=None)
    if last_set is None:
        return 0
    return int(not any(last_set <= c <= edge for c in clears))


# -----------------------------------------------------------------------------
# Spectrum
# -----------------------------------------------------------------------------
def schedule_shift(decimation_log2):
    """delta, by which every edge of a snapshot's schedule after its start moves."""
    return SNAPSHOT_GROUPS * ((1 << decimation_log2) - 1)


def snapshot_span(decimation_log2):
    """Edges j0 to j0 + span - 1 whose groups a snapshot can take."""
    return SNAPSHOT_GROUPS << decimation_log2


def snapshot_samples(valid, data, decimation_log2):
    """The 256 samples of a snapshot from the groups of its span.

    At r = 0 every group of the span is taken, zero where it is not valid.
    At r above 0 the first 64 valid groups are taken in order, and the
    samples of beats that did not arrive are zero.
    """
    valid = np.asarray(valid, bool)
    data = np.asarray(data)
    span = snapshot_span(decimation_log2)
    assert len(valid) == span and len(data) == span
    if decimation_log2 == 0:
        return np.where(valid[:, None], data, 0).ravel()
    taken = data[np.flatnonzero(valid)[:SNAPSHOT_GROUPS]]
    samples = np.zeros((SNAPSHOT_GROUPS, LANES), data.dtype)
    samples[:len(taken)] = taken
    return samples.ravel()


def bin_frequency_mhz(k, decimation_log2=0):
    """Frequency that bin k stands for, at the ADC rate for the observation at R."""
    signed = k if k < FFT_POINTS // 2 else k - FFT_POINTS
    return signed * SAMPLE_RATE_MHZ / (FFT_POINTS << decimation_log2)


def window_table():
    n = np.arange(FFT_POINTS, dtype=np.float64)
    phase = 2.0 * np.pi * n / FFT_POINTS
    w = 0.35875 - 0.48829 * np.cos(phase) + 0.14128 * np.cos(2 * phase) - 0.01168 * np.cos(3 * phase)
    scaled = 65536.0 * w + 0.5
    assert np.all(np.abs(scaled - np.round(scaled)) > 1e-6), "window entry near a rounding tie"
    return np.minimum(65535, np.floor(scaled)).astype(np.int64)


def twiddle_table():
    t = np.arange(FFT_POINTS // 2, dtype=np.float64)
    angle = 2.0 * np.pi * t / FFT_POINTS
    cos = np.floor(65536.0 * np.cos(angle) + 0.5).astype(np.int64)
    sin = np.floor(65536.0 * np.sin(angle) + 0.5).astype(np.int64)
    return cos, sin


WINDOW = window_table()
TWIDDLE_COS, TWIDDLE_SIN = twiddle_table()
BIT_REVERSE = np.array([int("{:08b}".format(k)[::-1], 2) for k in range(FFT_POINTS)])


def windowed(re, im):
    """v(n) of snapshots given as integer arrays of shape (S, 256)."""
    return (re * WINDOW + (1 << 13)) >> 14, (im * WINDOW + (1 << 13)) >> 14


def transform(re, im):
    """X(k) of snapshots given as integer arrays of shape (S, 256), in bin order."""
    a_re, a_im = windowed(np.asarray(re, np.int64), np.asarray(im, np.int64))
    for stage in range(FFT_STAGES):
        span = FFT_POINTS >> (stage + 1)
        index = np.arange(FFT_POINTS)
        top = index[(index & span) == 0]
        bottom = top + span
        t = (top % span) << stage
        c = TWIDDLE_COS[t]
        s = TWIDDLE_SIN[t]
        x_re, x_im = a_re[:, top], a_im[:, top]
        y_re, y_im = a_re[:, bottom], a_im[:, bottom]
        d_re = x_re - y_re
        d_im = x_im - y_im
        next_re = a_re.copy()
        next_im = a_im.copy()
        next_re[:, top] = (x_re + y_re + 1) >> 1
        next_im[:, top] = (x_im + y_im + 1) >> 1
        next_re[:, bottom] = (d_re * c + d_im * s + (1 << 16)) >> 17
        next_im[:, bottom] = (d_im * c - d_re * s + (1 << 16)) >> 17
        a_re, a_im = next_re, next_im
        assert np.all(np.abs(a_re) <= 1 << 18) and np.all(np.abs(a_im) <= 1 << 18)
    return a_re[:, BIT_REVERSE], a_im[:, BIT_REVERSE]


def bin_power(re, im):
    x_re, x_im = transform(re, im)
    return x_re * x_re + x_im * x_im


def run_result(snapshot_power, averages):
    """S(k) of a run from the bin powers of its 2^A snapshots."""
    assert len(snapshot_power) == 1 << averages
    total = np.asarray(snapshot_power, np.int64).sum(axis=0)
    return np.minimum(total >> averages, COUNT_MAX)


def in_range(first, last):
    k = np.arange(FFT_POINTS)
    return (k - first) % FFT_POINTS <= (last - first) % FFT_POINTS


def carrier_powers(result, ranges):
    """Carrier powers of the carriers below C and the out-of-band power."""
    result = np.asarray(result, np.int64)
    claimed = np.zeros(FFT_POINTS, bool)
    powers = []
    for first, last in ranges:
        member = in_range(first, last)
        claimed |= member
        powers.append(int(result[member].sum()))
    return powers + [0] * (4 - len(powers)), int(result[~claimed].sum())


# -----------------------------------------------------------------------------
# Histogram
# -----------------------------------------------------------------------------
def level_thresholds():
    getcontext().prec = 60
    two = Decimal(2)
    thresholds = []
    for i in range(1, LEVEL_STEPS):
        value = (two ** (Decimal(i) / LEVEL_STEPS) - 1) * (1 << MANTISSA_BITS)
        integer = int(value)
        thresholds.append(integer if value == integer else integer + 1)
    return np.array(thresholds, np.int64)


LEVEL_THRESHOLDS = level_thresholds()


def level(u):
    """L(u) = 32 e + F(m) for integers u greater than zero."""
    u = np.asarray(u, np.int64)
    assert np.all(u > 0)
    _, exponent = np.frexp(u.astype(np.float64))
    e = exponent.astype(np.int64) - 1
    up = np.maximum(MANTISSA_BITS - e, 0)
    down = np.maximum(e - MANTISSA_BITS, 0)
    m = ((u << up) >> down) & ((1 << MANTISSA_BITS) - 1)
    return LEVEL_STEPS * e + np.searchsorted(LEVEL_THRESHOLDS, m, side="right")


def hist_bin(power, reference):
    """Histogram bin of every sample power against the reference R."""
    power = np.asarray(power, np.int64)
    bins = np.zeros(power.shape, np.int64)
    live = power > 0
    if np.any(live):
        d = level(power[live]) - int(level(np.array([reference]))[0])
        bins[live] = np.where(d < 0, 0, np.minimum(d + 1, HIST_BINS - 1))
    return bins


def level_db(step):
    """Power ratio in dB of a number of level steps above the reference."""
    return 10.0 * np.log10(2.0) * step / LEVEL_STEPS
