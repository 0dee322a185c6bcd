# =============================================================================
# obs.py : observation path, PA models and capture unit
# =============================================================================

from dataclasses import dataclass, field, fields, replace

import numpy as np

from .stream import LANES

FULL_SCALE = 32768.0

# Arctangent PA of the thesis, Section 3.1
GAMMA1 = complex(8.00335, -4.61157)
GAMMA2 = complex(-3.77167, 12.03758)
ZETA1 = 2.26895
ZETA2 = 0.8234
ARCTAN_GAIN = 10.0
WH_GAIN = 15.0

PA_NONE = 0
PA_ARCTAN = 1
PA_WH = 2

# Observation path interpolator, mirrored in the testbench
INTERP_HALF = 16
INTERP_TAPS = 2 * INTERP_HALF
KAISER_BETA = 8.0
MIN_DELAY = LANES
MIN_FRAC_DELAY = LANES + INTERP_HALF - 1
DECIMATIONS = (1, 2, 4, 8)

# Capture unit
CAP_DEPTH = 16384
CAP_LEAD_IN = 260
CFR_DELAY = 72
ACT_DELAY = 22
TX_LATENCY = CFR_DELAY + ACT_DELAY

CAP_OK = 0
CAP_GAP = 1
CAP_OBS_MISS = 2
CAP_TIMEOUT = 3
CAP_STOPPED = 4

CAP_REASONS = {CAP_OK: "ok", CAP_GAP: "gap", CAP_OBS_MISS: "obs_miss",
               CAP_TIMEOUT: "timeout", CAP_STOPPED: "stopped"}


# -----------------------------------------------------------------------------
# PA models
# -----------------------------------------------------------------------------
def arctan_nl(i, q):
    """Unscaled arctangent nonlinearity on float I and Q arrays."""
    i = np.asarray(i, float)
    q = np.asarray(q, float)
    mag = np.sqrt(i * i + q * q)
    safe = np.where(mag == 0.0, 1.0, mag)
    a1 = np.arctan(ZETA1 * mag)
    a2 = np.arctan(ZETA2 * mag)
    re = GAMMA1.real * a1 + GAMMA2.real * a2
    im = GAMMA1.imag * a1 + GAMMA2.imag * a2
    out_i = np.where(mag == 0.0, 0.0, (re * i - im * q) / safe)
    out_q = np.where(mag == 0.0, 0.0, (re * q + im * i) / safe)
    return out_i, out_q


@dataclass
class PaModel:
    kind: int = PA_NONE
    drive: float = 1.0
    out_gain: float = 1.0
    out_phase_deg: float = 0.0
    state: list = field(default_factory=lambda: [0.0] * 10)

    def clear(self):
        self.state = [0.0] * 10

    def run(self, i, q):
        """PA output at digital full scale for float I and Q at full scale 1."""
        x_i = self.drive * np.asarray(i, float)
        x_q = self.drive * np.asarray(q, float)
        if self.kind == PA_ARCTAN:
            d_i, d_q = arctan_nl(x_i, x_q)
            v_i = d_i / ARCTAN_GAIN
            v_q = d_q / ARCTAN_GAIN
        elif self.kind == PA_WH:
            v_i, v_q = self._wiener_hammerstein(x_i, x_q)
        else:
            v_i, v_q = x_i, x_q
        c = self.out_gain * np.cos(self.out_phase_deg * np.pi / 180.0)
        s = self.out_gain * np.sin(self.out_phase_deg * np.pi / 180.0)
        return c * v_i - s * v_q, c * v_q + s * v_i

    def _wiener_hammerstein(self, x_i, x_q):
        hx1i, hx1q, hx2i, hx2q, hw1i, hw1q, gd1i, gd1q, gv1i, gv1q = self.state
        w_i = np.empty_like(x_i)
        w_q = np.empty_like(x_q)
        for n in range(x_i.size):
            wi = (x_i[n] + 0.25 * hx2i) / 1.5 - 0.4 * hw1i
            wq = (x_q[n] + 0.25 * hx2q) / 1.5 - 0.4 * hw1q
            hx2i, hx2q, hx1i, hx1q, hw1i, hw1q = hx1i, hx1q, x_i[n], x_q[n], wi, wq
            w_i[n] = wi
            w_q[n] = wq
        d_i, d_q = arctan_nl(w_i, w_q)
        v_i = np.empty_like(d_i)
        v_q = np.empty_like(d_q)
        for n in range(d_i.size):
            vi = (d_i[n] - 0.1 * gd1i) / 0.52 + 0.2 * gv1i
            vq = (d_q[n] - 0.1 * gd1q) / 0.52 + 0.2 * gv1q
            gd1i, gd1q, gv1i, gv1q = d_i[n], d_q[n], vi, vq
            v_i[n] = vi
            v_q[n] = vq
        self.state = [hx1i, hx1q, hx2i, hx2q, hw1i, hw1q, gd1i, gd1q, gv1i, gv1q]
        return v_i / WH_GAIN, v_q / WH_GAIN


