# =============================================================================
# statcheck.py : statistics reads of a case replayed against the model
# =============================================================================

import os
from dataclasses import dataclass

import numpy as np

from . import actuator, envelope, regmap, stat, transmit
from .case import Window as case_window, env_schedule_from
from .stream import LANES, parse_lines, read_stream

CHECKS = {"stat_reads", "stat_ccdf", "stat_trip", "stat_oob", "stat_oob_fall", "stat_straddle",
          "stat_saturated"}
# comment of every spectrum run of the out-of-band estimate, followed by its label
OOB_LABEL = "out-of-band estimate, "

CFR_DELAY = 72
OUT_DELAY = transmit.LATENCY
SAT_EDGES = (19, 21)
CLIP_EDGE = 70
# the clamped-code counter takes a supply beat loaded at edge e at edge e + 1
ENV_CLAMP_EDGES = (1, 1)
COUNTER_INDICES = range(stat.COUNT_ENV_CLAMPED + 1)
# the trip flag clears at the edge after the clear command completes
CLEAR_TRIP_EDGES = (1, 1)
# With the supervisor stopped and no CFR stage allocating peaks, the apply
# edge D follows the edge X that completes the apply command by two edges,
# and the applied values are first used at edge D + 1.
APPLY_FIRST_USE = 3
# Reads of the supervisor counters taken within this many cycles of a
# statistics counter read are compared with it.
PAIR_CYCLES = 64


@dataclass
class Transfer:
    write: bool
    setup: int
    done: int
    addr: int
    data: int
    release: int
    line0: int

    @property
    def take(self):
        """Edge at which the unit takes the transfer, counted from reset release."""
        return self.setup + 1 + (self.setup == self.release) - self.release


def read_transfers(path):
    transfers = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 7 or fields[0] not in "rw":
                raise ValueError("bad line in %s: %r" % (path, line))
            transfers.append(Transfer(fields[0] == "w", int(fields[1]), int(fields[2]), int(fields[3], 16),
                                      int(fields[4], 16), int(fields[5]), int(fields[6])))
    return transfers


# -----------------------------------------------------------------------------
# Taps by edge
# -----------------------------------------------------------------------------
@dataclass
class Taps:
    """Groups of the four taps at every testbench edge from 0 on."""
    valid: list
    data: list
    power: list
    saturation_edges: list
    clip_edges: list
    obs_known: np.ndarray = None
    stages_enabled: bool = False
    env_clamps: object = None

    def require(self, tap, lo, hi):
        """Fail when the observation tap is read at an edge that was not recorded."""
        if tap == stat.TAP_OBS and not np.all(self.obs_known[lo:hi]):
            raise ValueError("observation tap read at edges %d to %d, which obs_record.txt does not cover"
                             % (lo, hi - 1))


def read_obs_record(path):
    """Edges, valid flags and groups of the observation beats recorded by the testbench.

    A beat with an unknown valid or data bit is left out, so that a tap read
    of its edge fails.
    """
    edges = []
    lines = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 3 or not fields[0].isdigit():
                raise ValueError("bad line in %s: %r" % (path, line))
            if fields[1] not in ("0", "1") or not all(c in "0123456789abcdef" for c in fields[2].lower()):
                continue
            edges.append(int(fields[0]))
            lines.append(fields[1] + " " + fields[2])
    valid, data, _ = parse_lines(lines)
    return np.array(edges, np.int64), valid, data


def obs_tap(record, length, resets):
    """Observation tap per testbench edge: a beat counts when tvalid is high out of reset.

    tready is high whenever the block is out of reset, so the reset ranges
    stand for it, as they do for the transmit input tap.
    """
    valid = np.zeros(length, bool)
    data = np.zeros((length, LANES), np.complex128)
    known = np.zeros(length, bool)
    if record is None:
        return valid, data, known
    edges, beat_valid, beats = record
    keep = (edges >= 0) & (edges < length)
    edges, beat_valid, beats = edges[keep], beat_valid[keep], beats[keep]
    for low, release in resets:
        beat_valid = beat_valid & ~((edges >= low) & (edges <= release))
    valid[edges] = beat_valid
    data[edges] = np.where(beat_valid[:, None], beats, 0)
    known[edges] = True
    return valid, data, known


def owners(lines, windows, context):
    """Regime index of every line, and the lines near a switch whose regime is open."""
    owner = np.zeros(lines, np.int64)
    open_lines = np.zeros(lines, bool)
    for index, window in enumerate(windows):
        owner[window.hi:] = index + 1
        open_lines[max(0, window.lo - context[0]):window.hi + context[1]] = True
    return owner, open_lines


@dataclass
class EnvClamps:
    """Load edges of the clamped supply beats of the model, and the edges the model covers."""
    edges: np.ndarray
    first: int
    last: int

    def counts(self, clear, edge):
        """Clamped beats counted from edge clear to edge.

        Counts that reach outside the modelled beats are left open (None).
        """
        if clear + ENV_CLAMP_EDGES[0] < self.first or edge + ENV_CLAMP_EDGES[1] > self.last:
            return None
        return {int(np.sum((self.edges + shift >= clear) & (self.edges + shift <= edge)))
                for shift in range(ENV_CLAMP_EDGES[0], ENV_CLAMP_EDGES[1] + 1)}


def env_clamps(meta, arrays, line0):
    """Clamped supply beats of the model, None without a supply model."""
    if "env" not in meta:
        return None
    schedule, resets = env_schedule_from(meta)
    first = meta["env"]["first_line"]
    result = envelope.run(arrays["env_v"], schedule, first_line=first, resets=resets)
    load = line0 + first + envelope.LOAD_EDGE
    return EnvClamps(edges=load + np.flatnonzero(result.clamped), first=load,
                     last=load + len(result.clamped) - 1)


