# =============================================================================
# cfr_model.py : cycle model of the CFR unit from its specification
# =============================================================================

import math
from dataclasses import dataclass, field

LANES = 4
STAGE_CYCLES = 33
CLIP_CYCLES = 5
COUNT_MAX = (1 << 32) - 1
HALFBAND = (19989, -4676, 1294, -223)

RSQRT_A = 9
RSQRT_R = 8
RSQRT_F = 16
RSQRT_V = {j: int(math.floor(2.0 ** RSQRT_F * math.sqrt(2.0 ** RSQRT_A / j) + 0.5))
           for j in range(2 ** (RSQRT_A - 2), 2 ** RSQRT_A + 1)}

COUNTER_WORDS = {0x0000: "clip", 0x0004: "over_a", 0x0008: "over_b"}
EVENT_BITS = {"clip": 0, "over_a": 1, "over_b": 2}


def rsqrt(s, width):
    b = s.bit_length() - 1
    e = (width - 1 - b) >> 1
    n = s << (2 * e)
    j = n >> (width - RSQRT_A)
    r = (n >> (width - RSQRT_A - RSQRT_R)) % (1 << RSQRT_R)
    w = RSQRT_V[j] + ((RSQRT_V[j + 1] - RSQRT_V[j]) * r) // (1 << RSQRT_R)
    return w, e


def saturate16(v):
    return max(-32768, min(32767, v))


def clip_sample(i, q, enable, level):
    limit = min(level, 32767)
    s = i * i + q * q
    if not (enable and s > limit * limit):
        return (i, q), False
    w, e = rsqrt(s, 32)

    def scale(c):
        p = (c * limit) << e
        return saturate16((p * w + (1 << 31)) >> 32)

    return (scale(i), scale(q)), True


def halfband_odd(window):
    """window holds x(n-3) .. x(n+4) of one component."""
    acc = sum(h * (window[3 - k] + window[4 + k]) for k, h in enumerate(HALFBAND))
    return (acc + (1 << 14)) >> 15


def over_count(previous, current, following, threshold):
    """Interpolated samples of `current` whose squared magnitude exceeds T^2."""
    stream = list(previous) + list(current) + list(following)
    count = 0
    for lane in range(LANES):
        n = LANES + lane
        even = stream[n]
        odd = tuple(halfband_odd([stream[m][c] for m in range(n - 3, n + 5)])
                    for c in range(2))
        for z in (even, odd):
            if z[0] * z[0] + z[1] * z[1] > threshold * threshold:
                count += 1
    return count


ZERO_GROUP = ((0, 0),) * LANES


@dataclass
class Beat:
    valid: bool = False
    data: tuple = ZERO_GROUP
    enable: bool = False
    threshold: int = 0


@dataclass
class Inputs:
    rst_n: int = 0
    valid: int = 0
    data: tuple = ZERO_GROUP
    stage_enable: tuple = (0, 0)
    stage_threshold: tuple = (0, 0)
    clip_enable: int = 0
    clip_level: int = 0
    req: int = 0
    write: int = 0
    addr: int = 0


@dataclass
class Outputs:
    tx_ready: int
    out_valid: int
    out_data: tuple
    ack: int
    err: int
    rdata: int
    events: int


@dataclass
class CfrModel:
    tx_ready: int = 0
    in_reg: Beat = field(default_factory=Beat)
    lines: list = field(default_factory=lambda: [[Beat() for _ in range(STAGE_CYCLES)]
                                                 for _ in range(2)])
    over_pipe: list = field(default_factory=lambda: [[0] * 8 for _ in range(2)])
    clip_pipe: list = field(default_factory=lambda: [(False, ZERO_GROUP, 0)] * CLIP_CYCLES)
    counters: dict = field(default_factory=lambda: {k: 0 for k in EVENT_BITS})
    ack: int = 0
    err: int = 0
    rdata: int = 0
    events: int = 0

    def reset(self):
        self.__init__()

    def edge(self, x: Inputs) -> Outputs:
        if not x.rst_n:
            self.reset()
            return self.outputs()

        # counts reaching the counters at this edge
        inc = {"over_a": self.over_pipe[0][-1], "over_b": self.over_pipe[1][-1],
               "clip": self.clip_pipe[1][2]}

        # window access
        word = x.addr & ~3
        mapped = word in COUNTER_WORDS
        self.ack = x.req
        self.err = int(bool(x.req and not mapped))
        self.rdata = self.counters[COUNTER_WORDS[word]] if (x.req and not x.write and mapped) else 0
        cleared = COUNTER_WORDS[word] if (x.req and x.write and mapped) else None
        self.events = 0
        for name, value in inc.items():
            base = 0 if name == cleared else self.counters[name]
            self.counters[name] = min(base + value, COUNT_MAX)
            if value:
                self.events |= 1 << EVENT_BITS[name]

        # clip, computed when the beat enters it
        leaving_b = self.lines[1][-1]
        clipped_group = []
        clipped = 0
        for i, q in leaving_b.data:
            y, hit = clip_sample(i, q, x.clip_enable, x.clip_level)
            clipped_group.append(y)
            clipped += int(hit and leaving_b.valid)
        data = tuple(clipped_group) if leaving_b.valid else ZERO_GROUP
        self.clip_pipe = [(leaving_b.valid, data, clipped)] + self.clip_pipe[:-1]

        # stages
        leaving_a = self.lines[0][-1]
        entering = [self.in_reg, leaving_a]
        for s in range(2):
            src = entering[s]
            beat = Beat(src.valid, src.data, bool(x.stage_enable[s]), x.stage_threshold[s])
            self.lines[s] = [beat] + self.lines[s][:-1]
            line = self.lines[s]
            probe = line[1]
            count = 0
            if probe.valid and probe.enable:
                count = over_count(line[2].data, probe.data, line[0].data, probe.threshold)
            self.over_pipe[s] = [count] + self.over_pipe[s][:-1]

        # input register
        accept = bool(x.valid and self.tx_ready)
        self.in_reg = Beat(accept, x.data if accept else ZERO_GROUP)
        self.tx_ready = 1
        return self.outputs()

    def outputs(self) -> Outputs:
        valid, data, _ = self.clip_pipe[-1]
        return Outputs(self.tx_ready, int(valid), data, self.ack, self.err, self.rdata,
                       self.events)