# -----------------------------------------------------------------------------
# Observation path
# -----------------------------------------------------------------------------
class XorShift:
    """xorshift64* with Box-Muller, the generator of the testbench path."""
    MASK = (1 << 64) - 1

    def __init__(self, seed):
        self.state = (seed ^ 0x9E3779B97F4A7C15) & self.MASK
        if self.state == 0:
            self.state = 1

    def next(self):
        s = self.state
        s ^= s >> 12
        s ^= (s << 25) & self.MASK
        s ^= s >> 27
        self.state = s
        return (s * 0x2545F4914F6CDD1D) & self.MASK

    def uniform(self):
        return ((self.next() >> 11) + 1.0) / 9007199254740992.0

    def normal_pairs(self, count, sigma):
        out_i = np.empty(count)
        out_q = np.empty(count)
        for n in range(count):
            u1 = self.uniform()
            u2 = self.uniform()
            r = sigma * np.sqrt(-2.0 * np.log(u1))
            out_i[n] = r * np.cos(2.0 * np.pi * u2)
            out_q[n] = r * np.sin(2.0 * np.pi * u2)
        return out_i, out_q


def _bessel_i0(x):
    total = 1.0
    term = 1.0
    for k in range(1, 40):
        term = term * (x / (2.0 * k)) * (x / (2.0 * k))
        total = total + term
    return total


def _kernel(s):
    r = s / INTERP_HALF
    if r <= -1.0 or r >= 1.0:
        return 0.0
    w = _bessel_i0(KAISER_BETA * np.sqrt(1.0 - r * r)) / _bessel_i0(KAISER_BETA)
    if s == 0.0:
        return w
    return w * np.sin(np.pi * s) / (np.pi * s)


def interp_taps(frac):
    """Taps t = 0..31 on samples base - 15 + t, base = p - floor(delay) - 1."""
    offset = 1.0 - frac
    taps = [_kernel(offset - (t - INTERP_HALF + 1)) for t in range(INTERP_TAPS)]
    total = 0.0
    for t in taps:
        total = total + t
    return [t / total for t in taps]


@dataclass(frozen=True)
class ObsSettings:
    """Settings of the observation path, named as the testbench keys."""
    pa: int = PA_NONE
    pa_drive: float = 1.0
    pa_gain: float = 1.0
    pa_phase: float = 0.0
    delay_cycles: float = 0.0
    delay_samples: float = float(MIN_DELAY)
    fraction: float = 0.0
    gain: float = 1.0
    phase: float = 0.0
    noise_dbfs: float = -2000.0
    signal_dbfs: float = -15.0
    snr: float = -2000.0
    adc_bits: int = 14
    dead: int = 0
    seed: int = 1
    decimation: int = 1
    beat_phase: int = 0
    start_line: int = -1
    miss_line: int = -1
    extra_line: int = -1
    silent: int = 0

    @property
    def delay(self):
        return LANES * self.delay_cycles + self.delay_samples + self.fraction

    @property
    def lookahead(self):
        """Cycles that the testbench path runs ahead of its beats at R > 1."""
        return self.decimation - 1

    def commands(self):
        """obspath lines that set every key of this path in the testbench, enable last.

        The link keys are written only where they differ from their reset
        value, so a path at R = 1 gives the same lines as before they existed.
        """
        lines = []
        for item in fields(self):
            value = getattr(self, item.name)
            if item.name in LINK_KEYS and value == item.default:
                continue
            lines.append("obspath %s %s" % (item.name, _number(value)))
        lines.append("obspath enable 1")
        return lines


LINK_KEYS = ("decimation", "beat_phase", "start_line", "miss_line", "extra_line", "silent")


def _number(value):
    if float(value).is_integer():
        return "%d" % int(value)
    return repr(float(value))


def adc(value, bits):
    """Round half up to the ADC grid, clamp at full scale, into the 16-bit format."""
    top = 1 << (bits - 1)
    scaled = np.floor(np.asarray(value, float) * top + 0.5)
    code = np.clip(scaled, -top, top - 1).astype(np.int64)
    return code << (16 - bits)