def build_taps(regimes, windows, context, arrays, dump, line0, resets, last_edge, record=None):
    """Tap groups per testbench edge.

    The output tap is the dump itself. The input tap holds the beats that were
    taken, which are the stream's beats outside reset, and the CFR tap is the
    model's actuator input of those beats under the regime of each line.
    Saturation and clip events of lines whose regime is open are possible
    events only.
    """
    tx_valid = np.asarray(arrays["valid"], bool)
    tx_data = np.asarray(arrays["data"])
    lines = len(tx_valid)
    d_valid, d_data, _ = dump
    length = max(line0 + max(lines, len(d_valid)) + OUT_DELAY + 8, last_edge)
    line_edges = np.arange(line0, line0 + lines)

    taken = tx_valid.copy()
    for low, release in resets:
        taken &= ~((line_edges >= low) & (line_edges <= release))
    x = transmit.gap_zeroed(taken, tx_data)
    owner, open_lines = owners(lines, windows, context)
    u = np.zeros((lines, LANES), np.complex128)
    saturated = np.zeros(lines, bool)
    clipped = np.zeros(lines, bool)
    for index, regime in enumerate(regimes):
        mine = owner == index
        result = transmit.run(taken, tx_data, regime)
        u[mine] = result.actuator_in[mine]
        saturated[mine] = np.any(result.saturated, axis=1)[mine]
        clipped[mine] = np.any(result.clipped, axis=1)[mine]
        saturated |= open_lines & np.any(result.saturated, axis=1)
        clipped |= open_lines & np.any(result.clipped, axis=1)

    valid = [np.zeros(length, bool) for _ in range(stat.TAPS)]
    data = [np.zeros((length, LANES), np.complex128) for _ in range(stat.TAPS)]
    valid[stat.TAP_INPUT][line0:line0 + lines] = taken
    data[stat.TAP_INPUT][line0:line0 + lines] = x
    valid[stat.TAP_CFR][line0 + CFR_DELAY:line0 + CFR_DELAY + lines] = taken
    data[stat.TAP_CFR][line0 + CFR_DELAY:line0 + CFR_DELAY + lines] = np.where(taken[:, None], u, 0)
    count = min(len(d_valid), length - line0 - OUT_DELAY)
    valid[stat.TAP_OUTPUT][line0 + OUT_DELAY:line0 + OUT_DELAY + count] = d_valid[:count]
    data[stat.TAP_OUTPUT][line0 + OUT_DELAY:line0 + OUT_DELAY + count] = \
        np.where(d_valid[:count, None], d_data[:count], 0)
    valid[stat.TAP_OBS], data[stat.TAP_OBS], obs_known = obs_tap(record, length, resets)
    power = [stat.group_power(v, d) for v, d in zip(valid, data)]

    def events(flags, first, last):
        lines_with = np.flatnonzero(flags & taken)
        return [(line0 + int(n) + first, line0 + int(n) + last, not open_lines[n]) for n in lines_with]

    return Taps(valid, data, power,
                saturation_edges=events(saturated, CFR_DELAY + SAT_EDGES[0], CFR_DELAY + SAT_EDGES[1]),
                clip_edges=events(clipped, CLIP_EDGE, CLIP_EDGE), obs_known=obs_known,
                stages_enabled=any(any(r.cfr.stage_enable) for r in regimes))


