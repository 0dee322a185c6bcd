# =============================================================================
# envelope.py : supply codes of the envelope path, bit-exact and float
# =============================================================================

import math
from dataclasses import dataclass, field
from fractions import Fraction

import numpy as np

from .cfr import CLIP_LOAD, LEVEL_MAX, cfr_front
from .stream import LANES

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
CODE_MAX        = 0xFFFF
CODE_BITS       = 16
SEGMENTS        = 64
MAGNITUDE_BITS  = 18
MAGNITUDE_ONE   = 1 << MAGNITUDE_BITS
SEGMENT_SHIFT   = 12
SEGMENT_SPAN    = 1 << SEGMENT_SHIFT
ROOT_FIRST      = 128
ROOT_LAST       = 512
FIR_COEFS       = 8
FIR_BITS        = 18
FIR_ONE         = 1 << 16
FILTER_SHIFT    = 14
FILTER_MIN      = -(1 << 23)
FILTER_MAX      = (1 << 23) - 1
WEIGHT_ONE      = 1 << 16
OUTPUT_SHIFT    = 22
DELAY_MIN       = -1024
DELAY_MAX       = 3072
DELAY_BITS      = 13
FILL_EDGES      = 48
LOOKAHEAD       = 7
SETTLE_EDGES    = 20
LOAD_EDGE       = 93
FILL_BEAT       = np.full(LANES, CODE_MAX, np.int64)

# groups of zero input kept on both sides of a run, enough for a lag of 48
# samples with the filter and the fractional taps behind it and a lead of 25
# samples ahead
PAD_LINES = 16

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------
SHADOW = {
    "ENV_ENABLE":     0x400,
    "ENV_CONST_CODE": 0x404,
    "ENV_BANK":       0x408,
    "ENV_DELAY":      0x40C,
    "ENV_FLOOR":      0x410,
    "ENV_CEILING":    0x414,
}
SHADOW.update({"ENV_FIR%d" % t: 0x420 + 4 * t for t in range(FIR_COEFS)})
ACTIVE_OFFSET = 0x200
TABLE_BASE = 0xD0000
TABLE_BANK_STRIDE = 0x100
STAT_BASE = 0x80000
STAT_COUNT_CLAMPED = STAT_BASE + 0x080 + 4 * 8


def table_address(bank, index):
    return TABLE_BASE + TABLE_BANK_STRIDE * bank + 4 * index


# -----------------------------------------------------------------------------
# Constant tables
# -----------------------------------------------------------------------------
def root_entry(j):
    # round(2^20 sqrt(j / 512)) half up, as floor((sqrt(2^33 j) + 1) / 2)
    return (math.isqrt(j << 33) + 1) >> 1


ROOT_TABLE = np.array([root_entry(j) for j in range(ROOT_FIRST, ROOT_LAST + 1)], np.int64)


def lagrange(mu):
    """Cubic Lagrange weights through the nodes -1, 0, 1 and 2 at mu."""
    return (-mu * (mu - 1) * (mu - 2) / 6,
            (mu + 1) * (mu - 1) * (mu - 2) / 2,
            -(mu + 1) * mu * (mu - 2) / 2,
            (mu + 1) * mu * (mu - 1) / 6)


def weight_row(phi):
    exact = lagrange(Fraction(phi, 64))
    row = [math.floor(value * WEIGHT_ONE + Fraction(1, 2)) for value in exact]
    row[1] = WEIGHT_ONE - row[0] - row[2] - row[3]
    return row


WEIGHT_TABLE = np.array([weight_row(phi) for phi in range(64)], np.int64)


# -----------------------------------------------------------------------------
# Shaping tables
# -----------------------------------------------------------------------------
def table_word(value, slope):
    assert 0 <= value <= CODE_MAX and -(1 << 15) <= slope < (1 << 15), (value, slope)
    return ((slope & 0xFFFF) << 16) | value


def word_parts(word):
    value = word & 0xFFFF
    slope = (word >> 16) & 0xFFFF
    return value, slope - ((slope & 0x8000) << 1)


def table_from_points(points):
    """Words of a continuous table through the codes at |u| = i / 64, i = 0 to 64."""
    points = [int(round(p)) for p in points]
    assert len(points) == SEGMENTS + 1
    return tuple(table_word(points[i], points[i + 1] - points[i]) for i in range(SEGMENTS))