def observe(y, settings, rng_seed=None):
    """Observation samples o(p) = path(y(p - delay)) for flat complex integer y.

    Sample p of the result lines up with sample p of y, so y is taken as zero
    before its start. The noise is drawn per sample from an own generator.
    """
    y = np.asarray(y).ravel()
    pa = PaModel(kind=settings.pa, drive=settings.pa_drive, out_gain=settings.pa_gain,
                 out_phase_deg=settings.pa_phase)
    h_i, h_q = pa.run(y.real / FULL_SCALE, y.imag / FULL_SCALE)

    total = settings.delay
    whole = int(np.floor(total))
    frac = total - np.floor(total)
    if whole < (MIN_FRAC_DELAY if frac > 0.0 else MIN_DELAY):
        raise ValueError("observation delay %g is below the path minimum" % total)
    count = y.size
    x_i = np.zeros(count)
    x_q = np.zeros(count)
    if frac == 0.0:
        if whole < count:
            x_i[whole:] = h_i[:count - whole]
            x_q[whole:] = h_q[:count - whole]
    else:
        taps = interp_taps(frac)
        pad = whole + INTERP_HALF + 2
        hp_i = np.concatenate([np.zeros(pad), h_i, np.zeros(INTERP_HALF + 2)])
        hp_q = np.concatenate([np.zeros(pad), h_q, np.zeros(INTERP_HALF + 2)])
        p = np.arange(count)
        for t in range(INTERP_TAPS):
            src = p - whole - 1 + t - INTERP_HALF + 1 + pad
            x_i = x_i + taps[t] * hp_i[src]
            x_q = x_q + taps[t] * hp_q[src]

    g_re = settings.gain * np.cos(settings.phase * np.pi / 180.0)
    g_im = settings.gain * np.sin(settings.phase * np.pi / 180.0)
    o_i = g_re * x_i - g_im * x_q
    o_q = g_re * x_q + g_im * x_i
    if settings.silent:
        o_i = np.zeros(count)
        o_q = np.zeros(count)

    if settings.snr > -1000.0:
        sigma = np.sqrt(10.0 ** ((settings.signal_dbfs - settings.snr) / 10.0) / 2.0)
    elif settings.noise_dbfs > -1000.0:
        sigma = np.sqrt(10.0 ** (settings.noise_dbfs / 10.0) / 2.0)
    else:
        sigma = 0.0
    if sigma > 0.0:
        rng = XorShift(settings.seed if rng_seed is None else rng_seed)
        n_i, n_q = rng.normal_pairs(count, sigma)
        o_i = o_i + n_i
        o_q = o_q + n_q

    out = adc(o_i, settings.adc_bits) + 1j * adc(o_q, settings.adc_bits)
    if settings.dead:
        out = np.zeros_like(out)
    return out


def obs_stream_from_y(y_lines_flat, settings, lines):
    """Observation beats sampled at the same edges as the transmit lines.

    y_lines_flat holds the block output of transmit line i at samples 4i..4i+3,
    which reach the observation sampler 94 cycles later than the line. At
    R > 1 a line without a valid beat holds zeros.
    """
    return obs_beats_from_y(y_lines_flat, settings, lines)[1]


def obs_beats_from_y(y_lines_flat, settings, lines):
    """Valid flags and data of the observation beats of lines 0 to lines - 1."""
    shift = LANES * TX_LATENCY
    y = np.zeros(lines * LANES, complex)
    take = min(y.size - shift, np.asarray(y_lines_flat).size)
    if take > 0:
        y[shift:shift + take] = np.asarray(y_lines_flat).ravel()[:take]
    return path_beats(y, settings, lines)


def path_beats(y, settings, lines):
    """Beats of lines 0 to lines - 1 from the PA input y, sample p in line p div 4."""
    valid = link_valid(settings, lines)
    if settings.decimation == 1:
        data = observe(y, settings).reshape(-1, LANES)
    else:
        data = decimated_beats(observe(y, ahead_settings(settings)), settings, lines)
    if settings.dead == 1:
        data = np.zeros_like(data)
    return valid, np.where(valid[:, None], data, 0)


def check_link(settings):
    if settings.decimation not in DECIMATIONS:
        raise ValueError("observation decimation %d" % settings.decimation)
    if not 0 <= settings.beat_phase < settings.decimation:
        raise ValueError("beat phase %d at R = %d" % (settings.beat_phase, settings.decimation))


