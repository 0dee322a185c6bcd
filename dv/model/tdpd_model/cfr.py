# =============================================================================
# cfr.py : CFR peak cancellation, counters and hard clip
# =============================================================================

import math
from dataclasses import dataclass, field

import numpy as np

CFR_DELAY = 72
HALFBAND = (19989, -4676, 1294, -223)
HALFBAND_SHIFT = 15
COUNTER_MAX = (1 << 32) - 1
LEVEL_MAX = 32767

RSQRT_ADDR_BITS = 9
RSQRT_FRACTION_BITS = 8
RSQRT_TABLE_BITS = 16
CLIP_RSQRT_BITS = 32
WEIGHT_RSQRT_BITS = 34

# stage timing in edges after the input register samples a beat
STAGES = 2
STAGE_LOAD = (1, 34)
CLIP_LOAD = 67
ALLOCATION_DELAY = 11
BUSY_EDGES = 32
DRAIN_EDGES = 31

GENERATORS = 8
PULSE_TAPS = 256
PULSE_CENTRE = 128
ZERO_PULSE = (0,) * PULSE_TAPS

# Every cycle enters the stages, valid or not, so the stream is run on over
# this many zero lines that are not valid and then cut back. That carries the
# tails of stage A pulses after the last line into stage B and into the
# neighbours of the last beat (16 lines of tail and one of neighbour).
TAIL_LINES = 64


@dataclass(frozen=True)
class CfrConfig:
    """Active CFR settings, with the pulse tables as 32-bit tap words."""
    stage_enable: tuple = (False, False)
    stage_threshold: tuple = (0x7FFF, 0x7FFF)
    clip_enable: bool = False
    clip_level: int = 0x7FFF
    stage_generators: tuple = (GENERATORS, GENERATORS)
    pulse: tuple = (ZERO_PULSE, ZERO_PULSE)

    @classmethod
    def from_dict(cls, entry):
        pulse = entry.get("pulse", (ZERO_PULSE, ZERO_PULSE))
        return cls(stage_enable=tuple(bool(v) for v in entry["stage_enable"]),
                   stage_threshold=tuple(int(v) for v in entry["stage_threshold"]),
                   clip_enable=bool(entry["clip_enable"]),
                   clip_level=int(entry["clip_level"]),
                   stage_generators=tuple(int(v) for v in entry.get("stage_generators", (8, 8))),
                   pulse=tuple(tuple(int(v) for v in table) for table in pulse))


# -----------------------------------------------------------------------------
# Pulse words
# -----------------------------------------------------------------------------
def pulse_words(taps):
    """Tap words (Q in bits [31:16], I in bits [15:0]) of complex integer taps."""
    taps = np.asarray(taps)
    re = np.real(taps).astype(np.int64)
    im = np.imag(taps).astype(np.int64)
    assert taps.size == PULSE_TAPS
    assert np.all((re >= -32768) & (re <= 32767) & (im >= -32768) & (im <= 32767))
    return tuple(int(w) for w in ((im & 0xFFFF) << 16) | (re & 0xFFFF))