RESET_TABLE = tuple(table_word(1024 * i, 1024) for i in range(SEGMENTS))


def table_arrays(words):
    parts = [word_parts(int(w)) for w in words]
    return (np.array([p[0] for p in parts], np.int64), np.array([p[1] for p in parts], np.int64))


# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
def signed(value, bits):
    value &= (1 << bits) - 1
    return value - ((value >> (bits - 1)) << bits)


@dataclass(frozen=True)
class EnvConfig:
    """Mode fields of the envelope path, as software writes them."""
    enable: bool = False
    const_code: int = CODE_MAX
    bank: int = 0
    delay: int = 0
    floor: int = 0
    ceiling: int = CODE_MAX
    fir: tuple = (FIR_ONE, 0, 0, 0, 0, 0, 0, 0)

    def check(self):
        assert DELAY_MIN <= self.delay <= DELAY_MAX, self.delay
        assert 0 <= self.const_code <= CODE_MAX and 0 <= self.floor <= CODE_MAX
        assert 0 <= self.ceiling <= CODE_MAX and self.bank in (0, 1)
        assert len(self.fir) == FIR_COEFS
        assert all(-(1 << (FIR_BITS - 1)) <= c < (1 << (FIR_BITS - 1)) for c in self.fir), self.fir
        return self

    def fields(self):
        """Register name and 32-bit write value of every field."""
        values = {
            "ENV_ENABLE":     int(self.enable),
            "ENV_CONST_CODE": self.const_code,
            "ENV_BANK":       self.bank,
            "ENV_DELAY":      self.delay & 0xFFFFFFFF,
            "ENV_FLOOR":      self.floor,
            "ENV_CEILING":    self.ceiling,
        }
        values.update({"ENV_FIR%d" % t: c & 0xFFFFFFFF for t, c in enumerate(self.fir)})
        return values

    @classmethod
    def from_dict(cls, entry):
        entry = dict(entry)
        entry["fir"] = tuple(int(c) for c in entry["fir"])
        entry["enable"] = bool(entry["enable"])
        return cls(**entry)


@dataclass(frozen=True)
class EnvRegime:
    """Settings that one group of v takes at its clip input edge."""
    env: EnvConfig = EnvConfig()
    clip_enable: bool = False
    clip_level: int = 0x7FFF
    table: tuple = RESET_TABLE


@dataclass
class EnvSchedule:
    """Regimes over the edges, numbered like the transmit lines.

    regimes[k + 1] is active from edge apply[k] + 1 on. A group of v whose
    input line is g takes its regime at its clip input edge g + CLIP_LOAD.
    """
    regimes: list = field(default_factory=lambda: [EnvRegime()])
    apply: list = field(default_factory=list)

    def index(self, edges):
        return np.searchsorted(np.asarray(self.apply, np.int64), edges, side="left")


@dataclass(frozen=True)
class Reset:
    """Reset sampled at edges first to edge0 - 1 and released at edge edge0."""
    first: int
    edge0: int


# -----------------------------------------------------------------------------
# Path
# -----------------------------------------------------------------------------
def root(s):
    """R(S) for S >= 0: the square root in units of 2^-18 of full scale."""
    s = np.asarray(s, np.int64)
    t = np.maximum(s, 1)
    msb = np.zeros(s.shape, np.int64)
    for step in (32, 16, 8, 4, 2, 1):
        above = t >= (np.int64(1) << step)
        msb += np.where(above, step, 0)
        t = np.where(above, t >> step, t)
    e = (31 - msb) >> 1
    n = s << (2 * e)
    j = (n >> 23) - ROOT_FIRST
    r = (n >> 11) & 4095
    j = np.clip(j, 0, ROOT_LAST - ROOT_FIRST - 1)
    w = ROOT_TABLE[j] + (((ROOT_TABLE[j + 1] - ROOT_TABLE[j]) * r) >> 12)
    return np.where(s > 0, w >> (1 + e), 0)


def magnitude(v, clip_on, level, exact=False):
    """a(n), the magnitude of u = clip(v) in units of 2^-18, clamped to 2^18."""
    re = np.real(v).astype(np.int64)
    im = np.imag(v).astype(np.int64)
    s = re * re + im * im
    level = np.minimum(level, LEVEL_MAX).astype(np.int64)
    s = np.where(clip_on, np.minimum(s, level * level), s)
    if exact:
        return np.minimum(8.0 * np.sqrt(s.astype(np.float64)), float(MAGNITUDE_ONE))
    return np.minimum(root(s), MAGNITUDE_ONE)


