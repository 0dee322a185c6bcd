# =============================================================================
# statunit.py : cycle model of the statistics unit and its window
# =============================================================================

import numpy as np

from . import stat

MASK32 = (1 << 32) - 1
FULL = MASK32
SNAP_PERIOD = stat.SNAPSHOT_PERIOD
SNAP_GROUPS = stat.SNAPSHOT_GROUPS
RESULT_START = stat.TRANSFORM_DONE
PUBLISH = stat.PUBLISH_DELAY
HIST_DELAY = stat.HIST_ADD_DELAY
STOPPED, WAITING, COUNTING, CLEARING = stat.STOPPED, stat.WAITING, stat.COUNTING, stat.CLEARING
TAPS = stat.TAPS

# register offsets
STATUS, CONTROL, COUNTER_CLEAR, AVERAGES = 0x000, 0x004, 0x008, 0x00C
POWER, HIST_REFERENCE, HIST_TOTAL, SPECTRUM_COUNT = 0x010, 0x014, 0x018, 0x01C
RESULT_HIGH, CARRIER, OOB, COUNT = 0x020, 0x040, 0x050, 0x080
SPECTRUM, HIST = 0x400, 0x800
SPEC_START, SPEC_STOP, HIST_START, HIST_STOP, HIST_CLEAR = 1, 2, 4, 8, 16


# -----------------------------------------------------------------------------
# Configuration
# -----------------------------------------------------------------------------
class Config:
    def __init__(self, k=10, trip=MASK32, fft_tap=0, hist_tap=0, carriers=0, bins=(0, 0, 0, 0), r=0):
        self.k = k
        self.trip = trip
        self.fft_tap = fft_tap
        self.hist_tap = hist_tap
        self.carriers = carriers
        self.bins = list(bins)
        self.r = r

    def copy(self):
        return Config(self.k, self.trip, self.fft_tap, self.hist_tap, self.carriers, self.bins, self.r)

    def line(self):
        """Fields in hexadecimal, r as a tenth field only when it is above 0."""
        fields = [self.k, self.trip, self.fft_tap, self.hist_tap, self.carriers, *self.bins]
        if self.r:
            fields.append(self.r)
        return " ".join("%x" % value for value in fields)


# -----------------------------------------------------------------------------
# Streams
# -----------------------------------------------------------------------------
class Streams:
    """The four taps, groups of four complex samples per cycle."""

    def __init__(self, length):
        self.valid = np.zeros((length, TAPS), dtype=np.int64)
        self.i = np.zeros((length, TAPS, 4), dtype=np.int64)
        self.q = np.zeros((length, TAPS, 4), dtype=np.int64)

    def set(self, tap, start, samples, valid=None):
        """samples: complex array, 4 per cycle from cycle start."""
        cycles = len(samples) // 4
        block = samples[:cycles * 4].reshape(cycles, 4)
        end = min(start + cycles, len(self.valid))
        block = block[:end - start]
        self.i[start:end, tap] = np.clip(np.round(block.real), -32768, 32767).astype(np.int64)
        self.q[start:end, tap] = np.clip(np.round(block.imag), -32768, 32767).astype(np.int64)
        self.valid[start:end, tap] = 1 if valid is None else valid[:end - start]

    def group(self, t, tap):
        if t >= len(self.valid) or not self.valid[t, tap]:
            return np.zeros(4, dtype=np.int64), np.zeros(4, dtype=np.int64)
        return self.i[t, tap], self.q[t, tap]

    def power(self, t, tap):
        i, q = self.group(t, tap)
        return [int(a) * int(a) + int(b) * int(b) for a, b in zip(i, q)]


# -----------------------------------------------------------------------------
# Unit
# -----------------------------------------------------------------------------
class Meter:
    def __init__(self):
        self.acc = 0

    def edge(self, group_power, close, k, r=0):
        self.acc += group_power
        if close:
            mean = min((self.acc << r) >> k, (1 << 32) - 1)
            self.acc = 0
            return mean
        return None


