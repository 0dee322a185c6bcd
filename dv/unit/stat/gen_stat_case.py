#!/usr/bin/env python3
# =============================================================================
# gen_stat_case.py : statistics unit cases and their expected reads
# =============================================================================
"""Write one case of the statistics unit testbench: stream.txt (one line per
falling edge: tap valids and the three groups) and ops.txt (timed operations
with the expected value of every read), from a cycle model of the
Statistics section."""

import argparse
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
from tdpd_model.statunit import (AVERAGES, CARRIER, CONTROL, COUNT, COUNTER_CLEAR,  # noqa: E402
                                 FULL, HIST, HIST_CLEAR, HIST_REFERENCE, HIST_START, HIST_STOP,
                                 HIST_TOTAL, MASK32, OOB, POWER, PUBLISH, RESULT_HIGH,
                                 RESULT_START, SNAP_PERIOD, SPEC_START, SPEC_STOP, SPECTRUM,
                                 SNAP_GROUPS, SPECTRUM_COUNT, STATUS, TAPS, Config, Streams,
                                 run_model)


def write_streams(streams, path):
    """One line per edge: the tap valids and the four groups in hex."""
    with open(path, "w") as f:
        for t in range(len(streams.valid)):
            v = sum(int(streams.valid[t, tap]) << tap for tap in range(TAPS))
            words = []
            for tap in range(TAPS):
                word = 0
                for lane in range(4):
                    sample = (int(streams.i[t, tap, lane]) & 0xFFFF) | \
                        ((int(streams.q[t, tap, lane]) & 0xFFFF) << 16)
                    word |= sample << (32 * lane)
                words.append("%032x" % word)
            f.write("%x %s\n" % (v, " ".join(words)))


def carrier_signal(rng, samples, bands, level, floor_level=0.0):
    """Noise in the given bin bands (first, last, wrapping) of a 256-point grid."""
    spectrum = np.zeros(samples, dtype=complex)
    freq = np.fft.fftfreq(samples) * 256.0
    for first, last in bands:
        width = (last - first) % 256
        centre = (first + width / 2.0) % 256
        if centre >= 128:
            centre -= 256
        offset = (freq - centre + 128) % 256 - 128
        mask = np.abs(offset) <= width / 2.0
        spectrum[mask] = rng.normal(size=mask.sum()) + 1j * rng.normal(size=mask.sum())
    x = np.fft.ifft(spectrum)
    x = x / (np.sqrt(np.mean(np.abs(x) ** 2)) + 1e-30) * level
    if floor_level:
        x = x + floor_level * (rng.normal(size=samples) + 1j * rng.normal(size=samples))
    return x


# -----------------------------------------------------------------------------
# Operations
# -----------------------------------------------------------------------------
class Op:
    def __init__(self, t, kind, args=(), addr=None, mask=MASK32):
        self.t = t
        self.kind = kind
        self.args = list(args)
        self.addr = addr
        self.mask = mask
        self.value = None

    def line(self):
        if self.kind == "read":
            return "%d read %x %08x %08x" % (self.t, self.addr, self.value & MASK32, self.mask)
        if self.kind == "read_err":
            return "%d read_err %x" % (self.t, self.addr)
        if self.kind in ("write", "write_err"):
            return "%d %s %x %08x %x" % (self.t, self.kind, self.addr, self.args[0], self.args[1])
        if self.kind == "cfg":
            return "%d cfg %s" % (self.t, self.args[0].line())
        if self.kind == "events":
            return "%d events %d %d %d %d" % (self.t, *self.value)
        if self.kind == "trip":
            return "%d trip %d" % (self.t, self.value)
        if self.kind == "event":
            return "%d event %x" % (self.t, self.args[0])
        return " ".join([str(self.t), self.kind] + [str(a) for a in self.args])


class Schedule:
    """Operations in time order, spaced so that none starts late."""

    def __init__(self):
        self.ops = []
        self.free = 0

    def at(self, t):
        assert t >= self.free, f"operation at {t} before {self.free}"
        self.free = t

    def add(self, op, busy):
        self.at(op.t)
        self.ops.append(op)
        self.free = op.t + busy
        return op

    def reset(self, t, cycles):
        return self.add(Op(t, "reset", [cycles]), cycles)

    def reset_late(self, t, cycles):
        """Reset at the edges t + 1 to t + cycles, driven after the edge t."""
        return self.add(Op(t, "reset_late", [cycles]), cycles + 1)

    def cfg(self, t, config):
        return self.add(Op(t, "cfg", [config.copy()]), 0)

    def read(self, t, addr, mask=MASK32, busy=2):
        return self.add(Op(t, "read", addr=addr, mask=mask), busy)

    def read_err(self, t, addr, busy=2):
        return self.add(Op(t, "read_err", addr=addr), busy)

    def write(self, t, addr, data, strobe=0xF):
        return self.add(Op(t, "write", [data, strobe], addr=addr), 2)

    def write_err(self, t, addr, data, strobe=0xF):
        return self.add(Op(t, "write_err", [data, strobe], addr=addr), 2)

    def event(self, t, mask):
        return self.add(Op(t, "event", [mask]), 0)

    def clear_trip(self, t):
        return self.add(Op(t, "clear_trip"), 0)

    def check_trip(self, t):
        return self.add(Op(t, "trip"), 0)

    def check_events(self, t):
        return self.add(Op(t, "events"), 0)

    def end(self, t):
        return self.add(Op(t, "end"), 0)