def shape(a, values, slopes, exact=False):
    """h(n) in units of 1/16 code, with the table row of every sample in values and slopes."""
    rows = np.arange(np.size(a))
    if exact:
        segment = np.minimum(np.floor(a / SEGMENT_SPAN), SEGMENTS - 1).astype(np.int64)
        fraction = a - SEGMENT_SPAN * segment
        return 16.0 * values[rows, segment] + slopes[rows, segment] * fraction / 256.0
    full = a >= MAGNITUDE_ONE
    segment = np.where(full, SEGMENTS - 1, a >> SEGMENT_SHIFT)
    fraction = np.where(full, SEGMENT_SPAN, a & (SEGMENT_SPAN - 1))
    return 16 * values[rows, segment] + ((slopes[rows, segment] * fraction) >> 8)


def filtered(h, fir, exact=False):
    """F over every position of h; the first and last seven positions are not valid."""
    count = h.size
    p = np.zeros(count, np.float64 if exact else np.int64)
    p[7:count - 7] = fir[0] * h[7:count - 7]
    for t in range(1, FIR_COEFS):
        p[7:count - 7] += fir[t] * (h[7 - t:count - 7 - t] + h[7 + t:count - 7 + t])
    if exact:
        return np.clip(p / 2.0 ** FILTER_SHIFT, FILTER_MIN, FILTER_MAX)
    return np.clip(p >> FILTER_SHIFT, FILTER_MIN, FILTER_MAX)


@dataclass
class EnvResult:
    codes: np.ndarray      # lines x 4, the code of every lane
    valid: np.ndarray      # tvalid of every line
    clamped: np.ndarray    # a lane clamped, counted by the statistics unit
    computed: np.ndarray   # the line carries computed codes, not reset or fill
    x: np.ndarray          # lines x 4, the rounded envelope before the clamp
    exact: np.ndarray = None  # lines x 4, the float path's code


def run(v, schedule, first_line=0, resets=(), exact=False):
    """Supply codes of output lines first_line to first_line + len(v) - 1.

    v holds the clip input of the same lines, four lanes a line, and is zero
    outside them. Output line k leaves with transmit output line k.
    """
    v = np.asarray(v, np.complex128).reshape(-1, LANES)
    lines = v.shape[0]
    base = first_line - PAD_LINES
    total = lines + 2 * PAD_LINES
    padded = np.zeros((total, LANES), np.complex128)
    padded[PAD_LINES:PAD_LINES + lines] = v
    line_of = np.arange(total) + base

    # no group of v that reaches the clip in or after a reset reaches the path
    for reset in resets:
        padded[(line_of >= reset.first - CLIP_LOAD) & (line_of <= reset.edge0)] = 0

    # settings of each group of v, and of each output group
    regime_of = schedule.index(line_of + CLIP_LOAD)
    regimes = schedule.regimes
    out_regime = np.concatenate([regime_of[LOOKAHEAD:], np.full(LOOKAHEAD, regime_of[-1])])

    clip_on = np.array([r.clip_enable for r in regimes])[regime_of]
    level = np.array([r.clip_level for r in regimes], np.int64)[regime_of]
    tables = [table_arrays(r.table) for r in regimes]
    values = np.stack([t[0] for t in tables])[np.repeat(regime_of, LANES)]
    slopes = np.stack([t[1] for t in tables])[np.repeat(regime_of, LANES)]
    flat = padded.ravel()
    a = magnitude(flat, np.repeat(clip_on, LANES), np.repeat(level, LANES), exact=exact)
    h = shape(a, values, slopes, exact=exact)

    # F(n) takes the filter of the output group of n, and G(n), the clamp and
    # the mode take the settings of that group, so the delay reads F values
    # that neighbouring groups filtered with their own coefficients
    first = PAD_LINES * LANES
    last = (PAD_LINES + lines) * LANES
    dtype = np.float64 if exact else np.int64
    sample_regime = np.repeat(out_regime, LANES)
    f = np.zeros(h.size, dtype)
    for index in np.unique(sample_regime).tolist():
        mine = sample_regime == index
        f[mine] = filtered(h, np.array(regimes[index].env.fir, np.int64), exact=exact)[mine]
    x = np.zeros(lines * LANES, dtype)
    codes = np.zeros(lines * LANES, dtype)
    clamped = np.zeros(lines * LANES, bool)
    sample_regime = sample_regime[first:last]
    for index in np.unique(sample_regime).tolist():
        env = regimes[index].env
        mine = np.flatnonzero(sample_regime == index)
        position = 64 * (mine + first) - env.delay
        m = position >> 6
        phi = position & 63
        weights = WEIGHT_TABLE[phi]
        g = np.zeros(mine.size, dtype)
        for t in range(4):
            g += weights[:, t] * f[m + t - 1]
        if exact:
            x[mine] = g / 2.0 ** OUTPUT_SHIFT
        else:
            x[mine] = (g + (1 << (OUTPUT_SHIFT - 1))) >> OUTPUT_SHIFT
        if env.enable:
            codes[mine] = np.minimum(np.maximum(x[mine], env.floor), env.ceiling)
            clamped[mine] = codes[mine] != x[mine]
        else:
            codes[mine] = env.const_code

    codes = codes.reshape(lines, LANES)
    x = x.reshape(lines, LANES)
    clamped = clamped.reshape(lines, LANES).any(axis=1)
    valid = np.ones(lines, bool)
    computed = np.ones(lines, bool)
    load = np.arange(lines) + first_line + LOAD_EDGE
    for reset in resets:
        held = (load >= reset.first) & (load < reset.edge0 + FILL_EDGES)
        valid &= ~((load >= reset.first) & (load < reset.edge0))
        computed &= ~held
    codes[~computed] = CODE_MAX
    clamped &= computed
    return EnvResult(codes=codes, valid=valid, clamped=clamped, computed=computed, x=x)