class Unit:
    def __init__(self, streams):
        self.streams = streams
        self.reset()

    def reset(self):
        self.j = 0
        self.pending = {}
        self.out_meter = Meter()
        self.hist_meter = Meter()
        self.power = 0
        self.trip = False
        self.counts = [0] * 8
        self.averages = 4
        self.result_high = 0
        # spectrum
        self.running = False
        self.index = 0
        self.run_averages = 4
        self.run_carriers = 0
        self.run_bins = [0, 0, 0, 0]
        self.snapshot = None
        self.run_sum = None
        self.published = [0] * 256
        self.replacing = None
        self.carrier_power = [0, 0, 0, 0]
        self.oob = 0
        self.spec_count = 0
        self.spec_valid = False
        # histogram
        self.hist_state = CLEARING
        self.clear_address = 0
        self.held = False
        self.total = 0
        self.hist_bins = [0] * 256
        self.reference = 0
        self.reference_loads = []
        self.hist_groups = []

    def later(self, edge, action):
        self.pending.setdefault(edge, []).append(action)

    # register reads, with the values held before the edge
    def read(self, addr):
        if addr == STATUS:
            return (int(self.trip) | (int(self.running) << 1) | (int(self.spec_valid) << 2) |
                    (self.hist_state << 3))
        if addr in (CONTROL, COUNTER_CLEAR):
            return 0
        if addr == AVERAGES:
            return self.averages
        if addr == POWER:
            return self.power
        if addr == HIST_REFERENCE:
            return self.reference
        if addr == HIST_TOTAL:
            if self.hist_state == STOPPED:
                self.drain_hist()
            return self.total
        if addr == SPECTRUM_COUNT:
            return self.spec_count
        if addr == RESULT_HIGH:
            return self.result_high
        if CARRIER <= addr < CARRIER + 16:
            value = self.carrier_power[(addr - CARRIER) // 4]
            self.result_high = value >> 32
            return value & MASK32
        if addr == OOB:
            self.result_high = self.oob >> 32
            return self.oob & MASK32
        if COUNT <= addr < COUNT + 32:
            return self.counts[(addr - COUNT) // 4]
        if SPECTRUM <= addr < SPECTRUM + 1024:
            k = (addr - SPECTRUM) // 4
            if self.replacing is not None:
                return self.replacing["bins"][k]
            return self.published[k] if self.spec_valid else 0
        if HIST <= addr < HIST + 1024:
            assert self.hist_state == STOPPED
            self.drain_hist()
            return self.hist_bins[(addr - HIST) // 4]
        raise ValueError("unmapped %x" % addr)

    def drain_hist(self):
        """A stopped histogram answers after every counted group is added."""
        for g in self.hist_groups:
            for b in self.group_bins(g):
                self.hist_bins[b] = min(self.hist_bins[b] + 1, FULL)
            self.total = min(self.total + 4, FULL)
        self.hist_groups = []

    def group_bins(self, group):
        reference = self.reference_at(group["edge"] + 3)
        return [int(b) for b in stat.hist_bin(group["power"], reference)]

    def reference_at(self, edge):
        value = 0
        for load_edge, r in self.reference_loads:
            if load_edge <= edge:
                value = r
        return value

    def edge(self, t, op, events, clear_trip, cfg):
        """One rising edge with reset released; op is the window access taken."""
        j = self.j
        status = {"trip_cause": False, "spectrum_cause": False, "hist_cause": False,
                  "full_cause": False}
        commands = 0
        counter_clear = 0
        counter_preset = None
        averages_write = None
        result = None

        # bins being replaced answer reads with the new result
        for action in self.pending.get(j, []):
            if action[0] == "replace" and action[1]["alive"]["alive"]:
                self.replacing = action[1]

        if op is not None:
            kind, addr = op.kind, op.addr
            if kind == "read":
                result = self.read(addr)
            elif kind == "write":
                data, strobe = op.args
                if COUNT <= addr < COUNT + 32:
                    counter_preset = ((addr - COUNT) // 4, data)
                elif addr == HIST_TOTAL:
                    assert self.hist_state == STOPPED
                    self.drain_hist()
                    self.total = data
                elif HIST <= addr < HIST + 1024:
                    assert self.hist_state == STOPPED
                    self.drain_hist()
                    self.hist_bins[(addr - HIST) // 4] = data
                elif strobe & 1:
                    if addr == CONTROL:
                        commands = data & 0x1F
                    elif addr == COUNTER_CLEAR:
                        counter_clear = data & 0xFF
                    elif addr == AVERAGES:
                        assert (data & 0xFF) <= 8
                        averages_write = data & 0xF

        k = max(cfg.k, 2)
        n = 1 << (k - 2)
        close = (j % n) == n - 1

        # meters
        out_mean = self.out_meter.edge(sum(self.streams.power(t, 2)), close, k)
        hist_tap = cfg.hist_tap
        hist_power = self.streams.power(t, hist_tap)
        hist_mean = self.hist_meter.edge(sum(hist_power), close, k,
                                         stat.decimated_tap(hist_tap, cfg.r))
        if out_mean is not None:
            self.later(j + 3, ("power", out_mean))
            self.later(j + 4, ("compare", out_mean))

        # pending actions of this edge
        trip_rise = False
        for action in self.pending.pop(j, []):
            if action[0] == "power":
                self.power = action[1]
            elif action[0] == "compare":
                if action[1] > cfg.trip and not self.trip and not clear_trip:
                    trip_rise = True
            elif action[0] == "reference":
                self.reference = max(action[1], 1)
                self.reference_loads.append((j, self.reference))
                status["hist_cause"] = True
            elif action[0] == "publish" and action[1]["alive"]["alive"]:
                run = action[1]
                self.published = run["bins"]
                self.carrier_power = run["carriers"]
                self.oob = run["oob"]
                self.spec_count = (self.spec_count + 1) & MASK32
                self.spec_valid = True
                self.replacing = None
                status["spectrum_cause"] = True
        if clear_trip:
            self.trip = False
        elif trip_rise:
            self.trip = True
            status["trip_cause"] = True

        # counters
        sources = [(events >> b) & 1 for b in range(7)] + [int(trip_rise)]
        for i in range(8):
            if counter_preset is not None and counter_preset[0] == i:
                base = counter_preset[1]
            elif (counter_clear >> i) & 1:
                base = 0
            else:
                base = self.counts[i]
            if sources[i] and base == FULL - 1:
                status["full_cause"] = True
            self.counts[i] = min(base + sources[i], FULL)

        self.spectrum_edge(t, j, commands, cfg)
        self.hist_edge(t, j, commands, close, hist_mean, hist_power, hist_tap)
        if averages_write is not None:
            self.averages = averages_write

        self.j += 1
        return result, status

    # -------------------------------------------------------------------------
    def spectrum_edge(self, t, j, commands, cfg):
        stop = bool(commands & SPEC_STOP)
        start = bool(commands & SPEC_START)
        snap = self.snapshot
        if stop:
            self.index = 0
            if snap is not None and snap["j0"] < j < snap["j0"] + RESULT_START + snap["delta"]:
                snap["alive"] = False
                self.snapshot = None
                snap = None
        if j % SNAP_PERIOD == 0 and self.running and not stop:
            first = self.index == 0
            if first:
                self.run_averages = self.averages
            last = self.index == (1 << self.run_averages) - 1
            self.index = 0 if last else self.index + 1
            if last:
                self.run_carriers = cfg.carriers
                self.run_bins = list(cfg.bins)
            r = stat.decimated_tap(cfg.fft_tap, cfg.r)
            self.snapshot = {"j0": j, "first": first, "last": last, "tap": cfg.fft_tap, "r": r,
                             "delta": stat.schedule_shift(r), "i": [], "q": [], "alive": True}
            snap = self.snapshot
        if snap is not None and j < snap["j0"] + stat.snapshot_span(snap["r"]) and len(snap["i"]) < 256:
            # at r above 0 only valid beats are taken, and the span ends in zeros
            taken = snap["r"] == 0 or (t < len(self.streams.valid) and self.streams.valid[t, snap["tap"]])
            if taken:
                i, q = self.streams.group(t, snap["tap"])
                snap["i"].extend(i)
                snap["q"].extend(q)
            if j == snap["j0"] + stat.snapshot_span(snap["r"]) - 1:
                snap["i"].extend([0] * (256 - len(snap["i"])))
                snap["q"].extend([0] * (256 - len(snap["q"])))
            if len(snap["i"]) == 256:
                self.finish_snapshot(snap)
        if start:
            self.running = True
        elif stop:
            self.running = False

    def finish_snapshot(self, snap):
        powers = [int(p) for p in stat.bin_power(np.array([snap["i"]]), np.array([snap["q"]]))[0]]
        if snap["first"] or self.run_sum is None:
            self.run_sum = list(powers)
        else:
            self.run_sum = [a + b for a, b in zip(self.run_sum, powers)]
        if snap["last"]:
            bins = [min(total >> self.run_averages, MASK32) for total in self.run_sum]
            ranges = stat.StatConfig(carriers=self.run_carriers,
                                     carrier_bins=tuple(self.run_bins)).ranges()
            carriers, oob = stat.carrier_powers(bins, ranges)
            run = {"bins": bins, "carriers": carriers, "oob": oob, "alive": snap}
            self.later(snap["j0"] + RESULT_START + snap["delta"], ("replace", run))
            self.later(snap["j0"] + PUBLISH + snap["delta"], ("publish", run))

    # -------------------------------------------------------------------------
    def hist_edge(self, t, j, commands, close, hist_mean, hist_power, hist_tap):
        start = bool(commands & HIST_START)
        stop = bool(commands & HIST_STOP)
        clear = bool(commands & HIST_CLEAR)
        state = self.hist_state

        # group sampled at this edge
        valid = t < len(self.streams.valid) and self.streams.valid[t, hist_tap]
        counted = state == COUNTING and valid and not clear
        if counted:
            self.hist_groups.append({"edge": j, "power": hist_power})

        # adds of groups sampled at j - 8
        if clear:
            self.hist_groups = []
            self.total = 0
            self.hist_bins = [0] * 256
        else:
            due = [g for g in self.hist_groups if g["edge"] + HIST_DELAY == j]
            for g in due:
                for b in self.group_bins(g):
                    self.hist_bins[b] = min(self.hist_bins[b] + 1, FULL)
                self.total = min(self.total + 4, FULL)
            self.hist_groups = [g for g in self.hist_groups if g["edge"] + HIST_DELAY > j]

        if clear:
            self.hist_state = CLEARING
            self.clear_address = 0
            self.held = start
            return
        if state == CLEARING:
            if self.clear_address == 255:
                self.hist_state = WAITING if (self.held or start) else STOPPED
                self.held = False
            else:
                self.held = self.held or start
            self.clear_address += 1
        elif state == STOPPED:
            if start:
                self.hist_state = WAITING
        elif state == WAITING:
            if stop:
                self.hist_state = WAITING if start else STOPPED
            elif close:
                self.hist_state = COUNTING
                self.later(j + 3, ("reference", hist_mean))
        else:
            if stop:
                self.hist_state = WAITING if start else STOPPED


def run_model(streams, schedule, length):
    """Fill the expected value of every operation."""
    unit = Unit(streams)
    ops_by_time = {}
    for op in schedule.ops:
        ops_by_time.setdefault(op.t, []).append(op)
    in_reset = 0
    late_reset = None
    events = 0
    clear_trip = False
    cfg = Config()
    event_causes = [[], [], [], []]
    for t in range(length):
        window_op = None
        for op in ops_by_time.get(t, []):
            if op.kind == "reset":
                in_reset = op.args[0]
            elif op.kind == "reset_late":
                late_reset = (t + 1, op.args[0])
            elif op.kind == "cfg":
                cfg = op.args[0].copy()
            elif op.kind == "event":
                events = op.args[0]
            elif op.kind == "clear_trip":
                clear_trip = True
            elif op.kind in ("read", "read_err", "write", "write_err"):
                window_op = op
            elif op.kind == "trip":
                op.value = int(unit.trip)
            elif op.kind == "events":
                op.value = [sum(1 for c in causes if c <= t - 2) for causes in event_causes]
        if late_reset is not None and t == late_reset[0]:
            in_reset = late_reset[1]
            late_reset = None
        if in_reset > 0:
            in_reset -= 1
            unit.reset()
            if window_op is not None:
                raise ValueError("access during reset at %d" % t)
            events = 0
            clear_trip = False
            continue
        handled = None
        if window_op is not None and window_op.kind in ("read", "write"):
            handled = window_op
        result, status = unit.edge(t, handled, events, clear_trip, cfg)
        if window_op is not None and window_op.kind == "read":
            window_op.value = result
        for e, name in enumerate(["trip_cause", "spectrum_cause", "hist_cause", "full_cause"]):
            if status[name]:
                event_causes[e].append(t)
        events = 0
        clear_trip = False
    return unit