def pulse_taps(words):
    """Signed I and Q of every tap word."""
    words = np.asarray(words, np.int64)
    re = ((words & 0xFFFF) ^ 0x8000) - 0x8000
    im = (((words >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
    return re, im


# -----------------------------------------------------------------------------
# Reciprocal square root and hard clip
# -----------------------------------------------------------------------------
def _rsqrt_entry(j):
    # round half up of 2^F sqrt(2^A / j), as floor((floor(2X) + 1) / 2)
    twice = math.isqrt((1 << (2 * RSQRT_TABLE_BITS + 2 + RSQRT_ADDR_BITS)) // j)
    return (twice + 1) >> 1


RSQRT_TABLE = np.array([_rsqrt_entry(j) if j >= (1 << (RSQRT_ADDR_BITS - 2)) else 0
                        for j in range((1 << RSQRT_ADDR_BITS) + 1)], dtype=np.int64)


def rsqrt(s, width=CLIP_RSQRT_BITS):
    """Root value W and shift e of the reciprocal square root of s > 0 of `width` bits."""
    s = np.asarray(s, dtype=np.int64)
    assert np.all(s > 0) and np.all(s < (np.int64(1) << width))
    _, exponent = np.frexp(s.astype(np.float64))
    msb = exponent.astype(np.int64) - 1
    e = (width - 1 - msb) >> 1
    n = s << (2 * e)
    j = n >> (width - RSQRT_ADDR_BITS)
    r = (n >> (width - RSQRT_ADDR_BITS - RSQRT_FRACTION_BITS)) & ((1 << RSQRT_FRACTION_BITS) - 1)
    v0 = RSQRT_TABLE[j]
    v1 = RSQRT_TABLE[j + 1]
    # the slope is negative and the spec floors toward minus infinity
    w = v0 + (((v1 - v0) * r) >> RSQRT_FRACTION_BITS)
    return w, e


def hard_clip(x, level):
    """Clip flat complex int samples to magnitude `level`; returns samples and clipped flags."""
    level = min(int(level), LEVEL_MAX)
    re = np.real(x).astype(np.int64)
    im = np.imag(x).astype(np.int64)
    s = re * re + im * im
    clipped = s > level * level
    out_re = re.copy()
    out_im = im.copy()
    if np.any(clipped):
        w, e = rsqrt(s[clipped])
        for part, out in ((re, out_re), (im, out_im)):
            p = (part[clipped] * level) << e
            y = (p * w + (np.int64(1) << 31)) >> 32
            out[clipped] = np.clip(y, -32768, 32767)
    return out_re + 1j * out_im, clipped


# -----------------------------------------------------------------------------
# Half-band interpolator
# -----------------------------------------------------------------------------
def interpolate(x):
    """Twice-rate half-band sequence z of flat complex int samples (zeros outside)."""
    re = np.real(x).astype(np.int64)
    im = np.imag(x).astype(np.int64)
    return _interpolate_parts(re, im)


def _interpolate_parts(re, im):
    count = re.size
    taps = len(HALFBAND)
    z_re = np.zeros(2 * count, np.int64)
    z_im = np.zeros(2 * count, np.int64)
    z_re[0::2] = re
    z_im[0::2] = im
    pad = taps
    for src, dst in ((re, z_re), (im, z_im)):
        padded = np.concatenate([np.zeros(pad, np.int64), src, np.zeros(pad, np.int64)])
        acc = np.zeros(count, np.int64)
        for k, h in enumerate(HALFBAND):
            acc += h * (padded[pad - k:pad - k + count] + padded[pad + 1 + k:pad + 1 + k + count])
        dst[1::2] = (acc + (1 << (HALFBAND_SHIFT - 1))) >> HALFBAND_SHIFT
    return z_re, z_im


# -----------------------------------------------------------------------------
# Cancellation weight
# -----------------------------------------------------------------------------
def weight(z_re, z_im, threshold):
    """Complex weight alpha of peaks with interpolated samples z over threshold T."""
    z_re = np.asarray(z_re, np.int64)
    z_im = np.asarray(z_im, np.int64)
    threshold = np.asarray(threshold, np.int64)
    s = z_re * z_re + z_im * z_im
    w, e = rsqrt(s, WEIGHT_RSQRT_BITS)
    k = threshold * w
    r = ((k << e) + (1 << 15)) >> 16
    c = np.maximum(0, (1 << 17) - r)
    alpha_re = (z_re * c + (1 << 16)) >> 17
    alpha_im = (z_im * c + (1 << 16)) >> 17
    return alpha_re, alpha_im


# -----------------------------------------------------------------------------
# Schedule of configuration applies
# -----------------------------------------------------------------------------
@dataclass
class Schedule:
    """Active settings over the edges of a stream.

    Edges are numbered like the transmit lines: edge i samples input line i.
    Apply k raises the drain request at edge drain[k], so that allocation is
    stopped at edges drain[k] + 1 to apply[k], and configs[k + 1] is active
    from edge apply[k] + 1 on.
    """
    configs: list
    drain: list = field(default_factory=list)
    apply: list = field(default_factory=list)

    def index(self, edges):
        return np.searchsorted(np.asarray(self.apply, np.int64), edges, side="left")

    def blocked(self, edges):
        edges = np.asarray(edges)
        out = np.zeros(edges.shape, bool)
        for d, a in zip(self.drain, self.apply):
            out |= (edges > d) & (edges <= a)
        return out

    def field(self, edges, getter):
        values = np.array([getter(c) for c in self.configs])
        return values[self.index(edges)]


def fixed(cfg):
    return Schedule(configs=[cfg])


# -----------------------------------------------------------------------------
# Stage and unit
# -----------------------------------------------------------------------------
@dataclass
class Allocation:
    stage: int
    line: int
    edge: int
    generator: int
    position: int
    alpha: complex


@dataclass
class StageResult:
    y_re: np.ndarray
    y_im: np.ndarray
    over: np.ndarray
    peaks: np.ndarray
    cancelled: np.ndarray
    dropped: np.ndarray
    allocations: list


def run_stage(stage, x_re, x_im, valid, schedule, lanes=4):
    """One cancellation stage over the flat stage input; counts are per input line."""
    lines = valid.size
    positions = 2 * lanes
    load = np.arange(lines) + STAGE_LOAD[stage]
    enable = schedule.field(load, lambda c: c.stage_enable[stage]) & valid
    threshold = schedule.field(load, lambda c: c.stage_threshold[stage]).astype(np.int64)

    z_re, z_im = _interpolate_parts(x_re, x_im)
    p = z_re * z_re + z_im * z_im
    limit = np.repeat(threshold * threshold, positions)
    over_flags = p > limit
    before = np.concatenate([[0], p[:-1]])
    after = np.concatenate([p[1:], [0]])
    peak_flags = over_flags & (p > before) & (p >= after) & np.repeat(enable, positions)
    over = np.where(enable, over_flags.reshape(lines, positions).sum(axis=1), 0)
    peaks = peak_flags.reshape(lines, positions).sum(axis=1)

    # largest peak of each beat, ties to the lowest position
    ranked = np.where(peak_flags, p, -1).reshape(lines, positions)
    best = np.argmax(ranked, axis=1)
    beats = np.flatnonzero(peaks > 0)
    positions_of = beats * positions + best[beats]
    alpha_re, alpha_im = weight(z_re[positions_of], z_im[positions_of], threshold[beats])

    edges = beats + STAGE_LOAD[stage] + ALLOCATION_DELAY
    allow = schedule.field(edges, lambda c: c.stage_enable[stage]) & ~schedule.blocked(edges)
    count = schedule.field(edges, lambda c: c.stage_generators[stage])
    regime = schedule.index(edges)

    tables = [pulse_taps(c.pulse[stage]) for c in schedule.configs]
    samples = x_re.size
    acc_re = np.zeros(samples + PULSE_TAPS, np.int64)
    acc_im = np.zeros(samples + PULSE_TAPS, np.int64)
    last = np.full(GENERATORS, -(1 << 40), np.int64)
    cancelled = np.zeros(lines, np.int64)
    allocations = []
    for index, beat in enumerate(beats.tolist()):
        edge = int(edges[index])
        if not allow[index]:
            continue
        free = [g for g in range(int(count[index])) if last[g] + BUSY_EDGES < edge]
        if not free:
            continue
        generator = free[0]
        last[generator] = edge
        cancelled[beat] = 1
        m = int(positions_of[index])
        a_re = int(alpha_re[index])
        a_im = int(alpha_im[index])
        allocations.append(Allocation(stage, beat, edge, generator, m, complex(a_re, a_im)))

        # taps of one phase on the samples n with 0 <= 2n - m + 128 <= 255
        first = -((PULSE_CENTRE - m) // 2)
        taps = 2 * first - m + PULSE_CENTRE
        h_re, h_im = tables[regime[index]]
        h_re = h_re[taps::2]
        h_im = h_im[taps::2]
        lo = max(first, 0)
        hi = min(first + h_re.size, samples)
        if hi <= lo:
            continue
        sel = slice(lo - first, hi - first)
        acc_re[lo:hi] += a_re * h_re[sel] - a_im * h_im[sel]
        acc_im[lo:hi] += a_re * h_im[sel] + a_im * h_re[sel]

    dropped = peaks.astype(np.int64) - cancelled
    y_re = np.clip(((x_re << 15) - acc_re[:samples] + (1 << 14)) >> 15, -32768, 32767)
    y_im = np.clip(((x_im << 15) - acc_im[:samples] + (1 << 14)) >> 15, -32768, 32767)
    return StageResult(y_re=y_re, y_im=y_im, over=over, peaks=peaks, cancelled=cancelled,
                       dropped=dropped, allocations=allocations)


@dataclass
class CfrResult:
    u: np.ndarray
    clipped: np.ndarray
    over: tuple
    peaks: tuple = ()
    cancelled: tuple = ()
    dropped: tuple = ()
    allocations: list = field(default_factory=list)
    stages: tuple = ()


def cfr_front(x, valid, cfg, lanes=4):
    """Actuator input u and per-beat counts from the gap-zeroed samples x.

    cfg is one configuration or a Schedule of applies. Counts are per input
    line and already restricted to valid beats and enabled sections.
    """
    schedule = cfg if isinstance(cfg, Schedule) else fixed(cfg)
    x = np.asarray(x, dtype=np.complex128)
    stream_lines = np.asarray(valid).size
    valid = np.concatenate([np.asarray(valid, bool), np.zeros(TAIL_LINES, bool)])
    x = np.concatenate([x, np.zeros(TAIL_LINES * lanes, np.complex128)])
    lines = valid.size
    re = np.real(x).astype(np.int64)
    im = np.imag(x).astype(np.int64)
    stages = []
    for stage in range(STAGES):
        result = run_stage(stage, re, im, valid, schedule, lanes)
        stages.append(result)
        re, im = result.y_re, result.y_im

    load = np.arange(lines) + CLIP_LOAD
    clip_on = schedule.field(load, lambda c: c.clip_enable)
    level = np.minimum(schedule.field(load, lambda c: c.clip_level), LEVEL_MAX)
    s = re * re + im * im
    samples_level = np.repeat(level, lanes).astype(np.int64)
    clipped = np.repeat(clip_on, lanes) & (s > samples_level * samples_level)
    out_re = re.copy()
    out_im = im.copy()
    if np.any(clipped):
        w, e = rsqrt(s[clipped])
        lvl = samples_level[clipped]
        for part, out in ((re, out_re), (im, out_im)):
            product = (part[clipped] * lvl) << e
            out[clipped] = np.clip((product * w + (np.int64(1) << 31)) >> 32, -32768, 32767)
    keep = np.repeat(valid, lanes)
    u = np.where(keep, out_re + 1j * out_im, 0)[:stream_lines * lanes]
    clipped = (clipped.reshape(-1, lanes) & valid[:, None])[:stream_lines]
    stages = [cut_stage(result, stream_lines, lanes) for result in stages]
    allocations = sorted(stages[0].allocations + stages[1].allocations, key=lambda a: (a.edge, a.stage))
    return CfrResult(u=u, clipped=clipped,
                     over=tuple(r.over for r in stages),
                     peaks=tuple(r.peaks for r in stages),
                     cancelled=tuple(r.cancelled for r in stages),
                     dropped=tuple(r.dropped for r in stages),
                     allocations=allocations,
                     stages=tuple(stages))


def cut_stage(result, lines, lanes):
    """A stage result cut back to the first lines of its stream."""
    samples = lines * lanes
    return StageResult(y_re=result.y_re[:samples], y_im=result.y_im[:samples],
                       over=result.over[:lines], peaks=result.peaks[:lines],
                       cancelled=result.cancelled[:lines], dropped=result.dropped[:lines],
                       allocations=[a for a in result.allocations if a.line < lines])


def apply_edge(allocations, drain):
    """Apply edge for a drain request raised at edge `drain`, from the allocations before it."""
    last = max((a.edge for a in allocations if a.edge <= drain), default=-(1 << 40))
    return max(drain + 1, last + DRAIN_EDGES + 1)


def resolve(x, valid, configs, drains):
    """Schedule with the apply edge of every drain edge, taken in order."""
    schedule = Schedule(configs=list(configs[:1]))
    for index, drain in enumerate(drains):
        front = cfr_front(x, valid, schedule)
        schedule = Schedule(configs=list(configs[:index + 2]),
                            drain=schedule.drain + [drain],
                            apply=schedule.apply + [apply_edge(front.allocations, drain)])
    return schedule
