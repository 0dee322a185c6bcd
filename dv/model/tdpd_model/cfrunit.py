# =============================================================================
# cfrunit.py : cycle model of the CFR unit and its window
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from . import cfr

LANES = 4
STAGE_CYCLES = cfr.STAGE_LOAD[1] - cfr.STAGE_LOAD[0]
CLIP_CYCLES = 5
COUNT_MAX = cfr.COUNTER_MAX
PULSE_TAPS = cfr.PULSE_TAPS
PULSE_CENTRE = cfr.PULSE_CENTRE
GENERATORS = cfr.GENERATORS
BUSY_EDGES = cfr.BUSY_EDGES
DRAIN_EDGES = cfr.DRAIN_EDGES

COUNTER_WORDS = {0x0000: "clip", 0x0004: "over_a", 0x0008: "over_b",
                 0x000C: "peak_a", 0x0010: "cancel_a", 0x0014: "drop_a",
                 0x0018: "peak_b", 0x001C: "cancel_b", 0x0020: "drop_b"}
EVENT_BITS = {"clip": 0, "over_a": 1, "over_b": 2, "drop_a": 3, "drop_b": 4}
STAGE_NAMES = ("a", "b")
PULSE_BASE = (0x1000, 0x2000)

# edges after the load edge of beat e
FOUND_AT = 6
ALLOCATE_AT = cfr.ALLOCATION_DELAY


def clip_sample(i, q, enable, level):
    """One sample through the hard clip, and whether it was clipped."""
    if not enable:
        return (i, q), False
    out, clipped = cfr.hard_clip(np.array([complex(i, q)]), level)
    return (int(out[0].real), int(out[0].imag)), bool(clipped[0])


def cancel_weight(z, threshold):
    """Complex weight alpha = z (1 - T / |z|) of a peak, exact integers."""
    alpha_re, alpha_im = cfr.weight(np.array([z[0]]), np.array([z[1]]), np.array([threshold]))
    return int(alpha_re[0]), int(alpha_im[0])


def saturate16(v):
    return max(-32768, min(32767, v))


def tap_of(word):
    i = word & 0xFFFF
    q = (word >> 16) & 0xFFFF
    return (i - (1 << 16) if i & 0x8000 else i, q - (1 << 16) if q & 0x8000 else q)


def over_count(previous, current, following, threshold):
    """Interpolated samples of `current` whose squared magnitude exceeds T^2."""
    return sum(1 for z in interpolate(previous, current, following)
               if magnitude(z) > threshold * threshold)


ZERO_GROUP = ((0, 0),) * LANES


@dataclass
class Beat:
    valid: bool = False
    data: tuple = ZERO_GROUP
    enable: bool = False
    threshold: int = 0
    edge: int = 0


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
    stage_generators: tuple = (8, 8)
    drain_req: int = 0
    wdata: int = 0
    wstrb: int = 0


@dataclass
class Outputs:
    tx_ready: int
    out_valid: int
    out_data: tuple
    ack: int
    err: int
    rdata: int
    events: int
    drained: int


def interpolate(previous, current, following):
    """The eight interpolated samples of `current`, positions 0 to 7."""
    stream = np.array(list(previous) + list(current) + list(following), dtype=np.int64)
    z_re, z_im = cfr._interpolate_parts(stream[:, 0], stream[:, 1])
    first = 2 * LANES
    return [(int(z_re[n]), int(z_im[n])) for n in range(first, first + 2 * LANES)]


def magnitude(z):
    return z[0] * z[0] + z[1] * z[1]


def search(before, current, after, threshold):
    """Peaks of one beat: list of positions, and the largest one or None."""
    mags = [magnitude(z) for z in current]
    left = [before] + mags[:-1]
    right = mags[1:] + [after]
    peaks = [d for d in range(8)
             if mags[d] > threshold * threshold and mags[d] > left[d] and mags[d] >= right[d]]
    best = None
    for d in peaks:
        if best is None or mags[d] > mags[best]:
            best = d
    return peaks, best