def ahead_settings(settings):
    """The path as the testbench runs it at R > 1, R - 1 cycles ahead of its beats."""
    check_link(settings)
    return replace(settings, delay_samples=settings.delay_samples - LANES * settings.lookahead)


def decimated_beats(ahead, settings, lines):
    """Beat of line k with ADC sample l at full-rate sample 4k + lR of the path."""
    flat = np.asarray(ahead).ravel()
    k = np.arange(lines)[:, None]
    index = LANES * (k - settings.lookahead) + np.arange(LANES)[None, :] * settings.decimation
    inside = (index >= 0) & (index < flat.size)
    return np.where(inside, flat[np.clip(index, 0, flat.size - 1)], 0)


def link_valid(settings, lines):
    """tvalid of the observation link on lines 0 to lines - 1."""
    check_link(settings)
    k = np.arange(lines)
    valid = (k - settings.beat_phase) % settings.decimation == 0
    if settings.start_line >= 0:
        valid &= k >= settings.start_line
    if 0 <= settings.miss_line < lines:
        valid[settings.miss_line] = False
    if 0 <= settings.extra_line < lines:
        valid[settings.extra_line] = True
    if settings.dead == 2:
        valid[:] = False
    return valid


LINK_MODES = ("regular", "none_in_window", "first_early", "first_late", "miss", "extra",
              "dead_adc", "silent", "dead_link")


def first_window(k0, decimation):
    """Edges k_0 - R + 1 to k_0, in which a capture at R > 1 takes its first beat."""
    return range(k0 - decimation + 1, k0 + 1)


