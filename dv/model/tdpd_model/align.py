# =============================================================================
# align.py : alignment unit, correlation to evaluate sums
# =============================================================================

import copy
from dataclasses import dataclass

import numpy as np

MAX_LAG = 257
LEAD_IN = 260
GUARD = 528
WINDOW_MAX = 4096
WINDOW_MIN = 64
LAG_LANES = 32
FRAC_ONE = 64
REFINE_STEPS = 16
REFINE_LAG = 252
DELAY_MIN = -16448
DELAY_MAX = 16447
DECIMATION_MAX = 3
STREAM_START = 4
OBS_EXTRA = 4

ALIGN_OK = 0
ALIGN_QUALITY = 1
ALIGN_UNIQUE = 2
ALIGN_CURVATURE = 3
ALIGN_EDGE = 4
ALIGN_STOPPED = 5

ALIGN_REASONS = {ALIGN_OK: "ok", ALIGN_QUALITY: "quality", ALIGN_UNIQUE: "unique",
                 ALIGN_CURVATURE: "curvature", ALIGN_EDGE: "edge", ALIGN_STOPPED: "stopped"}

# Farrow coefficient table A_d(k), k = -3..4
FARROW = np.array([
    [12, -76, 166, 65408, -39, 117, -62, 10],
    [-1418, 10508, -47070, -10169, 66045, -24000, 7188, -1096],
    [1736, -13786, 69990, -109959, 54083, 1080, -3911, 778],
    [-319, 3292, -22970, 54681, -54681, 22970, -3292, 319],
], dtype=np.int64)
FARROW_K = np.arange(-3, 5)

CORDIC_ATAN = [131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163, 81,
               41, 20, 10, 5, 3, 1]
CORDIC_TURN = 1 << 20
CORDIC_INV_GAIN = 79594


# -----------------------------------------------------------------------------
# Integer helpers
# -----------------------------------------------------------------------------
def sat(value, bits):
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    return max(low, min(high, value))


def sat_array(value, bits):
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    return np.clip(value, low, high)


def split(samples):
    """Integer I and Q arrays from complex integer samples."""
    s = np.asarray(samples)
    return s.real.astype(np.int64), s.imag.astype(np.int64)


def sign(value):
    return (value > 0) - (value < 0)


# -----------------------------------------------------------------------------
# Configuration and result
# -----------------------------------------------------------------------------
@dataclass(frozen=True)
class AlignConfig:
    window: int = 4096
    quality: int = 0x2000
    unique_ratio: int = 0x40
    min_curvature: int = 0x0100
    norm_re: int = 32768
    norm_im: int = 0
    delay_shift: int = 0


@dataclass
class Correlation:
    length: int
    block: int = 0
    window: int = 0
    reason: int = ALIGN_QUALITY
    power: np.ndarray = None
    corr_re: np.ndarray = None
    corr_im: np.ndarray = None
    lag: int = 0
    peak: int = 0
    side: int = 0
    energy_u: int = 0
    energy_o: int = 0
    quality: int = 0
    curvature: int = 0
    parabola: int = 0
    fraction: int = 0
    lobes: int = 0
    steps: int = 0
    decimation: int = 0
    obs_first: int = 0

    @property
    def ok(self):
        return self.reason == ALIGN_OK

    @property
    def delay(self):
        return self.lag + self.fraction / FRAC_ONE

    @property
    def refined(self):
        """Refined delay d_r in 1/64 sample."""
        return FRAC_ONE * self.lag + self.fraction