# -----------------------------------------------------------------------------
# Replay of one reset segment
# -----------------------------------------------------------------------------
class Segment:
    """Statistics unit from one reset release on, edges counted from that release."""

    def __init__(self, taps, release, cfg, transfers, horizon, supervised=False, applies=()):
        self.supervised = supervised
        commands = [t for t in transfers if t.write and t.addr == regmap.COMMAND and t.data & regmap.COMMAND_APPLY]
        if applies and (supervised or taps.stages_enabled):
            # a drain or a supervisor away from the safe point delays the apply edge
            raise ValueError("logged applies need the supervisor stopped and both CFR stages "
                             "disabled to place their apply edge")
        if applies and len(commands) != len(applies):
            raise ValueError("%d logged apply commands for %d statistics applies"
                             % (len(commands), len(applies)))
        self.changes = [(t.done - release + APPLY_FIRST_USE, t.done - release + APPLY_FIRST_USE, change)
                        for t, change in zip(commands, applies)]
        self.taps = taps
        self.release = release
        self.cfg = cfg
        self.transfers = sorted(transfers, key=lambda t: t.take)
        self.horizon = horizon
        self.power = [p[release:release + horizon] for p in taps.power]
        self._spectrum()
        self._counters()
        self.timelines = [Timeline(self, edges) for edges in self._apply_edges()]
        self.timeline = self.timelines[0]

    def _apply_edges(self):
        """First edge of use of every logged apply, one replay."""
        return [[first for first, _, _ in self.changes]]

    def cfg_at(self, edge):
        """Configuration in force at edge, None while a logged apply may still be taking effect."""
        cfg = self.cfg
        for low, high, change in self.changes:
            if edge >= high:
                cfg = change
            elif edge >= low:
                return None
        return cfg

    def group(self, tap, edges):
        """Valid flags and samples of the groups of a slice of edges."""
        edges = slice(self.release + edges.start, self.release + edges.stop)
        self.taps.require(tap, edges.start, edges.stop)
        return self.taps.valid[tap][edges], self.taps.data[tap][edges]

    def writes(self, address):
        return [t for t in self.transfers if t.write and t.addr == address]

    # spectrum -----------------------------------------------------------------
    def _spectrum(self):
        averages = stat.MAX_AVERAGES // 2
        commands = []
        for t in self.transfers:
            if t.write and t.addr == regmap.STAT_CONTROL:
                commands.append((t.take, t.data))
            elif t.write and t.addr == regmap.STAT_FFT_AVERAGES:
                commands.append((t.take, None, t.data))
        self.runs = []
        self.spec_running = []
        self.undecided_spectrum = []
        running_since = None
        averages_at = [(0, stat.MAX_AVERAGES // 2)]
        for command in commands:
            if command[1] is None:
                averages_at.append((command[0], command[2]))
        intervals = []
        for edge, data in [c for c in commands if c[1] is not None]:
            if data & regmap.STAT_CONTROL_SPEC_STOP and running_since is not None:
                intervals.append((running_since, edge))
                running_since = None
            if data & regmap.STAT_CONTROL_SPEC_START and running_since is None:
                running_since = edge
        if running_since is not None:
            intervals.append((running_since, self.horizon))
        self.spec_intervals = intervals
        for start, stop in intervals:
            first = (start // stat.SNAPSHOT_PERIOD + 1) * stat.SNAPSHOT_PERIOD
            j0 = first
            while True:
                averages = self._averages(averages_at, j0)
                snapshots = [j0 + stat.SNAPSHOT_PERIOD * i for i in range(1 << averages)]
                last = snapshots[-1]
                delta = stat.schedule_shift(self._snapshot_r(last))
                replace = last + stat.TRANSFORM_DONE + delta
                publish = last + stat.PUBLISH_DELAY + delta
                if replace + stat.SNAPSHOT_GROUPS > self.horizon:
                    break
                if stop < publish:
                    # a stop as the last snapshot starts, or between its
                    # transform and the publish, has no stated outcome
                    if stop == last or stop >= replace:
                        self.undecided_spectrum.append((stop, publish))
                    break
                self.runs.append(self._run(snapshots, averages, replace, publish))
                j0 = last + stat.SNAPSHOT_PERIOD

    @staticmethod
    def _averages(averages_at, edge):
        return [value for at, value in averages_at if at <= edge][-1]

    def _snapshot_r(self, j0):
        """r of a snapshot that starts at j0, 0 while an apply may still be taking effect."""
        cfg = self.cfg_at(j0)
        return 0 if cfg is None else stat.decimated_tap(cfg.fft_tap, cfg.obs_decimation)

    def _run(self, snapshots, averages, replace, publish):
        configs = [self.cfg_at(j0) for j0 in snapshots]
        if None in configs:
            return {"last": snapshots[-1], "replace": replace, "publish": publish, "open": True}
        re = np.zeros((len(snapshots), stat.FFT_POINTS), np.int64)
        im = np.zeros_like(re)
        for index, j0 in enumerate(snapshots):
            tap = stat.tap_code(configs[index].fft_tap)
            r = stat.decimated_tap(tap, configs[index].obs_decimation)
            valid, data = self.group(tap, slice(j0, j0 + stat.snapshot_span(r)))
            samples = stat.snapshot_samples(valid, data, r)
            re[index] = samples.real.astype(np.int64)
            im[index] = samples.imag.astype(np.int64)
        result = stat.run_result(stat.bin_power(re, im), averages)
        carriers, oob = stat.carrier_powers(result, configs[-1].ranges())
        return {"last": snapshots[-1], "replace": replace, "publish": publish, "bins": result,
                "carriers": carriers, "oob": oob, "averages": averages, "open": False}

    def published(self, edge, waits=False):
        """Runs published by edge; a bin read in the replacement interval waits for the new run."""
        done = [run for run in self.runs if run["publish"] <= edge]
        if waits:
            done += [run for run in self.runs if run["replace"] <= edge < run["publish"]]
        return done

    def spectrum_undecided(self, edge):
        return any(lo <= edge <= hi for lo, hi in self.undecided_spectrum)

    def running(self, edge):
        return int(any(start <= edge < stop for start, stop in self.spec_intervals))

    # counters -----------------------------------------------------------------
    def _counters(self):
        """(edge, value) at which each counter was cleared or preset, reset first."""
        self.counter_bases = {i: [(0, 0)] for i in COUNTER_INDICES}
        for t in self.writes(regmap.STAT_COUNTER_CLEAR):
            for i in COUNTER_INDICES:
                if t.data >> i & 1:
                    self.counter_bases[i].append((t.take, 0))
        for i in COUNTER_INDICES:
            for t in self.writes(regmap.address("STAT_COUNT", i)):
                self.counter_bases[i].append((t.take, t.data))
            self.counter_bases[i].sort()

    def counter(self, index, edge):
        clear, base = [entry for entry in self.counter_bases[index] if entry[0] <= edge][-1]
        if index == stat.COUNT_TRIPS:
            counted = self.decided(lambda timeline: timeline.trips_counted(clear, edge))
        elif index == stat.COUNT_ACT_SATURATED:
            counted = self._count_events(self.taps.saturation_edges, clear, edge)
        elif index == stat.COUNT_CFR_CLIPPED:
            counted = self._count_events(self.taps.clip_edges, clear, edge)
        elif index == stat.COUNT_ENV_CLAMPED:
            clamps = self.taps.env_clamps
            counts = None if clamps is None else clamps.counts(clear + self.release, edge + self.release)
            values = None if counts is None else {min(base + c, stat.COUNT_MAX) for c in counts}
            return values.pop() if values and len(values) == 1 else None
        elif index == stat.COUNT_CFR_DROPPED and self.taps.stages_enabled:
            # the edge of a dropped peak is the CFR unit's, and is not replayed
            counted = None
        elif index == stat.COUNT_CFR_DROPPED or not self.supervised:
            # no CFR stage is enabled, so neither stage drops a peak, and the
            # supervisor's events need a running supervisor
            counted = 0
        else:
            counted = None
        return None if counted is None else min(base + counted, stat.COUNT_MAX)

    def decided(self, value_of, histogram=False):
        """The value that every replayed apply edge gives, or None when they differ.

        A histogram value is taken once for every distinct histogram replay.
        """
        timelines = self.timelines
        if histogram:
            timelines = list({timeline.hist_signature(): timeline for timeline in timelines}.values())
        values = {value_of(timeline) for timeline in timelines}
        return values.pop() if len(values) == 1 else None

    def _count_events(self, events, clear, edge):
        """The count when every placement of the events inside their edge ranges gives one count."""
        if not events:
            return 0
        low, high, sure = (np.array(column) for column in zip(*events))
        low = low - self.release
        high = high - self.release
        least = int(np.sum(sure & (low >= clear) & (high <= edge)))
        most = int(np.sum((high >= clear) & (low <= edge)))
        return least if least == most else None



class Timeline:
    """Meters, trip and histogram of a segment with its applies at one set of edges."""

    def __init__(self, segment, apply_edges):
        self.segment = segment
        self.transfers = segment.transfers
        self.horizon = segment.horizon
        self.release = segment.release
        self.taps = segment.taps
        self.cfg = segment.cfg
        changes = [(edge, change) for edge, (_, _, change) in zip(apply_edges, segment.changes)]
        self.window_log2 = stat.schedule(self.horizon, self.cfg.window_log2,
                                         [(e, c.window_log2) for e, c in changes])
        self.trip_level = stat.schedule(self.horizon, self.cfg.trip_level, [(e, c.trip_level) for e, c in changes])
        self.hist_tap = stat.schedule(self.horizon, stat.tap_code(self.cfg.hist_tap),
                                      [(e, stat.tap_code(c.hist_tap)) for e, c in changes])
        self.obs_decimation = stat.schedule(self.horizon, self.cfg.obs_decimation,
                                            [(e, c.obs_decimation) for e, c in changes])
        self.windows = stat.meter_schedule(segment.power[stat.TAP_OUTPUT], self.window_log2)
        stacked = np.stack(segment.power)
        hist_power = stacked[self.hist_tap, np.arange(self.horizon)]
        self.hist_windows = stat.meter_schedule(hist_power, self.window_log2)

        # the tap meter counts per ADC sample where tap 3 and r > 0 hold at the closing edge
        close = self.hist_windows.close
        decimated = np.where(self.hist_tap[close] == stat.TAP_OBS, self.obs_decimation[close], 0)
        if np.any(decimated):
            sums = np.diff(np.concatenate([[0], np.cumsum(np.asarray(hist_power, np.int64))[close]]))
            log2 = np.maximum(2, self.window_log2[close])
            self.hist_windows = stat.Windows(close=close, mean=stat.scale_hist_mean(sums, log2, decimated))
        self._trip()
        self._histogram()

    def hist_group(self, edges):
        """Valid flags and samples of the histogram tap over a slice of edges, tap by edge."""
        taps = self.hist_tap[edges]
        valid = np.zeros(len(taps), bool)
        data = np.zeros((len(taps), LANES), np.complex128)
        for tap in np.unique(taps):
            mine = taps == tap
            tap_valid, tap_data = self.segment.group(int(tap), edges)
            valid[mine] = tap_valid[mine]
            data[mine] = tap_data[mine]
        return valid, data

    def hist_signature(self):
        """Everything the histogram reads depend on, apart from the meters."""
        if not hasattr(self, "_signature"):
            taps = [self.hist_tap[first:last + 1].tobytes() for first, last, _ in self.hist_ranges]
            self._signature = (tuple(self.hist_events), tuple(self.hist_reference), tuple(self.hist_ranges),
                               tuple(taps))
        return self._signature

    # trip ---------------------------------------------------------------------
    def _trip(self):
        clears = [t for t in self.transfers if t.write and t.addr == regmap.COMMAND
                  and t.data & regmap.COMMAND_CLEAR_TRIP]
        self.trip_variants = []
        for delay in CLEAR_TRIP_EDGES:
            edges = [t.done - self.release + delay for t in clears]
            self.trip_variants.append((stat.trip_sets(self.windows, self.trip_level, edges), edges))

    def trip(self, edge):
        values = {stat.trip_flag(sets, clears, edge) for sets, clears in self.trip_variants}
        return values.pop() if len(values) == 1 else None

    def trips_counted(self, clear, edge):
        values = {sum(1 for s in sets if clear <= s <= edge) for sets, _ in self.trip_variants}
        return values.pop() if len(values) == 1 else None

    # histogram ----------------------------------------------------------------
    def _histogram(self):
        """State changes and counted edge ranges from the commands."""
        self.hist_events = [(0, stat.CLEARING), (stat.HIST_CLEAR_CYCLES - 1, stat.STOPPED)]
        self.hist_reference = [(0, 0)]
        self.hist_ranges = []
        self.hist_clears = [0]
        base = regmap.address("STAT_HIST", 0)
        self.hist_presets = [(t.take, (t.addr - base) // 4 if t.addr != regmap.STAT_HIST_TOTAL else None, t.data)
                             for t in self.transfers if t.write and (t.addr == regmap.STAT_HIST_TOTAL
                                                                     or base <= t.addr < base + 4 * stat.HIST_BINS)]
        state = stat.CLEARING
        clear_end = stat.HIST_CLEAR_CYCLES - 1
        held_start = False
        pending = []
        for t in self.transfers:
            if t.write and t.addr == regmap.STAT_CONTROL:
                pending.append((t.take, t.data))
        pending.append((self.horizon, 0))
        counting_from = None

        def begin(edge):
            later = self.hist_windows.close[self.hist_windows.close > edge]
            if not len(later):
                self.hist_events.append((edge, stat.WAITING))
                return None
            close = int(later[0])
            opened = int(self.hist_windows.close[self.hist_windows.close < close][-1]) + 1 \
                if np.any(self.hist_windows.close < close) else 0
            for tap in np.unique(self.hist_tap[opened:close + 1]):
                self.taps.require(int(tap), self.release + opened, self.release + close + 1)
            mean = int(self.hist_windows.mean[self.hist_windows.close == close][0])
            reference = mean if mean else 1
            self.hist_events.append((edge, stat.WAITING))
            self.hist_events.append((close, stat.COUNTING))
            self.hist_reference.append((close + stat.REFERENCE_DELAY, reference))
            return close, reference

        active = None
        for edge, data in pending:
            if state == stat.CLEARING and edge >= clear_end:
                state = stat.STOPPED
                if held_start:
                    held_start = False
                    active = begin(clear_end)
                    state = stat.WAITING
            if active is not None and state == stat.WAITING and edge > active[0]:
                state = stat.COUNTING
                counting_from = active
            if data & regmap.STAT_CONTROL_HIST_CLEAR:
                if state == stat.COUNTING:
                    self.hist_ranges.append((counting_from[0] + 1, edge, counting_from[1]))
                state = stat.CLEARING
                clear_end = edge + stat.HIST_CLEAR_CYCLES
                self.hist_clears.append(edge)
                self.hist_events.append((edge, stat.CLEARING))
                self.hist_events.append((clear_end, stat.STOPPED))
                active = None
                held_start = False
            if data & regmap.STAT_CONTROL_HIST_STOP and state in (stat.WAITING, stat.COUNTING):
                if state == stat.COUNTING:
                    self.hist_ranges.append((counting_from[0] + 1, edge, counting_from[1]))
                state = stat.STOPPED
                active = None
                self.hist_events.append((edge, stat.STOPPED))
            if data & regmap.STAT_CONTROL_HIST_START:
                if state == stat.STOPPED:
                    active = begin(edge)
                    state = stat.WAITING
                elif state == stat.CLEARING:
                    held_start = True
        if state == stat.COUNTING:
            self.hist_ranges.append((counting_from[0] + 1, self.horizon, counting_from[1]))
        self.hist_events.sort(key=lambda e: e[0])

    def hist_state(self, edge):
        state = stat.CLEARING
        for at, value in self.hist_events:
            if at <= edge:
                state = value
        return state

    def _counted(self):
        """Edge and bin of every counted sample, in edge order, computed once."""
        if not hasattr(self, "_samples"):
            edges, bins = [np.zeros(0, np.int64)], [np.zeros(0, np.int64)]
            for first, last, reference in self.hist_ranges:
                valid, data = self.hist_group(slice(first, last + 1))
                power = stat.sample_power(data)
                group_edges = np.repeat(np.arange(first, last + 1)[:, None], LANES, axis=1)
                edges.append(group_edges[valid].ravel())
                bins.append(stat.hist_bin(power[valid], reference).ravel())
            self._samples = np.concatenate(edges), np.concatenate(bins)
        return self._samples

    def hist_counts(self, edge, lag=0):
        """Bins and total after edge, of the groups sampled up to edge - lag.

        A clear zeroes every count and a preset sets one, and each counts on
        from the groups sampled after it.
        """
        sample_edges, sample_bins = self._counted()
        limit = edge - lag
        start = np.full(stat.HIST_BINS, max(c for c in self.hist_clears if c <= edge), np.int64)
        base = np.zeros(stat.HIST_BINS, np.int64)
        total_start, total_base = int(start[0]), 0
        for at, index, value in self.hist_presets:
            if at > edge:
                continue
            if index is None:
                if at > total_start:
                    total_start, total_base = at, value
            elif at > start[index]:
                start[index], base[index] = at, value
        live = (sample_edges > start[sample_bins]) & (sample_edges <= limit)
        bins = np.minimum(base + np.bincount(sample_bins[live], minlength=stat.HIST_BINS), stat.COUNT_MAX)
        counted = int(np.sum((sample_edges > total_start) & (sample_edges <= limit)))
        return bins, min(total_base + counted, stat.COUNT_MAX)

    def reference(self, edge):
        return [value for at, value in self.hist_reference if at <= edge][-1]


# -----------------------------------------------------------------------------
# Expected value of one read
# -----------------------------------------------------------------------------
def expected(segment, transfer, high_bits):
    """Expected read data, or None when the spec leaves it open at that edge."""
    edge = transfer.take - 1
    addr = transfer.addr
    runs = segment.published(edge)
    last_run = runs[-1] if runs else None
    if last_run is not None and last_run["open"] and addr != regmap.STAT_SPECTRUM_COUNT and addr != regmap.STAT_STATUS:
        return None
    if addr == regmap.STAT_STATUS:
        if segment.spectrum_undecided(edge):
            return None

        def status(timeline):
            trip = timeline.trip(edge)
            return None if trip is None else (trip | timeline.hist_state(edge) << regmap.STAT_STATUS_HIST_STATE_SHIFT)
        value = segment.decided(status)
        return None if value is None else value | segment.running(edge) << 1 | int(bool(runs)) << 2
    if addr == regmap.STAT_POWER:
        return segment.decided(lambda timeline: stat.power_register(timeline.windows, edge))
    if addr == regmap.STAT_HIST_REFERENCE:
        return segment.decided(lambda timeline: timeline.reference(edge), histogram=True)
    if addr == regmap.STAT_FFT_AVERAGES:
        writes = [t for t in segment.writes(addr) if t.take <= edge]
        return writes[-1].data & 0xF if writes else stat.MAX_AVERAGES // 2
    if addr == regmap.STAT_SPECTRUM_COUNT:
        return None if segment.spectrum_undecided(edge) else len(runs) & 0xFFFFFFFF
    if addr in [regmap.STAT_CARRIER_POWER0 + 4 * c for c in range(4)] or addr == regmap.STAT_OOB_POWER:
        if segment.spectrum_undecided(edge):
            return None
        if last_run is None:
            value = 0
        elif addr == regmap.STAT_OOB_POWER:
            value = last_run["oob"]
        else:
            value = last_run["carriers"][(addr - regmap.STAT_CARRIER_POWER0) // 4]
        high_bits[0] = value >> 32
        return value & 0xFFFFFFFF
    if addr == regmap.STAT_RESULT_HIGH:
        return high_bits[0]
    if addr == regmap.STAT_HIST_TOTAL:
        # a read while stopped waits for the last adds, any other sees them eight edges late
        def total(timeline):
            stopped = timeline.hist_state(edge) in (stat.STOPPED, stat.CLEARING)
            return timeline.hist_counts(edge, 0 if stopped else stat.HIST_ADD_DELAY)[1]
        return segment.decided(total, histogram=True)
    if regmap.address("STAT_SPECTRUM", 0) <= addr <= regmap.address("STAT_SPECTRUM", stat.FFT_POINTS - 1):
        if segment.spectrum_undecided(edge):
            return None
        runs = segment.published(edge, waits=True)
        if runs and runs[-1]["open"]:
            return None
        return int(runs[-1]["bins"][(addr - regmap.address("STAT_SPECTRUM", 0)) // 4]) if runs else 0
    if regmap.address("STAT_HIST", 0) <= addr <= regmap.address("STAT_HIST", stat.HIST_BINS - 1):
        index = (addr - regmap.address("STAT_HIST", 0)) // 4
        return segment.decided(lambda timeline: int(timeline.hist_counts(edge)[0][index]), histogram=True)
    if regmap.address("STAT_COUNT", 0) <= addr <= regmap.address("STAT_COUNT", COUNTER_INDICES[-1]):
        return segment.counter((addr - regmap.address("STAT_COUNT", 0)) // 4, edge)
    return None


def as_config(entry):
    return stat.StatConfig(**dict(entry, carrier_bins=tuple(entry["carrier_bins"])))


def segments(meta, arrays, regimes, outdir):
    """One replayed segment per reset release with its transfers, and the edge of line 0."""
    transfers = read_transfers(os.path.join(outdir, "reads.txt"))
    dump = read_stream(os.path.join(outdir, "dump.txt"))
    line0 = max(t.line0 for t in transfers)
    releases = sorted({t.release for t in transfers})
    resets = [(release - length, release) for release, length in zip(releases[1:], meta.get("stat_resets", []))]
    last = max(t.done for t in transfers) + 16
    windows = [case_window(**w) for w in meta["windows"]]
    record_path = os.path.join(outdir, "obs_record.txt")
    record = read_obs_record(record_path) if os.path.exists(record_path) else None
    taps = build_taps(regimes, windows, meta["context"], arrays, dump, line0, resets, last, record)
    taps.env_clamps = env_clamps(meta, arrays, line0)
    # a case at R > 1 names its decimation once for every configuration
    decimation = meta.get("obs_decimation", 0)
    configs = [as_config(dict(c, obs_decimation=c.get("obs_decimation") or decimation))
               for c in meta["stat_config"]]
    built = []
    for index, release in enumerate(releases):
        mine = [t for t in transfers if t.release == release]
        cfg = configs[min(index, len(configs) - 1)]
        applies = [as_config(dict(c, obs_decimation=c.get("obs_decimation") or decimation))
                   for c in meta.get("stat_applies", [])] if index == 0 else []
        segment = Segment(taps, release, cfg, mine, len(taps.power[0]) - release,
                          meta.get("stat_supervised", False), applies)
        built.append((segment, mine))
    return built, line0


SUPERVISOR_PAIRS = {stat.COUNT_COMMITS: "SUP_COMMITS", stat.COUNT_ROLLBACKS: "SUP_ROLLBACKS",
                    stat.COUNT_FREEZES: "SUP_FREEZES"}


def supervisor_pairs(transfers):
    """A statistics counter of supervisor events against the supervisor's own count read next to it.

    This is a consistency check of two registers that count one event source,
    not a model prediction, and it holds only while no clear intervenes.
    """
    failures = []
    for index, name in SUPERVISOR_PAIRS.items():
        address = regmap.address("STAT_COUNT", index)
        for t in transfers:
            if t.write or t.addr != address:
                continue
            partner = [p for p in transfers if not p.write and p.addr == regmap.NAMES[name]
                       and 0 < p.setup - t.setup <= PAIR_CYCLES]
            if partner and partner[0].data != t.data:
                failures.append("STAT_COUNT%d reads %d, %s next to it %d" % (index, t.data, name, partner[0].data))
    return failures


def replay(built):
    """(checked, undecided, failures, summary) of the logged statistics reads."""
    checked = 0
    undecided = 0
    failures = []
    summary = {}
    for index, (segment, mine) in enumerate(built):
        high_bits = [0]
        for t in mine:
            if t.write or not regmap.WIN_STAT <= t.addr < regmap.WIN_STAT + 0x10000:
                continue
            want = expected(segment, t, high_bits)
            if want is None:
                undecided += 1
                continue
            checked += 1
            if want != t.data:
                failures.append("read %05x at edge %d: %08x, expected %08x" % (t.addr, t.take, t.data, want))
        failures += supervisor_pairs(mine)
        summary["runs %d" % index] = len(segment.runs)
        summary["trips %d" % index] = len(segment.timeline.trip_variants[0][0])
    return checked, undecided, failures, summary


# -----------------------------------------------------------------------------
# CCDF of the histogram against the measured PAPR
# -----------------------------------------------------------------------------
CCDF_PROBABILITY = 1e-4
CCDF_TOLERANCE_DB = 0.2


def ccdf(built):
    """PAPR at 1e-4 from the first run's bins as read, against NumPy on the counted samples."""
    segment, mine = built[0]
    timeline = segment.timeline
    if not timeline.hist_ranges:
        return False, "no histogram run"
    first, last, reference = timeline.hist_ranges[0]
    stop = last + 1
    bins = np.zeros(stat.HIST_BINS, np.int64)
    seen = set()
    base = regmap.address("STAT_HIST", 0)
    for t in mine:
        if not t.write and base <= t.addr < base + 4 * stat.HIST_BINS and t.take > stop and len(seen) < 256:
            index = (t.addr - base) // 4
            if index not in seen:
                bins[index] = t.data
                seen.add(index)
    if len(seen) < stat.HIST_BINS:
        return False, "only %d bins of the first run were read" % len(seen)

    valid, data = timeline.hist_group(slice(first, last + 1))
    power = stat.sample_power(data[valid]).ravel().astype(np.float64)
    if bins.sum() != power.size:
        return False, "bins hold %d samples, %d were counted" % (bins.sum(), power.size)

    # the 1e-4 point lies inside the last level step whose tail is above 1e-4
    tail = np.cumsum(bins[::-1])[::-1] / bins.sum()
    step = int(np.flatnonzero(tail > CCDF_PROBABILITY)[-1])
    offset_db = 10 * np.log10(reference / power.mean())
    hist_papr = stat.level_db(step - 0.5) + offset_db
    numpy_papr = 10 * np.log10(np.quantile(power, 1 - CCDF_PROBABILITY) / power.mean())
    message = ("PAPR at 1e-4 from the bins %.2f dB, from NumPy %.2f dB, R %.2f dB from the mean of %d samples"
               % (hist_papr, numpy_papr, offset_db, power.size))
    return abs(hist_papr - numpy_papr) <= CCDF_TOLERANCE_DB, message


# -----------------------------------------------------------------------------
# Output gain around each trip
# -----------------------------------------------------------------------------
# A group that leaves at edge Y is scaled with the gain held at edge Y - 3,
# the value of the step taken at edge Y - 4.
GAIN_EDGE = OUT_DELAY - 4


def gain_matches(actuator_out, out_valid, out_data, candidates):
    """Per candidate gain and line: the dump line is that gain applied to the model's Y.

    Lines that are not valid or whose Y is zero say nothing and match every gain.
    """
    silent = ~out_valid | np.all(actuator_out == 0, axis=1)
    matches = np.zeros((len(candidates), len(out_valid)), bool)
    for index, gain in enumerate(candidates):
        scaled = actuator.apply_gain(actuator_out, gain)
        matches[index] = np.all(scaled == out_data, axis=1) | silent
    return matches


def gain_law(length, start, events, floor, step):
    """Gain after every edge from the ramp commands (edge, down) of the Actuator section."""
    gain = np.full(length, actuator.UNITY_GAIN, np.int64)
    g = actuator.UNITY_GAIN
    down = False
    commands = {}
    for edge, is_down in events:
        commands[edge] = commands.get(edge, False) or is_down
    target_floor = min(floor, actuator.UNITY_GAIN)
    for edge in range(start, length):
        if edge in commands:
            down = commands[edge]
        target = target_floor if down else actuator.UNITY_GAIN
        if g > target:
            g = max(target, g - step)
        elif g < target:
            g = min(target, g + step)
        gain[edge] = g
    return gain


def trip_ramps(meta, regimes, outdir, built, line0):
    """Ramp down after every trip and up after every clear, each exact and within the case limit."""
    plan = meta["stat_trip"]
    floor, step, limit = plan["floor"], plan["step"], plan["limit"]
    segment, mine = built[0]
    sets, _ = segment.timeline.trip_variants[0]
    clears = [t.done for t in mine if t.write and t.addr == regmap.COMMAND and t.data & regmap.COMMAND_CLEAR_TRIP]
    if not sets:
        return False, "the model saw no trip"
    if len(sets) != plan["trips"]:
        return False, "the model saw %d trips, the case plans %d" % (len(sets), plan["trips"])

    dump = read_stream(os.path.join(outdir, "dump.txt"))
    out_valid, out_data, _ = dump
    arrays = np.load(os.path.join(outdir, "model.npz"))
    result = transmit.run(arrays["valid"], arrays["data"], regimes[0])
    lines = min(len(out_valid), len(result.actuator_out))
    steps = range((actuator.UNITY_GAIN - floor) // step + 2)
    candidates = sorted({max(floor, actuator.UNITY_GAIN - step * i) for i in steps}
                        | {min(actuator.UNITY_GAIN, floor + step * i) for i in steps})
    matches = gain_matches(result.actuator_out[:lines], out_valid[:lines], out_data[:lines], candidates)
    column = {g: i for i, g in enumerate(candidates)}
    edges_of_lines = line0 + np.arange(lines) + GAIN_EDGE
    length = int(edges_of_lines[-1]) + 1
    if len(built) > 1:
        # a reset ends the ramps of the first segment
        reset_low = built[1][0].release - meta["stat_resets"][0]
        lines = int(np.sum(edges_of_lines < reset_low - OUT_DELAY))
        edges_of_lines = edges_of_lines[:lines]
        matches = matches[:, :lines]

    nominal = sorted([(segment.release + e, True) for e in sets] + [(d, False) for d in clears])
    chosen = []
    latencies = []
    for index, (edge, is_down) in enumerate(nominal):
        following = nominal[index + 1][0] if index + 1 < len(nominal) else length
        lines_in = (edges_of_lines >= edge) & (edges_of_lines < following)
        found = None
        for latency in range(limit + 1):
            law = gain_law(length, line0, chosen + [(edge + latency, is_down)], floor, step)
            wanted = law[edges_of_lines[lines_in]]
            if np.all(matches[[column.get(int(g), 0) for g in wanted], np.flatnonzero(lines_in)]
                      & np.isin(wanted, candidates)):
                found = latency
                break
        if found is None:
            return False, "no ramp %s within %d cycles of edge %d matches the dump" % (
                "down" if is_down else "up", limit, edge)
        chosen.append((edge + found, is_down))
        latencies.append(found)

    law = gain_law(length, line0, chosen, floor, step)
    wanted = law[edges_of_lines]
    if not np.all(matches[[column[int(g)] for g in wanted], np.arange(lines)]):
        return False, "the gain of some lines differs from the ramps"
    ramp = -(-(actuator.UNITY_GAIN - floor) // step)
    message = ("%d trips, first steps %s cycles after the flag sets or the clear completes, %d steps to the floor"
               % (len(sets), latencies, ramp))
    specified = [stat.RAMP_DOWN_DELAY if is_down else stat.RAMP_UP_DELAY for _, is_down in nominal]
    if latencies != specified:
        return False, message + ", specified %s" % specified
    return True, message


# -----------------------------------------------------------------------------
# Out-of-band estimate of a closed-loop case
# -----------------------------------------------------------------------------
def oob_runs(outdir):
    """Each logged spectrum run replayed on the lines of its snapshots.

    Only the snapshot lines are read, from the dump for the output tap and
    from the recorded observation beats for the observation tap, so the check
    suits the long closed-loop cases. The statistics configuration is the one
    the case applied before its cold start.
    """
    from . import loopcheck

    transfers = read_transfers(os.path.join(outdir, "reads.txt"))
    taps = [t.data for t in transfers if t.write and t.addr == regmap.STAT_FFT_TAP]
    if not taps:
        return False, "the spectrum tap was not logged", []
    tap = stat.tap_code(taps[-1])
    decimations = [t.data for t in transfers if t.write and t.addr == regmap.OBS_DECIMATION]
    r = stat.decimated_tap(tap, decimations[-1] & 0x3 if decimations else 0)
    if tap == stat.TAP_OBS:
        path = os.path.join(outdir, "obs_record.txt")
        if not os.path.exists(path):
            return False, "no observation record", []
        edges, record_valid, record_data = read_obs_record(path)
        position = {int(e): i for i, e in enumerate(edges)}
    elif tap == stat.TAP_OUTPUT:
        dump = loopcheck.dump_map(outdir)
        if dump is None:
            return False, "no dump", []
    else:
        return False, "tap %d is not replayed here" % tap, []
    averages = [t.data for t in transfers if t.write and t.addr == regmap.STAT_FFT_AVERAGES]
    averages = averages[-1] if averages else stat.MAX_AVERAGES // 2
    starts = [t for t in transfers if t.write and t.addr == regmap.STAT_CONTROL
              and t.data & regmap.STAT_CONTROL_SPEC_START]
    if not starts:
        return False, "no spectrum run was started", []
    bins = [t.data for t in transfers if t.write and t.addr == regmap.STAT_CARRIER_BIN0]
    if not bins:
        return False, "the carrier range was not logged", []
    ranges = [(bins[-1] & 0xFF, bins[-1] >> 8 & 0xFF)]
    figures = []
    failures = []
    for index, start in enumerate(starts):
        first = (start.take // stat.SNAPSHOT_PERIOD + 1) * stat.SNAPSHOT_PERIOD
        snapshots = [first + stat.SNAPSHOT_PERIOD * i for i in range(1 << averages)]
        re = np.zeros((len(snapshots), stat.FFT_POINTS), np.int64)
        im = np.zeros_like(re)
        for row, j0 in enumerate(snapshots):
            if tap == stat.TAP_OBS:
                rows = [position.get(start.release + j0 + g) for g in range(stat.snapshot_span(r))]
                if None in rows:
                    return False, "observation beats of a snapshot were not recorded", []
                valid, data = record_valid[rows], record_data[rows]
                samples = stat.snapshot_samples(valid, data, r)
            else:
                line = start.release + j0 - start.line0 - OUT_DELAY
                valid, data, known = loopcheck.dump_lines(dump, line, line + stat.SNAPSHOT_GROUPS)
                if not np.all(known):
                    return False, "dump lines of a snapshot are missing or unknown", []
                samples = np.where(valid[:, None], data, 0).ravel()
            re[row] = samples.real.astype(np.int64)
            im[row] = samples.imag.astype(np.int64)
        result = stat.run_result(stat.bin_power(re, im), averages)
        carriers, oob = stat.carrier_powers(result, ranges)
        following = starts[index + 1].take if index + 1 < len(starts) else None
        reads = [t for t in transfers if not t.write and t.take > start.take
                 and (following is None or t.take < following)]
        seen = {}
        for t, high in zip(reads, reads[1:]):
            if t.addr in (regmap.STAT_CARRIER_POWER0, regmap.STAT_OOB_POWER) and high.addr == regmap.STAT_RESULT_HIGH:
                seen[t.addr] = t.data | high.data << 32
        want = {regmap.STAT_CARRIER_POWER0: carriers[0], regmap.STAT_OOB_POWER: oob}
        if seen != want:
            failures.append("run %d: read %s, model %s" % (index, seen, want))
        figures.append(10 * np.log10(oob / carriers[0]) if oob and carriers[0] else float("nan"))
    with open(os.path.join(outdir, "cmd.txt")) as handle:
        labels = [line.split(OOB_LABEL, 1)[1].strip() for line in handle if OOB_LABEL in line]
    named = list(zip(labels, figures))
    text = ", ".join("%s %.1f dB" % item for item in named)
    if failures:
        return False, "; ".join(failures), named
    where = "observation input" if tap == stat.TAP_OBS else "block output"
    return True, "out-of-band to carrier power at the %s: %s" % (where, text), named


def oob_fall(meta, outdir):
    """The out-of-band to carrier power of the last run lies the case's limit below the first."""
    limit = meta.get("loop", {}).get("oob_fall_db")
    if limit is None:
        return False, "the case gives no limit for the fall"
    ok, message, named = oob_runs(outdir)
    if not ok:
        return False, "the runs do not replay: " + message
    if len(named) < 2:
        return False, "%d run(s) logged, two are needed" % len(named)
    fall = named[0][1] - named[-1][1]
    return fall >= limit, "%s %.2f dB, %s %.2f dB, fall %.2f dB (at least %.1f dB required)" % (
        named[0][0], named[0][1], named[-1][0], named[-1][1], fall, limit)


# -----------------------------------------------------------------------------
# Windows that hold a change of the meter window
# -----------------------------------------------------------------------------
def straddles(meta, built):
    """Meter window changes whose straddling window was read and decided.

    The straddling window is the one that holds the earliest edge of the
    apply. A read of STAT_POWER between its load and the next load, whose
    value every replayed apply edge agrees on, shows the window that an
    apply in mid-window closes.
    """
    segment, mine = built[0]
    windows = segment.timeline.windows
    previous = segment.cfg
    seen = []
    for low, _, change in segment.changes:
        if change.log2_window == previous.log2_window:
            previous = change
            continue
        previous = change
        later = np.flatnonzero(windows.close >= low)
        if len(later) < 2:
            seen.append(False)
            continue
        close, following = int(windows.close[later[0]]), int(windows.close[later[1]])
        reads = [t for t in mine if not t.write and t.addr == regmap.STAT_POWER
                 and close + stat.POWER_DELAY <= t.take - 1 < following + stat.POWER_DELAY]
        seen.append(any(expected(segment, t, [0]) is not None for t in reads))
    wanted = meta.get("stat_straddle", 0)
    message = "%d of %d window changes read in their straddling window, %d required" % (
        sum(seen), len(seen), wanted)
    return sum(seen) >= wanted and wanted > 0, message


# -----------------------------------------------------------------------------
# Saturated window means
# -----------------------------------------------------------------------------
def window_read(timeline, transfer):
    """Index of the window whose mean STAT_POWER holds when the transfer is taken."""
    loads = timeline.windows.close + stat.POWER_DELAY
    return int(np.searchsorted(loads, transfer.take - 1, side="right")) - 1


def exact_mean(timeline, index):
    """Sum of a window divided by 2^k of its closing edge, without the limit."""
    closes = timeline.windows.close
    first = int(closes[index - 1]) + 1 if index > 0 else 0
    close = int(closes[index])
    total = int(np.sum(np.asarray(timeline.segment.power[stat.TAP_OUTPUT][first:close + 1], np.int64)))
    return total >> max(2, int(timeline.window_log2[close]))


def saturated(meta, built):
    """Windows with an exact mean of 2^32 or more, each shown by a compared read of 2^32 - 1.

    Every replayed apply edge must agree on the read, and the exact mean is
    the least over those replays.
    """
    segment, mine = built[0]
    means = {}
    for t in mine:
        if t.write or t.addr != regmap.STAT_POWER or expected(segment, t, [0]) != stat.COUNT_MAX:
            continue
        least = min(exact_mean(timeline, window_read(timeline, t)) for timeline in segment.timelines)
        if least > stat.COUNT_MAX:
            close = int(segment.timeline.windows.close[window_read(segment.timeline, t)])
            means[close] = least
    wanted = meta.get("stat_saturated", 0)
    figures = ", ".join("%.2f" % (means[close] / 2.0 ** 32) for close in sorted(means)) or "none"
    message = "%d windows read at a saturated mean, %d required, exact means %s times 2^32" % (
        len(means), wanted, figures)
    return len(means) >= wanted and wanted > 0, message


def run(name, meta, arrays, regimes, outdir):
    if name == "stat_oob":
        return oob_runs(outdir)[:2]
    if name == "stat_oob_fall":
        return oob_fall(meta, outdir)
    built, line0 = segments(meta, arrays, regimes, outdir)
    if name == "stat_ccdf":
        return ccdf(built)
    if name == "stat_trip":
        return trip_ramps(meta, regimes, outdir, built, line0)
    if name == "stat_straddle":
        return straddles(meta, built)
    if name == "stat_saturated":
        return saturated(meta, built)
    checked, undecided, failures, summary = replay(built)
    if failures:
        return False, "%d of %d reads differ, first: %s" % (len(failures), checked, failures[0])
    if checked == 0:
        return False, "no read was decided"
    return True, "%d reads equal the model, %d left open by the timing, %s" % (
        checked, undecided, ", ".join("%s %s" % item for item in summary.items()))