# -----------------------------------------------------------------------------
# Scenarios
# -----------------------------------------------------------------------------
def noise(rng, n, level):
    return level * (rng.normal(size=n) + 1j * rng.normal(size=n)) / np.sqrt(2)


def gaps(rng, length, probability):
    return (rng.random(length) >= probability).astype(np.int64)


def scenario_spectrum(rng, length=60000):
    streams = Streams(length)
    bands_out = [(10, 26), (60, 70), (240, 5), (150, 170)]
    streams.set(2, 0, carrier_signal(rng, 4 * length, bands_out, 6000, 3.0),
                gaps(rng, length, 0.002))
    streams.set(1, 0, carrier_signal(rng, 4 * length, [(100, 130)], 5000, 2.0))
    # full-scale QPSK, whose summed bins pass 2^32
    qpsk = 32767 * (rng.choice([-1, 1], 4 * length) + 1j * rng.choice([-1, 1], 4 * length))
    streams.set(0, 0, qpsk)
    streams.set(3, 0, carrier_signal(rng, 4 * length, [(100, 130)], 3000, 20.0),
                gaps(rng, length, 0.01))
    s = Schedule()
    s.reset(0, 4)
    rel = 4
    cfg = Config(carriers=1, bins=[(26 << 8) | 10, 0, 0, 0], fft_tap=2)
    s.cfg(rel, cfg)
    s.read(rel, STATUS)
    s.read(rel + 4, SPECTRUM + 4 * 17)
    s.write(rel + 8, AVERAGES, 1)
    s.write_err(rel + 12, AVERAGES, 9)
    s.read(rel + 16, AVERAGES)
    s.write(rel + 20, CONTROL, SPEC_START)
    averages = [1, 1, 0, 2, 0, 1]
    plans = [
        (1, [(26 << 8) | 10, 0, 0, 0], 2),
        (2, [(26 << 8) | 10, (70 << 8) | 60, 0, 0], 1),
        (3, [(26 << 8) | 10, (70 << 8) | 60, (5 << 8) | 240, 0], 2),
        (4, [(26 << 8) | 10, (70 << 8) | 60, (5 << 8) | 240, (170 << 8) | 150], 2),
        (2, [(130 << 8) | 100, (20 << 8) | 120, 0, 0], 3),
        (4, [(220 << 8) | 200, (40 << 8) | 30, (255 << 8) | 0, (10 << 8) | 11], 0),
    ]
    first = rel + SNAP_PERIOD
    for number, (carriers, bins, tap) in enumerate(plans):
        s.cfg(max(s.free, first - 200), Config(carriers=carriers, bins=bins, fft_tap=tap))
        if number + 1 < len(averages):
            s.write(max(s.free, first + 50), AVERAGES, averages[number + 1])
        last = first + ((1 << averages[number]) - 1) * SNAP_PERIOD
        publish = last + PUBLISH
        # a bin read during the replacement waits for the new result
        s.read(max(s.free, last + RESULT_START + 10), SPECTRUM + 4 * 12, busy=260)
        s.read(max(s.free, publish - 2), SPECTRUM_COUNT)
        for c in range(4):
            s.read(s.free, CARRIER + 4 * c)
            s.read(s.free, RESULT_HIGH)
        s.read(s.free, OOB)
        s.read(s.free, RESULT_HIGH)
        s.read(s.free, SPECTRUM_COUNT)
        s.read(s.free, STATUS)
        picks = range(256) if number == 3 else rng.choice(256, 24, replace=False)
        for k in picks:
            s.read(s.free, SPECTRUM + 4 * int(k), busy=4)
        s.check_events(s.free)
        first = last + SNAP_PERIOD
    next_start = first
    # a stop in the middle of a run keeps the last results
    s.write(next_start + 700, CONTROL, SPEC_STOP)
    s.read(next_start + 4000, SPECTRUM_COUNT)
    s.read(s.free, CARRIER)
    s.read(s.free, STATUS)
    s.check_events(s.free)
    # a stop during the result pass still publishes the run
    s.write(s.free, AVERAGES, 0)
    first = (s.free + 600 - rel) // SNAP_PERIOD * SNAP_PERIOD + SNAP_PERIOD + rel
    s.write(first - 500, CONTROL, SPEC_START)
    s.write(first + RESULT_START + 100, CONTROL, SPEC_STOP)
    s.read(first + PUBLISH - 1, SPECTRUM_COUNT)
    s.read(first + PUBLISH + 3, SPECTRUM_COUNT)
    s.read(s.free, CARRIER)
    s.read(s.free, STATUS)
    # a start and a stop in one write start a new run
    s.write(s.free, CONTROL, SPEC_START)
    s.write(s.free + 300, CONTROL, SPEC_START | SPEC_STOP)
    s.read(s.free, STATUS)
    first = (s.free - rel) // SNAP_PERIOD * SNAP_PERIOD + SNAP_PERIOD + rel
    s.read(first + PUBLISH + 3, SPECTRUM_COUNT)
    s.read(s.free, OOB)
    s.read(s.free, RESULT_HIGH)
    for k in range(0, 256, 7):
        s.read(s.free, SPECTRUM + 4 * k, busy=4)
    s.check_events(s.free)
    s.end(s.free + 10)
    return streams, s, s.free + 20