def run_exact(v, schedule, first_line=0, resets=()):
    """The integer path with the float path's codes beside it."""
    result = run(v, schedule, first_line, resets)
    result.exact = run(v, schedule, first_line, resets, exact=True).codes
    return result


def worst_error(codes, exact, computed):
    """Largest distance of the codes from the float path on computed lines, and its line."""
    error = np.abs(np.asarray(codes, np.float64) - exact).max(axis=1)
    error = np.where(computed, error, 0.0)
    line = int(np.argmax(error)) if error.size else 0
    return float(error.max()) if error.size else 0.0, line


# -----------------------------------------------------------------------------
# Clip input
# -----------------------------------------------------------------------------
def clip_input(valid, data, cfr):
    """v, the samples entering the hard clip, zero on lines without tvalid.

    cfr is a CFR configuration or a cfr.Schedule of applies.
    """
    valid = np.asarray(valid, bool)
    x = np.where(valid[:, None], np.asarray(data, np.complex128), 0).ravel()
    front = cfr_front(x, valid, cfr)
    stage = front.stages[-1]
    v = (stage.y_re + 1j * stage.y_im).reshape(-1, LANES)
    return np.where(valid[:, None], v, 0)


def idle_code(regime):
    """Code of every lane after a long stretch of zero input."""
    result = run(np.zeros((4, LANES)), EnvSchedule(regimes=[regime]))
    return result.codes[0]


# -----------------------------------------------------------------------------
# Stream files
# -----------------------------------------------------------------------------
def beat_hex(codes):
    """16 hexadecimal digits of tdata[63:0], lane 3 first."""
    return ["%04x%04x%04x%04x" % (c[3], c[2], c[1], c[0]) for c in np.asarray(codes, np.int64).tolist()]


def expect_lines(valid, codes, compare):
    lines = []
    for v, b, c in zip(np.asarray(valid).tolist(), beat_hex(codes), np.asarray(compare).tolist()):
        lines.append(("%d %s" % (int(v), b)) if c else "X")
    return lines


def read_dump(path):
    """index, tvalid and codes of every dumped beat, in the order written."""
    index, valid, codes = [], [], []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 3:
                continue
            value = int(fields[2], 16)
            index.append(int(fields[0]))
            valid.append(fields[1] == "1")
            codes.append([(value >> (16 * lane)) & 0xFFFF for lane in range(LANES)])
    return (np.array(index, np.int64), np.array(valid, bool),
            np.array(codes, np.int64).reshape(-1, LANES))