def lengths(length, window):
    block = length - GUARD
    w = min(max(4 * (window // 4), WINDOW_MIN), WINDOW_MAX, block)
    return block, w


def length_valid(length):
    return 1024 <= length <= 16384 and length % 4 == 0


# -----------------------------------------------------------------------------
# Correlation, peak search and checks
# -----------------------------------------------------------------------------
def observed_sequence(obs, length, decimation=0, obs_first=0):
    """Full-rate o(i), i = 0..L-1, and its observed positions.

    obs is the observation buffer as written. At R > 1 ADC sample j stands at
    i = n_0 + jR for j below J = L / R + 4, and o is zero between. Indices
    below 0 are dropped, since nothing reads them.
    """
    check_decimation(decimation, obs_first)
    obs = np.asarray(obs)
    if decimation == 0:
        o_re, o_im = split(obs[:length])
        return o_re, o_im, np.ones(length, bool)
    rate = 1 << decimation
    count = min(obs.size, length // rate + OBS_EXTRA)
    position = obs_first + rate * np.arange(count)
    keep = (position >= 0) & (position < length)
    s_re, s_im = split(obs[:count])
    o_re = np.zeros(length, np.int64)
    o_im = np.zeros(length, np.int64)
    observed = np.zeros(length, bool)
    o_re[position[keep]] = s_re[keep]
    o_im[position[keep]] = s_im[keep]
    observed[position[keep]] = True
    return o_re, o_im, observed


def check_decimation(decimation, obs_first):
    if not 0 <= decimation <= DECIMATION_MAX:
        raise ValueError("decimation r = %d is outside 0 to 3" % decimation)
    low = 0 if decimation == 0 else 1 - (4 << decimation)
    if not low <= obs_first <= 0:
        raise ValueError("n_0 = %d is outside -(4R - 1) to 0 at r = %d" % (obs_first, decimation))


def correlate(u, obs, length, cfg, decimation=0, obs_first=0):
    """Correlation over the capture u(n), o(n) of length L, and its checks.

    obs is the observation buffer as written, decimation is r and obs_first
    n_0 of the capture. The defaults give the full-rate correlation.
    """
    result = Correlation(length=length, decimation=decimation, obs_first=obs_first)
    if not length_valid(length):
        result.reason = ALIGN_QUALITY
        return result
    block, window = lengths(length, cfg.window)
    result.block = block
    result.window = window
    u_re, u_im = split(np.asarray(u)[:length])
    o_re, o_im, _ = observed_sequence(obs, length, decimation, obs_first)
    ur = u_re[:window]
    ui = u_im[:window]

    lags = np.arange(-MAX_LAG, MAX_LAG + 1)
    c_re = np.zeros(lags.size, dtype=object)
    c_im = np.zeros(lags.size, dtype=object)
    big_re = np.zeros(lags.size, dtype=np.int64)
    big_im = np.zeros(lags.size, dtype=np.int64)
    for index, lag in enumerate(lags):
        start = LEAD_IN + lag
        orr = o_re[start:start + window]
        oi = o_im[start:start + window]
        # o u* = (or + j oi)(ur - j ui)
        re = int(np.dot(orr, ur)) + int(np.dot(oi, ui))
        im = int(np.dot(oi, ur)) - int(np.dot(orr, ui))
        big_re[index] = sat(re >> 18, 24)
        big_im[index] = sat(im >> 18, 24)
    power = [int(a) * int(a) + int(b) * int(b) for a, b in zip(big_re, big_im)]
    result.corr_re = big_re
    result.corr_im = big_im
    result.power = power

    # peak and lobes
    peak_index = int(np.argmax(power))
    peak = power[peak_index]
    lobe_max = [power[0]]
    fallen = False
    for index in range(1, len(power)):
        if power[index] > power[index - 1] and fallen:
            lobe_max.append(power[index])
            fallen = False
            continue
        if power[index] < power[index - 1]:
            fallen = True
        lobe_max[-1] = max(lobe_max[-1], power[index])
    ordered = sorted(lobe_max, reverse=True)
    side = ordered[1] if len(ordered) > 1 else 0
    lag = int(lags[peak_index])
    result.lag = lag
    result.peak = peak
    result.side = side
    result.lobes = len(lobe_max)

    # window energies
    rate = 1 << decimation
    phase = (obs_first - LEAD_IN - lag) % rate
    met_re = ur[phase::rate]
    met_im = ui[phase::rate]
    result.energy_u = int(np.dot(met_re, met_re) + np.dot(met_im, met_im))
    pass_index = (lag + MAX_LAG) // LAG_LANES
    start = 3 + LAG_LANES * pass_index
    orr = o_re[start:start + window]
    oi = o_im[start:start + window]
    result.energy_o = int(np.dot(orr, orr) + np.dot(oi, oi))

    # figures
    def p_at(l):
        return power[l + MAX_LAG] if -MAX_LAG <= l <= MAX_LAG else 0

    denominator = (result.energy_u >> 18) * (result.energy_o >> 18)
    result.quality = 0 if denominator == 0 else min(65535, (peak << 16) // denominator)
    before = p_at(lag - 1)
    after = p_at(lag + 1)
    curv = 2 * peak - before - after
    result.curvature = 0 if peak == 0 else min(65535, (curv << 16) // peak)
    delta = after - before
    result.parabola = 0 if curv == 0 else sign(delta) * ((64 * abs(delta) + curv) // (2 * curv))
    result.fraction = result.parabola

    # checks in order
    if result.quality < cfg.quality:
        result.reason = ALIGN_QUALITY
    elif abs(lag) == MAX_LAG:
        result.reason = ALIGN_EDGE
    elif 16 * peak <= cfg.unique_ratio * side:
        result.reason = ALIGN_UNIQUE
    elif result.curvature < cfg.min_curvature:
        result.reason = ALIGN_CURVATURE
    else:
        result.reason = ALIGN_OK
        refined, result.steps = refine_steps(result)
        result.fraction = refined - FRAC_ONE * lag
    return result


# -----------------------------------------------------------------------------
# Delay refinement
# -----------------------------------------------------------------------------
def interpolated_corr(corr, d):
    """A(d), the correlation interpolated to the delay d / 64."""
    lag_int, m = d // FRAC_ONE, d % FRAC_ONE
    taps = farrow_taps(m)
    f_re = 0
    f_im = 0
    for index, k in enumerate(FARROW_K):
        lag = lag_int + int(k)
        if -MAX_LAG <= lag <= MAX_LAG:
            f_re += taps[index] * int(corr.corr_re[lag + MAX_LAG])
            f_im += taps[index] * int(corr.corr_im[lag + MAX_LAG])
    return sat(f_re >> 16, 24), sat(f_im >> 16, 24)


def balance(corr, d):
    later = interpolated_corr(corr, d + FRAC_ONE)
    earlier = interpolated_corr(corr, d - FRAC_ONE)
    return later[0] ** 2 + later[1] ** 2 - earlier[0] ** 2 - earlier[1] ** 2


def refine(corr):
    """d_r from the parabola start d_0 by the balance steps."""
    return refine_steps(corr)[0]


def refine_steps(corr):
    """d_r and the number of balance steps evaluated."""
    start = FRAC_ONE * corr.lag + corr.parabola
    if abs(corr.lag) > REFINE_LAG:
        return start, 0
    previous = balance(corr, start)
    direction = sign(previous)
    if direction == 0:
        return start, 0
    for n in range(1, REFINE_STEPS + 1):
        d = start + n * direction
        current = balance(corr, d)
        if direction * current <= 0:
            return (d if direction * (previous + current) > 0 else d - direction), n
        previous = current
    return start + REFINE_STEPS * direction, REFINE_STEPS


def neighbour_correlation(values, start):
    """A Correlation that holds only the lags of values around lag 0.

    values are (re, im) pairs of lags -h to h, start the parabola start d_0
    in 1/64 sample, so refine_steps() and interpolated_corr() run on them.
    """
    half = len(values) // 2
    corr = Correlation(length=0, reason=ALIGN_OK)
    corr.corr_re = np.zeros(2 * MAX_LAG + 1, dtype=np.int64)
    corr.corr_im = np.zeros(2 * MAX_LAG + 1, dtype=np.int64)
    for index, (re, im) in enumerate(values):
        corr.corr_re[MAX_LAG - half + index] = re
        corr.corr_im[MAX_LAG - half + index] = im
    corr.parabola = start
    return corr


# -----------------------------------------------------------------------------
# Farrow interpolator
# -----------------------------------------------------------------------------
def farrow_taps(m):
    """Eight signed taps h(-3..4) with 16 fraction bits for the fraction m/64."""
    taps = []
    for k in range(8):
        a0, a1, a2, a3 = (int(FARROW[d, k]) for d in range(4))
        t = ((a3 * m + 64 * a2) * m + 4096 * a1) * m + 262144 * a0
        taps.append((t + (1 << 17)) >> 18)
    return taps


def interpolate(obs, lag_int, taps, count):
    """x(n) and w(n) for n = 0..count-1 as integer I and Q arrays."""
    o_re, o_im = split(obs)
    x_re = np.zeros(count, dtype=np.int64)
    x_im = np.zeros(count, dtype=np.int64)
    n = np.arange(count)
    for index, k in enumerate(FARROW_K):
        src = n + LEAD_IN + lag_int + k
        x_re += taps[index] * o_re[src]
        x_im += taps[index] * o_im[src]
    w_re = sat_array((x_re + (1 << 15)) >> 16, 18)
    w_im = sat_array((x_im + (1 << 15)) >> 16, 18)
    return w_re, w_im


def normalize(w_re, w_im, norm_re, norm_im):
    p_re = w_re * norm_re - w_im * norm_im
    p_im = w_re * norm_im + w_im * norm_re
    z_re = sat_array((p_re + (1 << 14)) >> 15, 16)
    z_im = sat_array((p_im + (1 << 14)) >> 15, 16)
    return z_re, z_im


# -----------------------------------------------------------------------------
# CORDIC phase and normalization factor
# -----------------------------------------------------------------------------
def cordic_vector(x, y):
    a = 0
    if x < 0:
        x, y, a = -x, -y, 1 << 19
    for i, t in enumerate(CORDIC_ATAN):
        if y >= 0:
            x, y, a = x + (y >> i), y - (x >> i), a + t
        else:
            x, y, a = x - (y >> i), y + (x >> i), a - t
    return a % CORDIC_TURN


def cordic_rotate(x, y, phi):
    r = (-phi) % CORDIC_TURN
    if r >= 1 << 19:
        r -= CORDIC_TURN
    if r > 1 << 18:
        x, y, r = -x, -y, r - (1 << 19)
    elif r < -(1 << 18):
        x, y, r = -x, -y, r + (1 << 19)
    for i, t in enumerate(CORDIC_ATAN):
        if r >= 0:
            x, y, r = x - (y >> i), y + (x >> i), r - t
        else:
            x, y, r = x + (y >> i), y - (x >> i), r + t
    return x, y


def measured_phase(corr, cfg, delay=None):
    """phi at the refined delay, or at another delay for a comparison."""
    s_re, s_im = interpolated_corr(corr, corr.refined if delay is None else delay)
    v_re = s_re * cfg.norm_re - s_im * cfg.norm_im
    v_im = s_re * cfg.norm_im + s_im * cfg.norm_re
    return cordic_vector(v_re, v_im)


def applied_norm(cfg, phi):
    s_re = (cfg.norm_re * CORDIC_INV_GAIN + (1 << 16)) >> 17
    s_im = (cfg.norm_im * CORDIC_INV_GAIN + (1 << 16)) >> 17
    x, y = cordic_rotate(16 * s_re, 16 * s_im, phi)
    return sat((x + 8) >> 4, 18), sat((y + 8) >> 4, 18)


# -----------------------------------------------------------------------------
# Aligned stream and its sums
# -----------------------------------------------------------------------------
def reference_delay(delay):
    """l_r and m_r of the reference interpolators for the applied delay d_a."""
    m = delay % FRAC_ONE
    if m == 0:
        return 0, 0
    return -1, FRAC_ONE - m


def move(samples, lag, taps, count):
    """x(n) rounded to 16 bits for n = 4..count+3, the reference interpolator."""
    s_re, s_im = split(samples)
    x_re = np.zeros(count, dtype=np.int64)
    x_im = np.zeros(count, dtype=np.int64)
    n = np.arange(STREAM_START, STREAM_START + count)
    for index, k in enumerate(FARROW_K):
        src = n + lag + k
        x_re += taps[index] * s_re[src]
        x_im += taps[index] * s_im[src]
    m_re = sat_array((x_re + (1 << 15)) >> 16, 16)
    m_im = sat_array((x_im + (1 << 15)) >> 16, 16)
    return m_re + 1j * m_im


@dataclass
class AlignedBlock:
    index: np.ndarray
    u: np.ndarray
    y: np.ndarray
    z: np.ndarray
    observed: np.ndarray


def aligned_stream(u, y, obs, block, delay, norm, decimation=0, obs_first=0):
    """The B tuples (u, y, z, observed) of one stream pass, in stream order.

    u, y and obs are the capture buffers as written, block is B, delay the
    applied delay d_a in 1/64 sample and norm the applied factor N. index
    holds the full-rate index n of each tuple.

    At R = 1 tuple t is n = t, with u(n) and y(n) as captured and z(n) the
    observation interpolated by the Farrow taps at d_a and multiplied by N.
    Every tuple is observed.

    At R > 1 tuple t is n = t + 4. u and y are moved by the reference
    interpolators at l_r and m_r, and the tuple is observed when the
    observation index n + 260 + floor(d_a / 64) is n_0 + jR for a written
    ADC sample j. z is N o_j there and zero elsewhere.

    y may be None, and the block then carries no y.
    """
    length = block + GUARD
    lag_int, m = divmod(delay, FRAC_ONE)
    if decimation == 0:
        check_decimation(decimation, obs_first)
        w_re, w_im = interpolate(obs, lag_int, farrow_taps(m), block)
        z_re, z_im = normalize(w_re, w_im, *norm)
        index = np.arange(block)
        u_tuple = np.asarray(u)[:block]
        y_tuple = None if y is None else np.asarray(y)[:block]
        return AlignedBlock(index, u_tuple, y_tuple, z_re + 1j * z_im, np.ones(block, bool))

    # u and y to the observation instants
    lag_ref, m_ref = reference_delay(delay)
    taps = farrow_taps(m_ref)
    index = np.arange(STREAM_START, STREAM_START + block)
    u_tuple = move(np.asarray(u)[:length], lag_ref, taps, block)
    y_tuple = None if y is None else move(np.asarray(y)[:length], lag_ref, taps, block)

    # observation at the observed positions only
    o_re, o_im, observed = observed_sequence(obs, length, decimation, obs_first)
    position = index + LEAD_IN + lag_int
    observed = observed[position]
    z_re, z_im = normalize(o_re[position], o_im[position], *norm)
    z_re = np.where(observed, z_re, 0)
    z_im = np.where(observed, z_im, 0)
    return AlignedBlock(index, u_tuple, y_tuple, z_re + 1j * z_im, observed)


@dataclass
class StreamSums:
    err_energy: int = 0
    ref_energy: int = 0
    obs_energy: int = 0
    gain_re: int = 0
    gain_im: int = 0
    z: np.ndarray = None
    u: np.ndarray = None
    observed: np.ndarray = None
    undecided: bool = False


def stream_sums(u, obs, block, delay, norm, decimation=0, obs_first=0):
    """Evaluate sums of the block streamed at the applied delay with the factor norm."""
    tuples = aligned_stream(u, None, obs, block, delay, norm, decimation, obs_first)
    z_re, z_im = split(tuples.z[tuples.observed])
    u_re, u_im = split(tuples.u[tuples.observed])
    e_re = u_re - z_re
    e_im = u_im - z_im
    sums = StreamSums()
    sums.err_energy = int(np.dot(e_re, e_re) + np.dot(e_im, e_im))
    sums.ref_energy = int(np.dot(u_re, u_re) + np.dot(u_im, u_im))
    sums.obs_energy = int(np.dot(z_re, z_re) + np.dot(z_im, z_im))

    # S = z u*
    s_re = int(np.dot(z_re, u_re) + np.dot(z_im, u_im))
    s_im = int(np.dot(z_im, u_re) - np.dot(z_re, u_im))
    sums.gain_re = residual_gain(s_re, sums.ref_energy)
    sums.gain_im = residual_gain(s_im, sums.ref_energy)
    sums.z = tuples.z
    sums.u = tuples.u
    sums.observed = tuples.observed
    return sums


def observation_words(first, last, decimation=0, obs_first=0):
    """Observation words read for the full-rate indices first..last."""
    if decimation == 0:
        return first // 4, last // 4
    rate = 1 << decimation
    return -((obs_first - first) // rate) // 4, (last - obs_first) // rate // 4


def read_words(length, window, delay, decimation=0, obs_first=0):
    """First and last word of each buffer read by the passes and the stream.

    The keys are ('pass', p) for p = 0..16, each with the u and observation
    ranges, and 'stream' with the u, y and observation ranges at the applied
    delay d_a.
    """
    block, window = lengths(length, window)
    lag_int = delay // FRAC_ONE
    plan = {}
    for p in range((2 * MAX_LAG) // LAG_LANES + 1):
        last = min(window + 33 + LAG_LANES * p, window + 516)
        plan[("pass", p)] = {"u": (0, window // 4 - 1),
                             "obs": observation_words(3 + LAG_LANES * p, last, decimation,
                                                      obs_first)}
    if decimation == 0:
        stream_u = (0, block // 4 - 1)
        first = LEAD_IN - 3 + lag_int
    else:
        stream_u = (0, block // 4 + 1)
        first = LEAD_IN + STREAM_START + lag_int
    plan["stream"] = {"u": stream_u, "y": stream_u,
                      "obs": observation_words(first, block + 263 + lag_int, decimation,
                                               obs_first)}
    return plan


def held_delay(applied, refined, shift):
    """d_a after a successful correlation with the delay hold set, and whether it jumped."""
    difference = refined - applied
    if abs(difference) > FRAC_ONE:
        return refined, True
    if shift == 0:
        return refined, False
    return applied + ((difference + (1 << (shift - 1))) >> shift), False


def clamp_delay(delay):
    return min(max(delay, DELAY_MIN), DELAY_MAX)


# -----------------------------------------------------------------------------
# Unit state across passes
# -----------------------------------------------------------------------------
@dataclass
class EvaluateResult:
    correlation: Correlation
    reason: int
    phase: int = 0
    norm_re: int = 0
    norm_im: int = 0
    delay: int = 0
    jump: bool = False
    err_energy: int = 0
    ref_energy: int = 0
    obs_energy: int = 0
    gain_re: int = 0
    gain_im: int = 0
    z: np.ndarray = None
    u: np.ndarray = None
    observed: np.ndarray = None
    undecided: bool = False

    @property
    def decimation(self):
        return self.correlation.decimation

    @property
    def fail(self):
        return self.reason != ALIGN_OK


class AlignUnit:
    """Phase hold, delay hold, applied factor and applied delay, as after reset."""

    def __init__(self):
        self.hold = False
        self.norm = (0, 0)
        self.delay_hold = False
        self.delay = 0
        self.correlation = None

    def release(self):
        self.hold = False
        self.delay_hold = False

    def apply(self):
        self.release()

    def stop(self, correlation=False):
        """A stopped pass. A stopped correlation also fails the stream passes after it."""
        self.release()
        if correlation:
            length = 0 if self.correlation is None else self.correlation.length
            self.correlation = Correlation(length=length, reason=ALIGN_STOPPED)

    def update_delay(self, refined, shift):
        """Move d_a by the hold table and clamp it. Returns True on a jump."""
        jump = False
        if not self.delay_hold:
            delay = refined
            self.delay_hold = True
        else:
            delay, jump = held_delay(self.delay, refined, shift)
            if jump:
                self.hold = False
        self.delay = clamp_delay(delay)
        return jump

    def evaluate(self, u, obs, length, cfg, apply_during=False, apply_at=None,
                 decimation=0, obs_first=0):
        """One evaluate pass on the unit.

        apply_at places a configuration apply in the correlation: 'early'
        before either hold is read, 'middle' after the delay hold is read and
        before the phase hold is, 'late' after both reads up to the cycle of
        the update. apply_during leaves the placement open instead.
        decimation and obs_first are r and n_0 of the capture.
        """
        corr = correlate(u, obs, length, cfg, decimation, obs_first)
        self.correlation = corr
        if not apply_during:
            return self.update(corr, u, obs, cfg, apply_at)

        # An apply inside the pass may come before or after the pass reads the
        # holds, so both updates are formed and the result is marked undecided
        # where they differ. Both holds are released at the end either way.
        released = copy.copy(self)
        released.release()
        result = self.update(corr, u, obs, cfg)
        other = released.update(corr, u, obs, cfg)
        result.undecided = (result.delay, result.norm_re, result.norm_im) != \
            (other.delay, other.norm_re, other.norm_im)
        self.release()
        return result

    def update(self, corr, u, obs, cfg, apply_at=None):
        if apply_at == "early":
            self.release()
        result = EvaluateResult(correlation=corr, reason=corr.reason)
        if not corr.ok:
            self.release()
            result.norm_re, result.norm_im = self.norm
            result.delay = self.delay
            return result

        # delay first, because a jump releases the phase hold of this pass
        result.jump = self.update_delay(corr.refined, cfg.delay_shift)
        result.delay = self.delay
        if apply_at == "middle":
            self.release()
        phi = measured_phase(corr, cfg)
        if not self.hold:
            self.norm = applied_norm(cfg, phi)
            self.hold = True
        result.phase = phi
        result.norm_re, result.norm_im = self.norm
        if apply_at is not None:
            self.release()

        sums = stream_sums(u, obs, corr.block, self.delay, self.norm,
                           corr.decimation, corr.obs_first)
        result.err_energy = sums.err_energy
        result.ref_energy = sums.ref_energy
        result.obs_energy = sums.obs_energy
        result.gain_re = sums.gain_re
        result.gain_im = sums.gain_im
        result.z = sums.z
        result.u = sums.u
        result.observed = sums.observed
        return result

    def stream(self, u, y, obs):
        """Tuples of a characterization or learning pass, or None when it fails.

        The pass streams the block of the last correlation at the applied
        delay and factor, with the r and n_0 of that correlation.
        """
        corr = self.correlation
        if corr is None or not corr.ok:
            return None
        return aligned_stream(u, y, obs, corr.block, self.delay, self.norm,
                              corr.decimation, corr.obs_first)


def register_figures(result):
    """LAG, FRACTION, QUALITY, CURVATURE, PHASE and PARABOLA after the checks.

    After failed checks the figures that were not formed read zero: kappa
    after a quality, edge or uniqueness failure, f, r and phi after every one.
    """
    corr = result.correlation
    figures = {"lag": corr.lag, "quality": corr.quality, "curvature": corr.curvature,
               "fraction": corr.fraction, "parabola": corr.parabola, "phase": result.phase}
    if not corr.ok:
        figures.update(fraction=0, parabola=0, phase=0)
        if corr.reason != ALIGN_CURVATURE:
            figures["curvature"] = 0
    return figures


def residual_gain(s, ref):
    if ref == 0:
        return 0
    return sign(s) * min(32767, (abs(s) << 14) // ref)