def scenario_meter(rng, length=40000):
    streams = Streams(length)
    level = np.concatenate([np.full(length // 4, 2000.0), np.full(length // 4, 9000.0),
                            np.full(length // 4, 3000.0), np.full(length - 3 * (length // 4),
                                                                  12000.0)])
    x = noise(rng, 4 * length, 1.0) * np.repeat(level, 4)
    streams.set(2, 0, x, gaps(rng, length, 0.01))
    streams.set(0, 0, noise(rng, 4 * length, 3000))
    streams.set(1, 0, noise(rng, 4 * length, 5000))
    s = Schedule()
    s.reset(0, 3)
    rel = 3
    cfg = Config(k=6)
    s.cfg(rel, cfg)
    t = rel + 40
    for k in (2, 3, 6, 10, 0, 1, 7):
        cfg = Config(k=k)
        s.cfg(t, cfg)
        for step in range(6):
            s.read(t + 3 + 37 * step, POWER)
        t = s.free + 50
    # trip level between the quiet and the loud parts
    trip_level = 2 * 5000 * 5000
    cfg = Config(k=8, trip=trip_level)
    s.cfg(t, cfg)
    for step in range(40):
        s.read(s.free + 200, POWER)
        s.check_trip(s.free)
        s.read(s.free, STATUS)
    loud = length // 4 + 2000
    s.read(loud, POWER)
    s.check_trip(s.free)
    s.read(s.free, COUNT + 28)
    s.check_events(s.free)
    # clear while the power stays high: the flag sets again
    s.clear_trip(s.free + 5)
    s.check_trip(s.free)
    s.read(s.free, STATUS)
    s.read(s.free + 300, STATUS)
    s.read(s.free, COUNT + 28)
    s.check_events(s.free)
    # clear in the quiet part
    quiet = length // 2 + 1500
    s.clear_trip(quiet)
    for step in range(8):
        s.check_trip(s.free + 200)
        s.read(s.free, POWER)
    s.read(s.free, COUNT + 28)
    # in the loud part, a clear at the compare edge wins over the set
    s.clear_trip(3 * (length // 4) + 1000)
    for offset in range(4):
        t = s.free + 200
        t += (1 - (t - rel)) % 256
        s.clear_trip(t)
        s.clear_trip(t + 2 + offset * 64)
        s.check_trip(s.free)
        s.check_trip(s.free + 1)
        s.check_trip(s.free + 70)
    s.write(s.free + 10, COUNTER_CLEAR, 0x80)
    s.read(s.free + 400, COUNT + 28)
    s.check_events(s.free)
    s.write_err(s.free, POWER, 1)
    s.write_err(s.free, 0x0FC, 1)
    s.read_err(s.free, 0x0FC)
    s.read_err(s.free, 0x060)
    s.read(s.free, CONTROL)
    s.end(s.free + 10)
    return streams, s, s.free + 20


def scenario_hist(rng, length=30000):
    streams = Streams(length)
    ofdm = carrier_signal(rng, 4 * length, [(230, 26)], 6000)
    streams.set(1, 0, ofdm, gaps(rng, length, 0.003))
    streams.set(2, 0, carrier_signal(rng, 4 * length, [(240, 16)], 8000))
    streams.set(0, 0, noise(rng, 4 * length, 2000))
    streams.set(3, 0, carrier_signal(rng, 4 * length, [(250, 10)], 4000, 30.0),
                gaps(rng, length, 0.005))
    s = Schedule()
    s.reset(0, 5)
    rel = 5
    cfg = Config(k=9, hist_tap=1)
    s.cfg(rel, cfg)
    s.read(rel, STATUS)
    s.read_err(rel + 4, HIST + 4)
    # a start while clearing is held
    s.write(rel + 100, CONTROL, HIST_START)
    s.read(rel + 250, STATUS)
    s.read(rel + 262, STATUS)
    s.read(rel + 400, STATUS)
    s.read(s.free, HIST_REFERENCE)
    s.read_err(s.free, HIST + 40)
    s.read(s.free + 2000, HIST_TOTAL)
    s.write(s.free, CONTROL, HIST_STOP)
    s.read(s.free, HIST_TOTAL)
    s.read(s.free + 20, HIST_TOTAL)
    for b in range(256):
        s.read(s.free, HIST + 4 * b, busy=12)
    s.check_events(s.free)
    # a second run on the output tap, added to the first
    s.cfg(s.free, Config(k=11, hist_tap=3))
    s.write(s.free, CONTROL, HIST_START)
    s.write(s.free + 50, CONTROL, HIST_START)
    s.read(s.free + 3000, STATUS)
    s.read(s.free, HIST_REFERENCE)
    s.write(s.free + 3000, CONTROL, HIST_STOP | HIST_START)
    s.read(s.free, STATUS)
    s.read(s.free + 2100, HIST_REFERENCE)
    s.write(s.free + 1000, CONTROL, HIST_STOP)
    for b in rng.choice(256, 64, replace=False):
        s.read(s.free, HIST + 4 * int(b), busy=12)
    s.read(s.free, HIST_TOTAL)
    # clear under traffic, then a clear and start in one write
    s.write(s.free, CONTROL, HIST_START)
    s.write(s.free + 1000, CONTROL, HIST_CLEAR)
    s.read(s.free, HIST_TOTAL)
    s.read(s.free, STATUS)
    s.write(s.free + 300, CONTROL, HIST_CLEAR | HIST_START)
    s.read(s.free + 2000, STATUS)
    s.write(s.free + 2000, CONTROL, HIST_STOP)
    s.read(s.free, HIST_TOTAL, busy=12)
    for b in rng.choice(256, 32, replace=False):
        s.read(s.free, HIST + 4 * int(b), busy=12)
    # presets near the limit, then counting into saturation
    s.write(s.free, HIST_TOTAL, FULL - 40)
    for b in range(0, 256, 3):
        s.write(s.free, HIST + 4 * b, FULL - 2, strobe=0x2)
    s.read(s.free, HIST_TOTAL)
    s.write(s.free, CONTROL, HIST_START)
    s.write_err(s.free, HIST_TOTAL, 5)
    s.write_err(s.free + 1, HIST + 8, 5)
    s.write(s.free + 1500, CONTROL, HIST_STOP)
    s.read(s.free, HIST_TOTAL, busy=12)
    for b in range(0, 256, 1):
        s.read(s.free, HIST + 4 * b, busy=12)
    s.check_events(s.free)
    s.end(s.free + 10)
    return streams, s, s.free + 20


def scenario_counters(rng, length=12000):
    streams = Streams(length)
    streams.set(2, 0, noise(rng, 4 * length, 1000))
    s = Schedule()
    s.reset(0, 4)
    rel = 4
    s.cfg(rel, Config())
    t = rel + 10
    for step in range(300):
        s.event(t, int(rng.integers(0, 128)))
        t = s.free + int(rng.integers(0, 3))
    for i in range(8):
        s.read(s.free, COUNT + 4 * i)
    # clear under traffic: an event in the clearing edge is kept
    for i in range(7):
        s.event(s.free, 0x7F)
        s.write(s.free, COUNTER_CLEAR, 1 << i)
    for step in range(20):
        s.event(s.free, int(rng.integers(0, 128)))
    for i in range(8):
        s.read(s.free, COUNT + 4 * i)
    # near saturation, preset by writes, one of them with an event in its edge
    for i in range(8):
        s.write(s.free, COUNT + 4 * i, FULL - 3)
    s.event(s.free, 0x04)
    s.write(s.free, COUNT + 8, FULL - 2)
    for step in range(6):
        s.event(s.free + 1, 0x7F)
        s.read(s.free, COUNT + 4 * (step % 7))
    for i in range(8):
        s.read(s.free, COUNT + 4 * i)
    s.check_events(s.free + 3)
    s.write(s.free, COUNTER_CLEAR, 0x55)
    for i in range(8):
        s.read(s.free, COUNT + 4 * i)
    s.write(s.free, COUNTER_CLEAR, 0x0F, strobe=0xE)
    s.read(s.free, COUNT + 4)
    s.write(s.free, COUNT + 20, 0x12345678, strobe=0x1)
    s.read(s.free, COUNT + 20)
    s.end(s.free + 10)
    return streams, s, s.free + 20


def scenario_reset(rng, length=24000):
    streams = Streams(length)
    streams.set(2, 0, carrier_signal(rng, 4 * length, [(20, 40)], 7000, 2.0))
    streams.set(1, 0, carrier_signal(rng, 4 * length, [(20, 40)], 7000))
    streams.set(0, 0, noise(rng, 4 * length, 3000))
    streams.set(3, 0, noise(rng, 4 * length, 2500))
    s = Schedule()
    s.reset(0, 6)
    rel = 6
    # access in the first cycle after reset
    s.cfg(rel, Config(k=5, carriers=1, bins=[(40 << 8) | 20, 0, 0, 0], fft_tap=2, hist_tap=1,
                      trip=2 * 3000 * 3000))
    s.read(rel, STATUS)
    s.write(rel + 2, AVERAGES, 0)
    s.write(rel + 4, CONTROL, SPEC_START | HIST_START)
    s.read(rel + 6, COUNT + 28)
    s.event(s.free + 10, 0x7F)
    for step in range(10):
        s.event(s.free + 37, int(rng.integers(1, 128)))
    publish = rel + SNAP_PERIOD + PUBLISH
    s.read(publish + 5, CARRIER)
    s.read(s.free, OOB)
    s.read(s.free, STATUS)
    s.read(s.free, HIST_TOTAL)
    s.check_trip(s.free)
    s.check_events(s.free)
    # reset in mid-traffic, while a snapshot is computed and the histogram counts
    t = rel + 2 * SNAP_PERIOD + 300
    s.reset(t, 3)
    rel = t + 3
    s.read(rel, STATUS)
    s.read(s.free, POWER)
    s.read(s.free, COUNT)
    s.read(s.free, SPECTRUM_COUNT)
    s.read(s.free, SPECTRUM + 4 * 30)
    s.read(s.free, HIST_TOTAL)
    s.read(s.free, AVERAGES)
    s.read(s.free, HIST_REFERENCE)
    s.check_trip(s.free)
    s.cfg(s.free, Config(k=5, carriers=1, bins=[(40 << 8) | 20, 0, 0, 0], fft_tap=1,
                         hist_tap=3))
    s.write(s.free, CONTROL, SPEC_START)
    s.read(rel + 300, STATUS)
    s.write(s.free, CONTROL, HIST_START)
    publish = rel + SNAP_PERIOD * 2 + PUBLISH
    s.read(publish + 5, CARRIER)
    s.read(s.free, RESULT_HIGH)
    s.read(s.free, OOB)
    s.write(s.free, CONTROL, HIST_STOP)
    for b in range(0, 256, 5):
        s.read(s.free, HIST + 4 * b, busy=12)
    s.read(s.free, HIST_TOTAL)
    s.check_events(s.free)
    # a one-edge reset driven after a rising edge, with counters and trip set
    s.cfg(s.free, Config(k=4, trip=1000, hist_tap=2))
    for step in range(8):
        s.event(s.free + 3, 0x7F)
    s.write(s.free, CONTROL, HIST_START | SPEC_START)
    s.check_trip(s.free + 200)
    s.event(s.free, 0x7F)
    s.reset_late(s.free, 1)
    s.read(s.free, STATUS)
    s.read(s.free, COUNT)
    s.read(s.free, COUNT + 28)
    s.read(s.free, POWER)
    s.check_trip(s.free)
    s.check_events(s.free)
    s.end(s.free + 10)
    return streams, s, s.free + 20


# -----------------------------------------------------------------------------
# Decimated observation
# -----------------------------------------------------------------------------
def decimated(config, r):
    """The configuration with OBS_DECIMATION set to r."""
    if not hasattr(config, "r"):
        raise SystemExit("the statistics model has no OBS_DECIMATION field")
    config = config.copy()
    config.r = r
    return config


def obs_stream(rng, streams, length, r, phase, bands, level, drops=()):
    """An ADC stream at one beat in 2^r from cycle phase, with the beats of the
    cycles in drops left out. Cycles without a beat carry large noise, which
    must never reach a result."""
    valid = np.zeros(length, dtype=np.int64)
    valid[phase::1 << r] = 1
    for cycle in drops:
        valid[cycle] = 0
    beats = np.nonzero(valid)[0]
    adc = carrier_signal(rng, 4 * len(beats), bands, level, 4.0).reshape(len(beats), 4)
    data = noise(rng, 4 * length, 20000).reshape(length, 4)
    data[beats] = adc
    streams.set(3, 0, data.reshape(-1), valid)
    return valid


def read_run(s, rng, last, delta, bins=24):
    """Reads around the publish of a run whose last snapshot starts at last."""
    publish = last + PUBLISH + delta
    s.read(max(s.free, last + RESULT_START + delta + 10), SPECTRUM + 4 * 12, busy=260)
    s.read(max(s.free, publish - 2), SPECTRUM_COUNT)
    s.read(max(s.free, publish + 2), SPECTRUM_COUNT)
    for c in range(4):
        s.read(s.free, CARRIER + 4 * c)
        s.read(s.free, RESULT_HIGH)
    s.read(s.free, OOB)
    s.read(s.free, RESULT_HIGH)
    s.read(s.free, STATUS)
    picks = range(256) if bins >= 256 else rng.choice(256, bins, replace=False)
    for k in picks:
        s.read(s.free, SPECTRUM + 4 * int(k), busy=4)
    s.check_events(s.free)


def next_snapshot(t, rel):
    """Stream time of the first snapshot start edge after time t."""
    return (t - rel) // SNAP_PERIOD * SNAP_PERIOD + SNAP_PERIOD + rel


def hist_run(s, rel, cfg, run_cycles, bins):
    """One histogram run on the configured tap, read out when stopped."""
    s.cfg(s.free, cfg)
    s.write(s.free, CONTROL, HIST_START)
    s.read(s.free + (1 << max(cfg.k - 2, 0)) + 20, STATUS)
    s.read(s.free, HIST_REFERENCE)
    s.read(s.free + run_cycles, HIST_TOTAL)
    s.write(s.free, CONTROL, HIST_STOP)
    s.read(s.free, HIST_TOTAL, busy=12)
    for b in bins:
        s.read(s.free, HIST + 4 * int(b), busy=12)
    s.check_events(s.free)


def scenario_obs(rng, r, length=52000):
    """Spectrum and histogram of the observation tap at R = 2^r."""
    streams = Streams(length)
    delta = 64 * ((1 << r) - 1)
    obs_stream(rng, streams, length, r, int(rng.integers(0, 1 << r)),
               [(20, 40), (200, 215)], 5000)
    streams.set(2, 0, carrier_signal(rng, 4 * length, [(240, 16)], 6000))
    s = Schedule()
    s.reset(0, 4)
    rel = 4
    cfg = decimated(Config(k=9, fft_tap=3, hist_tap=3, carriers=2,
                           bins=[(40 << 8) | 20, (215 << 8) | 200, 0, 0]), r)
    s.cfg(rel, cfg)
    s.write(rel + 2, AVERAGES, 0)
    s.write(rel + 6, CONTROL, SPEC_START)
    first = rel + SNAP_PERIOD
    # runs of one, two and four snapshots, then one
    averages = [0, 1, 2, 0]
    for number in range(3):
        s.write(max(s.free, first + 50), AVERAGES, averages[number + 1])
        last = first + ((1 << averages[number]) - 1) * SNAP_PERIOD
        read_run(s, rng, last, delta, bins=256 if number == 1 else 24)
        first = last + SNAP_PERIOD
    # a stop just before the moved end of a snapshot discards it
    s.write(first + RESULT_START + delta - 20, CONTROL, SPEC_STOP)
    s.read(first + PUBLISH + delta + 4, SPECTRUM_COUNT)
    s.read(s.free, CARRIER)
    s.read(s.free, STATUS)
    # a stop just after it still publishes
    first = next_snapshot(s.free + 600, rel)
    s.write(first - 500, CONTROL, SPEC_START)
    s.write(first + RESULT_START + delta + 20, CONTROL, SPEC_STOP)
    s.read(first + PUBLISH + delta - 1, SPECTRUM_COUNT)
    s.read(first + PUBLISH + delta + 3, SPECTRUM_COUNT)
    s.read(s.free, OOB)
    s.check_events(s.free)
    # histogram and its reference per ADC sample
    hist_run(s, rel, decimated(Config(k=9, hist_tap=3), r), 3000, rng.choice(256, 48,
                                                                              replace=False))
    hist_run(s, rel, decimated(Config(k=r + 1, hist_tap=3), r), 500, range(0, 256, 9))
    s.end(s.free + 10)
    return streams, s, s.free + 20


def scenario_obs_missing(rng, length=30000):
    """Beats missing inside snapshot spans at R = 4."""
    r = 2
    rel = 4
    delta = 64 * ((1 << r) - 1)
    streams = Streams(length)
    first = rel + SNAP_PERIOD
    # one beat early in the first span, the last two of the second, one outside a span
    drops = [first + 41, first + SNAP_PERIOD + 249, first + SNAP_PERIOD + 253,
             first + 2 * SNAP_PERIOD + 901]
    obs_stream(rng, streams, length, r, 1, [(60, 90)], 6000, drops)
    s = Schedule()
    s.reset(0, 4)
    cfg = decimated(Config(k=8, fft_tap=3, hist_tap=3, carriers=1, bins=[(90 << 8) | 60, 0, 0,
                                                                         0]), r)
    s.cfg(rel, cfg)
    s.write(rel + 2, AVERAGES, 0)
    s.write(rel + 6, CONTROL, SPEC_START)
    for number in range(3):
        read_run(s, rng, first, delta, bins=256 if number < 2 else 24)
        first += SNAP_PERIOD
    s.write(s.free, CONTROL, SPEC_STOP)
    hist_run(s, rel, decimated(Config(k=8, hist_tap=3), r), 2000, range(0, 256, 5))
    s.end(s.free + 10)
    return streams, s, s.free + 20


def scenario_taps_r4(rng, r=2, length=26000):
    """Taps 0 to 2 with OBS_DECIMATION at 2, the same as at R = 1."""
    streams = Streams(length)
    streams.set(0, 0, carrier_signal(rng, 4 * length, [(10, 30)], 4000, 2.0),
                gaps(rng, length, 0.01))
    streams.set(1, 0, carrier_signal(rng, 4 * length, [(100, 130)], 5000, 2.0))
    streams.set(2, 0, carrier_signal(rng, 4 * length, [(240, 16)], 6000, 3.0),
                gaps(rng, length, 0.002))
    obs_stream(rng, streams, length, 2, 3, [(20, 40)], 5000)
    s = Schedule()
    s.reset(0, 4)
    rel = 4
    s.cfg(rel, decimated(Config(k=9), r))
    s.write(rel + 2, AVERAGES, 0)
    first = rel + SNAP_PERIOD
    bins = [(30 << 8) | 10, (130 << 8) | 100, (16 << 8) | 240, 0]
    for tap in range(3):
        s.cfg(max(s.free, first - 300), decimated(Config(k=9, fft_tap=tap, carriers=3,
                                                         bins=bins), r))
        if tap == 0:
            s.write(s.free, CONTROL, SPEC_START)
        read_run(s, rng, first, 0, bins=256 if tap == 2 else 32)
        first = next_snapshot(s.free + 300, rel)
    s.write(s.free, CONTROL, SPEC_STOP)
    for tap in range(3):
        hist_run(s, rel, decimated(Config(k=9, hist_tap=tap), r), 1500, range(0, 256, 7))
    s.end(s.free + 10)
    return streams, s, s.free + 20


def scenario_stop_edge(rng, length=16000):
    """Stops at the last edge of a snapshot in progress and at the edge after."""
    streams = Streams(length)
    streams.set(2, 0, carrier_signal(rng, 4 * length, [(240, 16)], 6000, 3.0))
    s = Schedule()
    s.reset(0, 4)
    rel = 4
    s.cfg(rel, Config(k=9, fft_tap=2, carriers=1, bins=[(16 << 8) | 240, 0, 0, 0]))
    s.write(rel + 2, AVERAGES, 0)
    first = rel + SNAP_PERIOD
    for number, after in enumerate([RESULT_START - 1, RESULT_START, RESULT_START - 1]):
        s.write(first - 500, CONTROL, SPEC_START)
        s.write(first + after, CONTROL, SPEC_STOP)
        # a discarded snapshot leaves no result pass, so bin reads do not wait
        s.read(s.free + 4, SPECTRUM + 4 * 3, busy=4)
        s.read(first + PUBLISH + 4, SPECTRUM_COUNT)
        s.read(s.free, CARRIER)
        s.read(s.free, STATUS)
        for k in rng.choice(256, 16, replace=False):
            s.read(s.free, SPECTRUM + 4 * int(k), busy=4)
        s.check_events(s.free)
        first = next_snapshot(s.free + 600, rel)
    s.end(s.free + 10)
    return streams, s, s.free + 20


class DecimatedConfig(Config):
    """A configuration line with OBS_DECIMATION as its tenth field."""

    def __init__(self, config, r):
        super().__init__(config.k, config.trip, config.fft_tap, config.hist_tap,
                         config.carriers, config.bins)
        self.r = r

    def copy(self):
        return DecimatedConfig(self, self.r)

    def line(self):
        fields = super().line()
        return fields if len(fields.split()) > 9 else fields + " %x" % self.r


def scenario_obs_packed(rng, length=24000):
    """Decimated snapshots at R = 2, 4 and 8 against snapshots at R = 1 of
    the same beats packed into 64 consecutive groups. The expected reads come
    from the packed streams and are taken after both publishes."""
    rel = 4
    firsts = [rel + SNAP_PERIOD * (1 + 3 * m) for m in range(3)]
    streams = Streams(length)
    packed = Streams(length)
    cfg = Config(k=9, fft_tap=3, carriers=2, bins=[(40 << 8) | 20, (215 << 8) | 200, 0, 0])
    starts = [0] + [first + 2400 for first in firsts[:-1]] + [length]
    valid = np.zeros(length, dtype=np.int64)
    for m, first in enumerate(firsts):
        phase = starts[m] + int(rng.integers(0, 2 << m))
        valid[phase:starts[m + 1]:2 << m] = 1
    # one beat of the R = 4 span is lost
    lost = np.nonzero(valid[firsts[1]:firsts[1] + 256])[0][17] + firsts[1]
    valid[lost] = 0
    data = noise(rng, 4 * length, 20000).reshape(length, 4)
    beats = np.nonzero(valid)[0]
    data[beats] = carrier_signal(rng, 4 * len(beats), [(20, 40), (200, 215)], 5000,
                                 4.0).reshape(len(beats), 4)
    streams.set(3, 0, data.reshape(-1), valid)
    for m, first in enumerate(firsts):
        taken = [t for t in range(first, first + (64 << (m + 1))) if valid[t]][:SNAP_GROUPS]
        for n, t in enumerate(taken):
            packed.valid[first + n, 3] = 1
            packed.i[first + n, 3] = streams.i[t, 3]
            packed.q[first + n, 3] = streams.q[t, 3]

    def schedule(decimate):
        s = Schedule()
        s.reset(0, 4)
        s.write(rel + 2, AVERAGES, 0)
        for m, first in enumerate(firsts):
            step = DecimatedConfig(cfg, m + 1) if decimate else cfg
            s.add(Op(max(s.free, first - 600), "cfg", [step]), 0)
            s.write(s.free, AVERAGES, 0)
            s.write(first - 500, CONTROL, SPEC_START)
            # the next run starts with other settings while this one is published
            other = Config(k=9, fft_tap=3, carriers=1, bins=[(100 << 8) | 90, 0, 0, 0])
            other = DecimatedConfig(other, m + 1) if decimate else other
            s.add(Op(first + 1990, "cfg", [other]), 0)
            s.write(first + 1992, AVERAGES, 3)
            s.write(first + 2200, CONTROL, SPEC_STOP)
            for c in range(4):
                s.read(s.free + 2, CARRIER + 4 * c)
                s.read(s.free, RESULT_HIGH)
            s.read(s.free, OOB)
            s.read(s.free, RESULT_HIGH)
            for k in range(256):
                s.read(s.free, SPECTRUM + 4 * k, busy=4)
        s.end(s.free + 10)
        return s

    expected = schedule(False)
    run_model(packed, expected, expected.free + 20)
    played = schedule(True)
    for op, reference in zip(played.ops, expected.ops):
        op.value = reference.value
    return streams, played, None


def scenario_obs_hist_scaled(rng, length=16000):
    """Histogram tap meter at R = 4 against R = 1 on the doubled stream, whose
    sample powers are four times as large. Only the reference and the total
    are read, because the doubled powers fall into other bins."""
    r = 2
    rel = 4
    streams = Streams(length)
    obs_stream(rng, streams, length, r, 2, [(20, 40)], 3000)
    streams.i[:, 3] = np.clip(streams.i[:, 3], -16000, 16000)
    streams.q[:, 3] = np.clip(streams.q[:, 3], -16000, 16000)
    doubled = Streams(length)
    doubled.valid[:] = streams.valid
    doubled.i[:] = streams.i
    doubled.q[:] = streams.q
    doubled.i[:, 3] *= 2
    doubled.q[:, 3] *= 2

    def schedule(decimate):
        s = Schedule()
        s.reset(0, 4)
        t = rel + 300
        for k in (9, 2, 3, 4, 6, 11):
            step = Config(k=k, hist_tap=3)
            s.add(Op(max(s.free, t), "cfg", [DecimatedConfig(step, r) if decimate else step]), 0)
            s.write(s.free, CONTROL, HIST_START)
            s.read(s.free + (1 << max(k - 2, 0)) + 20, STATUS)
            s.read(s.free, HIST_REFERENCE)
            s.read(s.free + 500, HIST_TOTAL)
            s.write(s.free, CONTROL, HIST_STOP)
            s.read(s.free + 20, HIST_TOTAL, busy=12)
            t = s.free + 50
        s.end(s.free + 10)
        return s

    expected = schedule(False)
    run_model(doubled, expected, expected.free + 20)
    played = schedule(True)
    for op, reference in zip(played.ops, expected.ops):
        op.value = reference.value
    return streams, played, None


SCENARIOS = {
    "spectrum": scenario_spectrum,
    "meter": scenario_meter,
    "hist": scenario_hist,
    "counters": scenario_counters,
    "reset": scenario_reset,
    "obs_r2": lambda rng: scenario_obs(rng, 1),
    "obs_r4": lambda rng: scenario_obs(rng, 2),
    "obs_r8": lambda rng: scenario_obs(rng, 3),
    "obs_missing": scenario_obs_missing,
    "taps_r4": scenario_taps_r4,
    "stop_edge": scenario_stop_edge,
    "obs_packed": scenario_obs_packed,
    "obs_hist_scaled": scenario_obs_hist_scaled,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("scenario", choices=sorted(SCENARIOS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    streams, schedule, length = SCENARIOS[args.scenario](rng)
    # a case that returns no length carries its expected values already
    if length is None:
        length = len(streams.valid)
    else:
        run_model(streams, schedule, length)
    # taps 0 to 2 must read the same as with OBS_DECIMATION at 0
    if args.scenario == "taps_r4":
        streams_r1, schedule_r1, length_r1 = scenario_taps_r4(np.random.default_rng(args.seed), 0)
        run_model(streams_r1, schedule_r1, length_r1)
        differ = [op.t for op, op_r1 in zip(schedule.ops, schedule_r1.ops)
                  if op.value != op_r1.value]
        if length_r1 != length or len(schedule_r1.ops) != len(schedule.ops) or differ:
            sys.exit(f"taps_r4: the model differs from R = 1 at {differ[:8]}")
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    write_streams(streams, out / "stream.txt")
    with open(out / "ops.txt", "w") as f:
        for op in schedule.ops:
            f.write(op.line() + "\n")
    reads = sum(1 for op in schedule.ops if op.kind == "read")
    print(f"{args.scenario}: {len(schedule.ops)} operations, {reads} reads, {length} cycles")


if __name__ == "__main__":
    main()