def link_mode(settings, mode, k0, length):
    """Settings that give the link mode for a capture with first-beat edge k_0 and length L.

    first_early and first_late put the first beat at either end of the
    window. miss drops the due beat in the middle of the block and extra adds
    a beat halfway between two due edges there.
    """
    decimation = settings.decimation
    middle = (length // (LANES * decimation) // 2) * decimation
    if mode == "first_early":
        settings = replace(settings, beat_phase=(k0 - decimation + 1) % decimation)
    elif mode == "first_late":
        settings = replace(settings, beat_phase=k0 % decimation)
    k1 = k0 - (k0 - settings.beat_phase) % decimation
    if mode in ("regular", "first_early", "first_late"):
        return settings
    if mode == "none_in_window":
        return replace(settings, start_line=k0 + 1)
    if mode == "miss":
        return replace(settings, miss_line=k1 + middle)
    if mode == "extra":
        if decimation == 1:
            raise ValueError("no edge lies between due edges at R = 1")
        return replace(settings, extra_line=k1 + middle + decimation // 2)
    if mode == "dead_adc":
        return replace(settings, dead=1)
    if mode == "silent":
        if settings.noise_dbfs <= -1000.0 and settings.snr <= -1000.0:
            raise ValueError("a silent observation needs a noise level")
        return replace(settings, silent=1)
    if mode == "dead_link":
        return replace(settings, dead=2)
    raise ValueError("link mode %s" % mode)


# -----------------------------------------------------------------------------
# Capture unit
# -----------------------------------------------------------------------------
@dataclass(frozen=True)
class CaptureConfig:
    length_k: int = 16
    window_log2: int = 10
    power_low: int = 0
    power_high: int = 0xFFFFFFFF
    loop_delay: int = 260
    overrange: int = 0x7FFF
    timeout: int = 0x00100000
    decimation: int = 0

    @property
    def length(self):
        return 1024 * min(16, max(1, self.length_k))

    @property
    def window(self):
        return 1 << max(2, self.window_log2)


@dataclass
class CaptureResult:
    reason: int
    length: int
    overrange: int
    window_power: int
    triggered: bool
    trigger_edge: int = -1
    end_edge: int = -1
    u: np.ndarray = None
    y: np.ndarray = None
    obs: np.ndarray = None
    energy: int = 0
    obs_first: int = 0
    decimation: int = 0
    first_edge: int = -1


def group_power(groups):
    g = np.asarray(groups)
    re = g.real.astype(np.int64)
    im = g.imag.astype(np.int64)
    return (re * re + im * im).sum(axis=1)


def overrange_count(obs, threshold):
    obs = np.asarray(obs)
    mi = np.abs(obs.real.astype(np.int64))
    mq = np.abs(obs.imag.astype(np.int64))
    return int(np.count_nonzero((mi >= threshold) | (mq >= threshold)))


class EdgeStreams:
    """u, y and observation groups indexed by the edge that samples them.

    The edge of transmit line i is i, so u of edge k is line k - 72, y of
    edge k is the block output of line k - 94, and the observation of edge k
    is observation line k (both drivers start together).
    """

    def __init__(self, tx_valid, u, y, obs_valid, obs):
        self.tx_valid = np.asarray(tx_valid, bool)
        self.u = np.asarray(u).reshape(-1, LANES)
        self.y = np.asarray(y).reshape(-1, LANES)
        self.obs_valid = np.asarray(obs_valid, bool)
        self.obs = np.asarray(obs).reshape(-1, LANES)

    def u_group(self, k):
        line = k - CFR_DELAY
        if 0 <= line < self.u.shape[0]:
            return bool(self.tx_valid[line]), self.u[line]
        return False, np.zeros(LANES, complex)

    def y_group(self, k):
        line = k - TX_LATENCY
        if 0 <= line < self.y.shape[0]:
            return bool(self.tx_valid[line]), self.y[line]
        return False, np.zeros(LANES, complex)

    def obs_group(self, k):
        if 0 <= k < self.obs.shape[0]:
            return bool(self.obs_valid[k]), self.obs[k]
        return False, np.zeros(LANES, complex)


def trigger(streams, arm_edge, cfg):
    """Trigger edge e and the power of the last evaluated window, or None on a timeout."""
    groups = cfg.window // LANES
    j = 0
    power = 0
    while True:
        last = arm_edge + (j + 1) * groups
        if cfg.timeout and last - arm_edge > cfg.timeout:
            return None, power
        first = arm_edge + 1 + j * groups
        valid = True
        total = 0
        for k in range(first, last + 1):
            v, g = streams.u_group(k)
            valid = valid and v
            if v:
                total += int(group_power(g[None, :])[0])
        power = total >> cfg.window_log2 if cfg.window_log2 >= 2 else total >> 2
        if valid and cfg.power_low <= power <= cfg.power_high:
            return last, power
        if first > streams.u.shape[0] + CFR_DELAY + 1 and not cfg.timeout:
            raise ValueError("stimulus ends before the capture triggers")
        j += 1


def capture(streams, arm_edge, cfg, stop_edge=None):
    """Capture as the unit does after an arm taken at arm_edge, at r = 0."""
    if cfg.decimation:
        raise ValueError("obs.capture() models r = 0 only, capture.capture() every r")
    e, power = trigger(streams, arm_edge, cfg)
    if e is None:
        return CaptureResult(CAP_TIMEOUT, 0, 0, power, False,
                             end_edge=arm_edge + cfg.timeout)
    length = cfg.length
    words = length // LANES
    u_first = e + CFR_DELAY
    y_first = e + TX_LATENCY
    obs_first = LANES * u_first + cfg.loop_delay - CAP_LEAD_IN

    # earliest edge that samples an abort, smallest code on a tie
    events = []
    for w in range(words):
        if not streams.u_group(u_first + w)[0]:
            events.append((u_first + w, CAP_GAP))
            break
    for w in range(words):
        if not streams.y_group(y_first + w)[0]:
            events.append((y_first + w, CAP_GAP))
            break
    for k in range(obs_first // LANES, (obs_first + length - 1) // LANES + 1):
        if not streams.obs_group(k)[0]:
            events.append((k, CAP_OBS_MISS))
            break
    if stop_edge is not None and stop_edge > arm_edge:
        events.append((stop_edge, CAP_STOPPED))
    if events:
        edge, reason = min(events)
        return CaptureResult(reason, 0, 0, power, True, trigger_edge=e, end_edge=edge)

    u = np.concatenate([streams.u_group(u_first + w)[1] for w in range(words)])
    y = np.concatenate([streams.y_group(y_first + w)[1] for w in range(words)])
    flat = np.concatenate([streams.obs_group(k)[1] for k in
                           range(obs_first // LANES, (obs_first + length - 1) // LANES + 1)])
    start = obs_first - LANES * (obs_first // LANES)
    obs = flat[start:start + length]
    count = overrange_count(obs, cfg.overrange)
    energy = int(group_power(obs[None, :])[0])
    done = e + max(94, 9 + cfg.loop_delay // 4) + words + 2
    return CaptureResult(CAP_OK, length, count, power, True, trigger_edge=e, end_edge=done,
                         u=u, y=y, obs=obs, energy=energy, first_edge=obs_first // LANES)


def trigger_is_robust(streams, arm_edges, cfg):
    """True when every arm edge in arm_edges gives the same trigger edge."""
    edges = {trigger(streams, a, cfg)[0] for a in arm_edges}
    return len(edges) == 1