class StageState:
    """Peak allocation, generators and pulse sums of one stage."""

    def __init__(self):
        self.line = [Beat() for _ in range(STAGE_CYCLES)]
        self.over_pipe = [0] * 8
        self.found_at = {}
        self.winner_at = {}
        self.counts_at = {}
        self.allocated = [None] * GENERATORS
        self.sums = {}

    def busy(self, edge):
        """Generators busy in the cycle before `edge`."""
        return [a is not None and a + 1 <= edge <= a + BUSY_EDGES for a in self.allocated]

    def playing(self, edge):
        """Some generator was allocated at one of the 31 edges up to `edge`."""
        return any(a is not None and edge - DRAIN_EDGES < a <= edge for a in self.allocated)


@dataclass
class CfrModel:
    tx_ready: int = 0
    edge_count: int = 0
    in_reg: Beat = field(default_factory=Beat)
    stages: list = field(default_factory=lambda: [StageState(), StageState()])
    clip_pipe: list = field(default_factory=lambda: [(False, ZERO_GROUP, 0)] * CLIP_CYCLES)
    counters: dict = field(default_factory=lambda: {k: 0 for k in COUNTER_WORDS.values()})
    tables: list = field(default_factory=lambda: [[0] * PULSE_TAPS for _ in range(2)])
    table_reply: tuple = None
    ack: int = 0
    err: int = 0
    rdata: int = 0
    events: int = 0
    drained: int = 1
    stats: dict = field(default_factory=lambda: {"cancelled": [0, 0], "dropped": [0, 0],
                                                 "max_busy": [0, 0], "drain_cycles": 0,
                                                 "refused": 0, "table_writes": 0,
                                                 "table_reads": 0, "playing_at_reset": 0})

    def reset(self):
        edge_count = self.edge_count
        stats = self.stats
        if any(any(st.busy(edge_count)) for st in self.stages):
            stats["playing_at_reset"] += 1
        self.__init__()
        self.edge_count = edge_count
        self.stats = stats
        # the zero beats held after reset keep their place in the sample stream
        for st in self.stages:
            for j, beat in enumerate(st.line):
                beat.edge = edge_count - j

    def edge(self, x: Inputs) -> Outputs:
        k = self.edge_count = self.edge_count + 1
        if not x.rst_n:
            self.reset()
            return self.outputs()

        # counts reaching the counters at this edge
        inc = {"over_a": self.stages[0].over_pipe[-1], "over_b": self.stages[1].over_pipe[-1],
               "clip": self.clip_pipe[1][2]}
        for s, st in enumerate(self.stages):
            name = STAGE_NAMES[s]
            inc["peak_" + name] = st.found_at.pop(k, 0)
            cancelled, dropped = st.counts_at.pop(k, (0, 0))
            inc["cancel_" + name] = cancelled
            inc["drop_" + name] = dropped

        # window access
        word = x.addr & 0xFFFC
        reply = self.table_reply
        self.table_reply = None
        self.ack = 0
        self.err = 0
        self.rdata = 0
        cleared = None
        if reply is not None:
            stage, tap, write, value = reply
            self.ack = 1
            if write:
                self.tables[stage][tap] = value
            else:
                self.rdata = value
        if x.req:
            table = [s for s in range(2) if PULSE_BASE[s] <= word < PULSE_BASE[s] + 4 * PULSE_TAPS]
            if table:
                s = table[0]
                tap = (word - PULSE_BASE[s]) >> 2
                if x.stage_enable[s] or any(self.stages[s].busy(k)):
                    self.ack = 1
                    self.err = 1
                    self.stats["refused"] += 1
                else:
                    old = self.tables[s][tap]
                    if x.write:
                        merged = 0
                        for b in range(4):
                            src = x.wdata if (x.wstrb >> b) & 1 else old
                            merged |= src & (0xFF << (8 * b))
                        self.table_reply = (s, tap, True, merged)
                        self.stats["table_writes"] += 1
                    else:
                        self.table_reply = (s, tap, False, old)
                        self.stats["table_reads"] += 1
            else:
                mapped = word in COUNTER_WORDS
                self.ack = 1
                self.err = int(not mapped)
                if mapped and not x.write:
                    self.rdata = self.counters[COUNTER_WORDS[word]]
                if mapped and x.write:
                    cleared = COUNTER_WORDS[word]
        self.events = 0
        for name, value in inc.items():
            base = 0 if name == cleared else self.counters[name]
            self.counters[name] = min(base + value, COUNT_MAX)
            if value and name in EVENT_BITS:
                self.events |= 1 << EVENT_BITS[name]

        # allocation
        for s, st in enumerate(self.stages):
            winner = st.winner_at.pop(k, None)
            if winner is None:
                continue
            e, d, z, mag, threshold, found = winner
            chosen = None
            if x.stage_enable[s] and not x.drain_req:
                busy = st.busy(k)
                for g in range(min(x.stage_generators[s], GENERATORS)):
                    if not busy[g]:
                        chosen = g
                        break
            if chosen is None:
                st.counts_at[k + 1] = (0, found)
                self.stats["dropped"][s] += found
                continue
            st.counts_at[k + 1] = (1, found - 1)
            self.stats["cancelled"][s] += 1
            self.stats["dropped"][s] += found - 1
            st.allocated[chosen] = k
            alpha = cancel_weight(z, threshold)
            m = 8 * e + d
            for t in range(m % 2, PULSE_TAPS, 2):
                hi, hq = tap_of(self.tables[s][t])
                n = (t + m - PULSE_CENTRE) // 2
                acc = st.sums.setdefault(n, [0, 0])
                acc[0] += alpha[0] * hi - alpha[1] * hq
                acc[1] += alpha[0] * hq + alpha[1] * hi
            self.stats["max_busy"][s] = max(self.stats["max_busy"][s], sum(st.busy(k + 1)))

        # clip, computed when the beat enters it
        leaving = []
        for st in self.stages:
            beat = st.line[-1]
            group = []
            for lane, (i, q) in enumerate(beat.data):
                acc = st.sums.pop(4 * beat.edge + lane, None)
                if acc is not None:
                    i = saturate16(((i << 15) - acc[0] + (1 << 14)) >> 15)
                    q = saturate16(((q << 15) - acc[1] + (1 << 14)) >> 15)
                group.append((i, q))
            leaving.append(Beat(beat.valid, tuple(group)))
        leaving_b = leaving[1]
        clipped_group = []
        clipped = 0
        for i, q in leaving_b.data:
            y, hit = clip_sample(i, q, x.clip_enable, x.clip_level)
            clipped_group.append(y)
            clipped += int(hit and leaving_b.valid)
        data = tuple(clipped_group) if leaving_b.valid else ZERO_GROUP
        self.clip_pipe = [(leaving_b.valid, data, clipped)] + self.clip_pipe[:-1]

        # stages
        entering = [self.in_reg, leaving[0]]
        for s, st in enumerate(self.stages):
            src = entering[s]
            beat = Beat(src.valid, src.data, bool(x.stage_enable[s]), x.stage_threshold[s], k)
            st.line = [beat] + st.line[:-1]
            line = st.line
            probe = line[1]
            count = 0
            if probe.valid and probe.enable:
                count = over_count(line[2].data, probe.data, line[0].data, probe.threshold)
            st.over_pipe = [count] + st.over_pipe[:-1]
            if probe.valid and probe.enable:
                # the last odd sample of the beat before needs this beat's samples
                before = interpolate(line[3].data, line[2].data, probe.data)[7]
                current = interpolate(line[2].data, probe.data, line[0].data)
                after = line[0].data[0]
                peaks, best = search(magnitude(before), current, magnitude(after),
                                     probe.threshold)
                if peaks:
                    e = probe.edge
                    st.found_at[e + FOUND_AT] = len(peaks)
                    z = current[best]
                    st.winner_at[e + ALLOCATE_AT] = (e, best, z, magnitude(z), probe.threshold,
                                                     len(peaks))

        self.drained = int(not any(st.playing(k) for st in self.stages))
        if x.drain_req and not self.drained:
            self.stats["drain_cycles"] += 1

        # input register
        accept = bool(x.valid and self.tx_ready)
        self.in_reg = Beat(accept, x.data if accept else ZERO_GROUP)
        self.tx_ready = 1
        return self.outputs()

    def outputs(self) -> Outputs:
        valid, data, _ = self.clip_pipe[-1]
        return Outputs(self.tx_ready, int(valid), data, self.ack, self.err, self.rdata,
                       self.events, self.drained)
