# =============================================================================
# obscase.py : builder of the capture and alignment cases
# =============================================================================

import json
import os
from dataclasses import asdict

import numpy as np

from . import align, capture, obs, ofdm
from .obs import CaptureConfig, ObsSettings
from .stimulus import FOUR_CARRIERS
from .stream import LANES, expect_lines, stream_lines

# capture window (0xC0000)
CAP_CONTROL = 0xC0000
CAP_STATUS = 0xC0004
CAP_LENGTH = 0xC0008
CAP_OVERRANGE = 0xC000C
CAP_WINDOW_POWER = 0xC0010
CAP_OBS_ENERGY_LO = 0xC0018
CAP_OBS_ENERGY_HI = 0xC001C
CAP_OBS_FIRST = 0xC0020
CAP_ARM = 1 << 0
CAP_STOP = 1 << 1
CAP_BUSY = 1 << 0
CAP_TRIGGERED = 1 << 1
CAP_DONE = 1 << 2
CAP_MANUAL = 1 << 8
CAP_STATUS_MASK = 0x177
CAP_DECIMATION_SHIFT = 10
CAP_DECIMATION_MASK = 0x3 << CAP_DECIMATION_SHIFT

BUFFER_BASE = {"u": 0x90000, "y": 0xA0000, "obs": 0xB0000}

# alignment window (0x60000)
ALIGN_BASE = 0x60000
ALIGN_CONTROL = ALIGN_BASE + 0x000
ALIGN_LENGTH = ALIGN_BASE + 0x004
ALIGN_STATUS = ALIGN_BASE + 0x008
ALIGN_REGS = {
    "lag": 0x00C, "fraction": 0x010, "peak_lo": 0x014, "peak_hi": 0x018,
    "side_lo": 0x01C, "side_hi": 0x020, "quality": 0x024, "curvature": 0x028,
    "gain": 0x02C, "phase": 0x030, "norm_re": 0x034, "norm_im": 0x038,
    "block": 0x03C, "window": 0x040, "err_lo": 0x044, "err_hi": 0x048,
    "ref_lo": 0x04C, "ref_hi": 0x050, "obs_lo": 0x054, "obs_hi": 0x058,
    "parabola": 0x060, "delay": 0x064,
}
ALIGN_START = 1 << 0
ALIGN_STOP = 1 << 1
# busy, done, fail, reason, hold, manual
ALIGN_STATUS_MASK = 0x10177
ALIGN_PHASE_HOLD = 1 << 8
ALIGN_DELAY_HOLD = 1 << 10
ALIGN_DECIMATION_SHIFT = 14
ALIGN_DECIMATION_MASK = 0x3 << ALIGN_DECIMATION_SHIFT

# global window
COMMAND = 0x0000C
STATUS = 0x00010
CMD_APPLY = 1 << 5
STATUS_APPLY_PENDING = 1 << 0
IRQ_STATUS1 = 0x00024
IRQ_STATUS3 = 0x0002C
IRQ_ALIGN_END = 1 << 16
IRQ_ALIGN_FAIL = 1 << 17
IRQ_CAP_DONE = 1 << 0
IRQ_CAP_ABORT = 1 << 1

# shadow configuration
SHADOW = {
    "length_k": 0x140, "window_log2": 0x144, "power_low": 0x148, "power_high": 0x14C,
    "loop_delay": 0x150, "overrange": 0x154, "timeout": 0x158, "decimation": 0x15C,
}
ALIGN_SHADOW = {
    "window": 0x160, "quality": 0x164, "unique_ratio": 0x168, "min_curvature": 0x16C,
    "norm_re": 0x170, "norm_im": 0x174, "delay_shift": 0x178,
}

# Lines between the arm command and the edge that takes the arm, bounded
# generously: the write, the register pipeline and the window handshake.
ARM_LATENCY = (2, 40)
# Cycles allowed for one APB access when estimating the schedule
ACCESS_CYCLES = 10


def sample_word(value):
    return ((int(value.imag) & 0xFFFF) << 16) | (int(value.real) & 0xFFFF)


class Segment:
    def __init__(self, start, lines, data, settings):
        self.start = start
        self.lines = lines
        self.data = data
        self.settings = settings


class ObsCase:
    """A case that captures, aligns and reads back, with its model run alongside.

    The stimulus is planned first (signal segments, gaps, missing observation
    beats and the observation path of each segment), then the commands are
    issued in order while the capture and alignment models follow them.
    """

    def __init__(self, name, seed, description, obs_mode="file"):
        self.name = name
        self.seed = seed
        self.description = description
        self.obs_mode = obs_mode
        self.rng = np.random.default_rng(seed)
        self.commands = ["# %s: %s" % (name, description), "# seed %d" % seed]
        self.segments = []
        self.switches = []
        self.gaps = []
        self.obs_gaps = []
        self.lines = 0
        self.valid = None
        self.data = None
        self.streams = None
        self.cap_active = CaptureConfig()
        self.cap_shadow = CaptureConfig()
        self.align_active = align.AlignConfig()
        self.align_shadow = align.AlignConfig()
        self.unit = align.AlignUnit()
        self.buffers = {key: np.zeros(obs.CAP_DEPTH, complex) for key in BUFFER_BASE}
        self.known = {key: np.zeros(obs.CAP_DEPTH, bool) for key in BUFFER_BASE}
        self.cap_length = 0
        self.last_capture = None
        self.last_align = None
        self.figures = {}
        self.checks = ["expect"]
        self.now = 0
        self.path_index = 0
        # the earlier alignment cases read neither DELAY nor STATUS bit 10
        self.delay_checks = False
        self.unchecked = []
        self.in_pass = False
        self.apply_in_pass = False
        # the earlier cases read neither the energy, n_0 nor r of a capture
        self.obs_checks = False
        self.cap_decimation = 0
        self.cap_obs_first = 0
        self.adc = [(0, 0, 0)]
        # adaptation as the firmware arm rule sees it
        self.running = False
        self.sup_mode = capture.MODE_FROZEN

    # -------------------------------------------------------------------------
    # command helpers
    # -------------------------------------------------------------------------
    def comment(self, text):
        self.commands.append("# " + text)

    def write(self, addr, data):
        self.commands.append("write %05x %08x" % (addr, data & 0xFFFFFFFF))
        self.now += ACCESS_CYCLES

    def write_err(self, addr, data):
        self.commands.append("write_err %05x %08x" % (addr, data & 0xFFFFFFFF))
        self.now += ACCESS_CYCLES

    def read(self, addr, data, mask=0xFFFFFFFF):
        self.commands.append("read %05x %08x %08x" % (addr, data & mask & 0xFFFFFFFF, mask))
        self.now += ACCESS_CYCLES

    def read_err(self, addr):
        self.commands.append("read_err %05x" % addr)
        self.now += ACCESS_CYCLES

    def poll(self, addr, data, mask, cycles):
        self.commands.append("poll %05x %08x %08x %d" % (addr, data & mask, mask, cycles))

    def wait(self, cycles):
        self.commands.append("wait %d" % cycles)
        self.now += cycles

    def at(self, line):
        assert line > self.now, "at %d comes before the estimated line %d" % (line, self.now)
        self.commands.append("at %d" % line)
        self.now = line

    # -------------------------------------------------------------------------
    # stimulus plan
    # -------------------------------------------------------------------------
    def signal(self, start, lines, settings, rms_dbfs=-15.0, kind="ofdm", frequency=0.0,
               amplitude=0.5, carriers=FOUR_CARRIERS):
        """A signal segment on transmit lines start.. and the observation path that sees it.

        The path applies from the middle of the quiet stretch before the segment.
        """
        count = lines * LANES
        if kind == "ofdm":
            data = ofdm.to_fixed(ofdm.nr_ofdm(count, self.rng, carriers=carriers), rms_dbfs)
        elif kind == "tone":
            data = ofdm.tone(count, frequency, amplitude=amplitude)
        else:
            raise ValueError(kind)
        if self.segments:
            last = self.segments[-1]
            assert start >= last.start + last.lines + 400, "segments too close"
            switch = (last.start + last.lines + obs.TX_LATENCY + start) // 2
        else:
            switch = 0
        self.segments.append(Segment(start, lines, data.reshape(lines, LANES), settings))
        self.switches.append(switch)
        return self.segments[-1]

    def gap(self, first, count):
        """Transmit lines without tvalid."""
        self.gaps.append((first, count))

    def obs_gap(self, first, count):
        """Observation lines without tvalid."""
        self.obs_gaps.append((first, count))

    def build_streams(self, lines, decimation=0, obs_phase=0, adc_changes=()):
        """Transmit and observation streams of the planned segments.

        The observation ADC runs at 1474.56/R Msps with R = 2^decimation and
        gives its beats at the edges k with k mod R = obs_phase. adc_changes
        holds (line, decimation, obs_phase) entries that change the ADC from
        that line on.
        """
        self.lines = lines
        data = np.zeros((lines, LANES), complex)
        valid = np.ones(lines, bool)
        for segment in self.segments:
            data[segment.start:segment.start + segment.lines] = segment.data
        for first, count in self.gaps:
            valid[first:first + count] = False
        data = np.where(valid[:, None], data, 0)
        self.valid = valid
        self.data = data

        # block output at the reset configuration equals its gap-zeroed input
        y_flat = data.ravel()
        obs_data = np.zeros((lines, LANES), complex)
        obs_valid = np.ones(lines, bool)
        for index, segment in enumerate(self.segments):
            first = self.switches[index]
            last = self.switches[index + 1] if index + 1 < len(self.switches) else lines
            link, part = obs.obs_beats_from_y(y_flat, segment.settings, lines)
            obs_data[first:last] = part[first:last]
            obs_valid[first:last] = link[first:last]
        self.adc = [(0, decimation, obs_phase)] + sorted(adc_changes)
        if any(r for _, r, _ in self.adc):
            assert self.obs_mode == "file", "a decimated observation needs the observation file"
            flat = obs_data.ravel()
            for index, (first, r, phase) in enumerate(self.adc):
                last = self.adc[index + 1][0] if index + 1 < len(self.adc) else lines
                beat_valid, beats = capture.adc_beats(flat, r, phase, lines)
                obs_valid[first:last] &= beat_valid[first:last]
                obs_data[first:last] = beats[first:last]
        for first, count in self.obs_gaps:
            obs_valid[first:first + count] = False
        for segment in self.segments:
            if segment.settings.dead == 2:
                first = self.switches[self.segments.index(segment)]
                obs_valid[first:] = False
        obs_data = np.where(obs_valid[:, None], obs_data, 0)
        self.obs_valid = obs_valid
        self.obs_data = obs_data
        self.streams = obs.EdgeStreams(valid, data, data, obs_valid, obs_data)

    def start_streams(self):
        if self.obs_mode == "path":
            assert not self.obs_gaps, "missing observation beats need the observation file"
            self.commands.extend(self.segments[0].settings.commands())
        self.commands.append("expect expect.txt")
        self.commands.append("dump dump.txt")
        self.commands.append("tx tx.txt")
        if self.obs_mode == "file":
            self.commands.append("obs obs.txt")

    def path_switch(self, index):
        """obspath commands for segment index, issued in the quiet stretch before it."""
        if self.obs_mode == "path" and index != self.path_index:
            self.comment("observation path of segment %d" % index)
            self.commands.extend(self.segments[index].settings.commands())
            self.path_index = index

    # -------------------------------------------------------------------------
    # configuration
    # -------------------------------------------------------------------------
    def configure(self, cap=None, align_cfg=None):
        if cap is not None:
            for field, addr in SHADOW.items():
                value = getattr(cap, field)
                if value != getattr(self.cap_shadow, field):
                    self.write(addr, value)
            self.cap_shadow = cap
        if align_cfg is not None:
            for field, addr in ALIGN_SHADOW.items():
                value = getattr(align_cfg, field)
                if value != getattr(self.align_shadow, field):
                    self.write(addr, value & 0x3FFFF if field.startswith("norm") else value)
            self.align_shadow = align_cfg
        self.write(COMMAND, CMD_APPLY)
        self.poll(STATUS, 0, STATUS_APPLY_PENDING, 2000)
        self.cap_active = self.cap_shadow
        self.align_active = self.align_shadow
        if self.in_pass:
            self.apply_in_pass = True
        else:
            self.unit.apply()

    # -------------------------------------------------------------------------
    # capture
    # -------------------------------------------------------------------------
    def arm(self, line, busy_reads=False, stop_after=None, exact=True):
        """Arm at transmit line `line`, wait for the end and check the result."""
        cfg = self.cap_active
        assert capture.firmware_arm_taken(False, self.running, self.sup_mode), \
            "a firmware arm is refused while adaptation runs or outside frozen mode"
        self.at(line)
        following = [i for i, segment in enumerate(self.segments) if segment.start > line]
        if following:
            self.path_switch(following[0])
        self.write(CAP_CONTROL, CAP_ARM)
        arms = range(line + ARM_LATENCY[0], line + ARM_LATENCY[1])
        arm_edge = line + ARM_LATENCY[0]
        if busy_reads:
            self.comment("buffer reads and writes while busy")
            for key in ("u", "y", "obs"):
                self.read_err(BUFFER_BASE[key])
                self.read_err(BUFFER_BASE[key] + 4 * (obs.CAP_DEPTH - 1))
                self.write_err(BUFFER_BASE[key] + 4, 0x12345678)
            self.write_err(CAP_CONTROL, CAP_ARM)
        if stop_after is not None:
            self.wait(stop_after)
            self.write(CAP_CONTROL, CAP_STOP)
            result = obs.CaptureResult(obs.CAP_STOPPED, 0, 0, 0, False, decimation=cfg.decimation)
            self.cap_decimation = cfg.decimation
            self.cap_obs_first = 0
            for key in self.known:
                self.known[key][:] = False
            self.poll(CAP_STATUS, CAP_DONE, CAP_DONE | CAP_BUSY, 200)
            self.read(CAP_STATUS, (obs.CAP_STOPPED << 4) | CAP_DONE | CAP_MANUAL, 0x175)
            self.read(CAP_LENGTH, 0)
            self.read(CAP_OVERRANGE, 0)
            self.read(IRQ_STATUS3, IRQ_CAP_ABORT, IRQ_CAP_DONE | IRQ_CAP_ABORT)
            self.write(IRQ_STATUS3, IRQ_CAP_DONE | IRQ_CAP_ABORT)
            self.last_capture = result
            return result

        result = capture.capture(self.streams, arm_edge, cfg)
        robust = obs.trigger_is_robust(self.streams, arms, cfg)
        if not robust:
            # A window longer than a group starts at the arm edge, so only the
            # outcome that every possible arm edge shares is checked.
            assert not exact, "trigger depends on the arm edge"
            outcomes = {(r.reason, r.length) for r in
                        (capture.capture(self.streams, a, cfg) for a in arms)}
            assert len(outcomes) == 1, "capture outcome depends on the arm edge"
        limit = (result.end_edge - line) + 2000 if result.end_edge > 0 else cfg.timeout + 2000
        self.poll(CAP_STATUS, CAP_DONE, CAP_DONE | CAP_BUSY, limit)
        self.now = max(self.now, result.end_edge if result.end_edge > 0 else line + cfg.timeout)
        status = CAP_DONE | CAP_MANUAL | (result.reason << 4)
        status |= CAP_TRIGGERED if result.triggered else 0
        self.read(CAP_STATUS, status, CAP_STATUS_MASK)
        self.read(CAP_LENGTH, result.length, 0x7FFF)
        if robust:
            self.read(CAP_OVERRANGE, result.overrange, 0xFFFF)
        if self.obs_checks:
            self.read_obs_result(result, robust)
        powers = {obs.trigger(self.streams, a, cfg)[1] for a in arms}
        if len(powers) == 1:
            self.read(CAP_WINDOW_POWER, result.window_power)
        event = IRQ_CAP_DONE if result.reason == obs.CAP_OK else IRQ_CAP_ABORT
        self.read(IRQ_STATUS3, event, IRQ_CAP_DONE | IRQ_CAP_ABORT)
        self.write(IRQ_STATUS3, IRQ_CAP_DONE | IRQ_CAP_ABORT)

        if result.reason == obs.CAP_OK and not robust:
            for key in self.known:
                self.known[key][:] = False
            self.cap_length = result.length
        elif result.reason == obs.CAP_OK:
            for key, values in (("u", result.u), ("y", result.y), ("obs", result.obs)):
                self.buffers[key][:values.size] = values
                self.known[key][:values.size] = True
            self.cap_length = result.length
        else:
            for key in self.known:
                self.known[key][:] = False
        self.cap_decimation = result.decimation
        self.cap_obs_first = result.obs_first
        self.last_capture = result
        figure = ("%s L=%d overrange=%d power=%d trigger line %d"
                  % (obs.CAP_REASONS[result.reason], result.length, result.overrange,
                     result.window_power, result.trigger_edge - obs.CFR_DELAY))
        if result.decimation:
            figure += " r=%d n_0=%d" % (result.decimation, result.obs_first)
        self.figures["capture %d" % len(self.figures)] = figure
        return result

    def supervised_capture(self, arm_edges):
        """The supervisor's capture, armed at one of arm_edges, into the model buffers.

        The trigger must not depend on which of the edges takes the arm, so
        the edges lie in a quiet stretch ahead of a signal segment.
        """
        cfg = self.cap_active
        assert obs.trigger_is_robust(self.streams, arm_edges, cfg), \
            "trigger depends on the arm edge"
        result = capture.capture(self.streams, arm_edges[0], cfg)
        assert result.reason == obs.CAP_OK, "the supervisor's capture must be usable"
        for key, values in (("u", result.u), ("y", result.y), ("obs", result.obs)):
            self.buffers[key][:values.size] = values
            self.known[key][:values.size] = True
        self.cap_length = result.length
        self.cap_decimation = result.decimation
        self.cap_obs_first = result.obs_first
        self.last_capture = result
        self.now = max(self.now, result.end_edge)
        trigger_line = result.trigger_edge - obs.CFR_DELAY
        self.figures["capture %d" % len(self.figures)] = (
            "supervisor L=%d overrange=%d trigger line %d done edge %d"
            % (result.length, result.overrange, trigger_line, result.end_edge))
        return result

    def read_obs_result(self, result, robust):
        """CAP_STATUS.DECIMATION, and E_obs and n_0 when the trigger edge is certain."""
        self.read(CAP_STATUS, result.decimation << CAP_DECIMATION_SHIFT, CAP_DECIMATION_MASK)
        if robust:
            self.read(CAP_OBS_ENERGY_LO, result.energy & 0xFFFFFFFF)
            self.read(CAP_OBS_ENERGY_HI, result.energy >> 32, 0x3FFF)
            self.read(CAP_OBS_FIRST, result.obs_first)

    def read_buffers(self, indices, keys=("u", "y", "obs")):
        for key in keys:
            for n in indices:
                if self.known[key][n]:
                    self.read(BUFFER_BASE[key] + 4 * n, sample_word(self.buffers[key][n]))

    def reset(self, cycles):
        """Reset at the estimated line. Output lines around it are not compared."""
        self.unchecked.append((self.now - 100, self.now + cycles + 100))
        self.commands.append("reset %d" % cycles)
        for key in self.known:
            self.known[key][:] = False
        self.cap_active = CaptureConfig()
        self.cap_shadow = CaptureConfig()
        self.align_active = align.AlignConfig()
        self.align_shadow = align.AlignConfig()
        self.unit = align.AlignUnit()
        self.cap_decimation = 0
        self.cap_obs_first = 0

    # -------------------------------------------------------------------------
    # alignment
    # -------------------------------------------------------------------------
    def align_budget(self, length, window=None):
        window = self.align_active.window if window is None else window
        block, window = align.lengths(length, window)
        return 17 * window + block + 12000

    def align_stop(self, after, length=None, control=ALIGN_STOP):
        """Manual pass stopped after `after` cycles, which releases the phase hold."""
        length = self.cap_length if length is None else length
        self.write(ALIGN_LENGTH, length)
        self.write(ALIGN_CONTROL, ALIGN_START)
        self.wait(after)
        self.read(ALIGN_STATUS, 0x1, 0x3)
        self.write(ALIGN_CONTROL, control)
        self.poll(ALIGN_STATUS, 0x2, 0x3, 64 + 4 * ACCESS_CYCLES)
        self.unit.stop()
        status = 0x2 | 0x4 | (align.ALIGN_STOPPED << 4) | (1 << 16)
        self.read(ALIGN_STATUS, status, self.status_mask())
        self.read_delay()
        self.read(IRQ_STATUS1, IRQ_ALIGN_END | IRQ_ALIGN_FAIL, IRQ_ALIGN_END | IRQ_ALIGN_FAIL)
        self.write(IRQ_STATUS1, IRQ_ALIGN_END | IRQ_ALIGN_FAIL)

    def align(self, length=None, reads_during=(), check_sums=True, during=None,
              control=ALIGN_START):
        """Manual evaluate pass over the capture, with its model result.

        `during` issues commands while the correlation runs, long before its
        update of the holds, and must not change the configuration that the
        correlation uses. An apply there releases both holds when the pass
        ends, and the pass must be one whose own update does not depend on
        whether it read the holds before or after the apply.
        """
        length = self.cap_length if length is None else length
        cfg = self.align_active
        self.write(ALIGN_LENGTH, length)
        self.write(ALIGN_CONTROL, control)
        if reads_during:
            self.comment("buffer reads while the alignment reads the capture")
            for key, n in reads_during:
                self.read(BUFFER_BASE[key] + 4 * n, sample_word(self.buffers[key][n]))
        if during is not None:
            self.in_pass = True
            during()
            self.in_pass = False
        self.poll(ALIGN_STATUS, 0x2, 0x3, self.align_budget(max(length, 1024)))
        self.now += self.align_budget(max(length, 1024))
        result = self.evaluate(length, cfg)
        return self.read_align(result, length, check_sums)

    def evaluate(self, length, cfg):
        """Model of an evaluate pass over the buffers as the model holds them."""
        decimation = self.cap_decimation
        written = {"u": length, "y": length, "obs": capture.sample_count(length, decimation)}
        if align.length_valid(length):
            for key, count in written.items():
                assert self.known[key][:count].all(), "alignment would read unknown samples"
        u = self.buffers["u"][:length]
        o = self.buffers["obs"][:written["obs"]]
        result = self.unit.evaluate(u, o, length, cfg, apply_during=self.apply_in_pass,
                                    decimation=decimation, obs_first=self.cap_obs_first)
        self.apply_in_pass = False
        assert not result.undecided, \
            "the update of a pass that meets an apply depends on when it reads the holds"
        self.last_align = result
        return result

    def read_align(self, result, length, check_sums=True, manual=True):
        """Status, events and results of the last pass, against the model."""
        decimation = self.cap_decimation
        corr = result.correlation
        status = 0x2 | (result.reason << 4) | (int(manual) << 16)
        status |= 0x4 if result.fail else 0
        status |= self.hold_bits()
        mask = self.status_mask()
        if self.obs_checks and align.length_valid(length):
            status |= decimation << ALIGN_DECIMATION_SHIFT
            mask |= ALIGN_DECIMATION_MASK
        self.read(ALIGN_STATUS, status, mask)
        irq = IRQ_ALIGN_END | (IRQ_ALIGN_FAIL if result.fail else 0)
        self.read(IRQ_STATUS1, irq, IRQ_ALIGN_END | IRQ_ALIGN_FAIL)
        self.write(IRQ_STATUS1, IRQ_ALIGN_END | IRQ_ALIGN_FAIL)
        self.read_delay()
        if not align.length_valid(length):
            return result

        # Figures that failed checks did not form read zero.
        regs = ALIGN_BASE
        formed = result.reason in (align.ALIGN_OK, align.ALIGN_CURVATURE)
        self.read(regs + ALIGN_REGS["lag"], corr.lag)
        self.read(regs + ALIGN_REGS["parabola"], corr.parabola if not result.fail else 0)
        self.read(regs + ALIGN_REGS["fraction"], corr.fraction if not result.fail else 0)
        self.read(regs + ALIGN_REGS["peak_lo"], corr.peak & 0xFFFFFFFF)
        self.read(regs + ALIGN_REGS["peak_hi"], corr.peak >> 32, 0xFFFF)
        self.read(regs + ALIGN_REGS["side_lo"], corr.side & 0xFFFFFFFF)
        self.read(regs + ALIGN_REGS["side_hi"], corr.side >> 32, 0xFFFF)
        self.read(regs + ALIGN_REGS["quality"], corr.quality, 0xFFFF)
        self.read(regs + ALIGN_REGS["curvature"], corr.curvature if formed else 0, 0xFFFF)
        self.read(regs + ALIGN_REGS["phase"], result.phase if not result.fail else 0, 0xFFFFF)
        self.read(regs + ALIGN_REGS["window"], corr.window, 0x1FFF)
        self.read(regs + ALIGN_REGS["norm_re"], result.norm_re)
        self.read(regs + ALIGN_REGS["norm_im"], result.norm_im)
        if result.fail:
            return result
        self.read(regs + ALIGN_REGS["block"], corr.block, 0x7FFF)
        gain = ((result.gain_im & 0xFFFF) << 16) | (result.gain_re & 0xFFFF)
        self.read(regs + ALIGN_REGS["gain"], gain)
        if check_sums:
            for key, value in (("err", result.err_energy), ("ref", result.ref_energy),
                               ("obs", result.obs_energy)):
                self.read(regs + ALIGN_REGS[key + "_lo"], value & 0xFFFFFFFF)
                self.read(regs + ALIGN_REGS[key + "_hi"], value >> 32, 0xFFFF)
        nmse = 10 * np.log10(max(result.err_energy, 1) / max(result.ref_energy, 1))
        figure = ("lag %d fraction %d/64 parabola %d/64 q %d kappa %d side %d lobes %d nmse %.1f dB"
                  % (corr.lag, corr.fraction, corr.parabola, corr.quality, corr.curvature,
                     corr.side, corr.lobes, nmse))
        if decimation:
            figure += " r %d observed %d" % (decimation, int(result.observed.sum()))
        self.figures["align %d" % len(self.figures)] = figure
        return result

    def hold_bits(self):
        bits = ALIGN_PHASE_HOLD if self.unit.hold else 0
        if self.delay_checks and self.unit.delay_hold:
            bits |= ALIGN_DELAY_HOLD
        return bits

    def status_mask(self):
        return ALIGN_STATUS_MASK | (ALIGN_DELAY_HOLD if self.delay_checks else 0)

    def read_delay(self):
        """DELAY, the applied delay d_a, in the cases that check the delay hold."""
        if self.delay_checks:
            self.read(ALIGN_BASE + ALIGN_REGS["delay"], self.unit.delay)

    def read_holds(self):
        """Both hold bits of STATUS and DELAY outside a pass."""
        self.read(ALIGN_STATUS, self.hold_bits(), ALIGN_PHASE_HOLD | ALIGN_DELAY_HOLD)
        self.read_delay()

    def check_delay(self, applied, tolerance=3.0 / 64):
        """The model's delay must match the applied residual delay."""
        corr = self.last_align.correlation
        assert corr.ok, "alignment failed in the model"
        error = corr.delay - applied
        assert abs(error) <= tolerance, \
            "model delay %.4f against applied %.4f" % (corr.delay, applied)

    # -------------------------------------------------------------------------
    # output
    # -------------------------------------------------------------------------
    def end(self):
        self.commands.append("end")

    def finish(self):
        if not self.commands or self.commands[-1] != "end":
            self.end()

    def write_folder(self, outdir):
        os.makedirs(outdir, exist_ok=True)
        with open(os.path.join(outdir, "cmd.txt"), "w") as handle:
            handle.write("\n".join(self.commands) + "\n")
        with open(os.path.join(outdir, "tx.txt"), "w") as handle:
            handle.write("\n".join(stream_lines(self.valid, self.data)) + "\n")
        if self.obs_mode == "file":
            with open(os.path.join(outdir, "obs.txt"), "w") as handle:
                handle.write("\n".join(stream_lines(self.obs_valid, self.obs_data)) + "\n")
        compare = np.ones(self.lines, bool)
        for first, last in self.unchecked:
            compare[max(first, 0):last] = False
        with open(os.path.join(outdir, "expect.txt"), "w") as handle:
            handle.write("\n".join(expect_lines(self.valid, self.data, compare)) + "\n")
        np.savez_compressed(os.path.join(outdir, "model.npz"), valid=self.valid, data=self.data,
                            obs_valid=self.obs_valid, obs_data=self.obs_data)
        meta = {
            "name": self.name,
            "seed": self.seed,
            "description": self.description,
            "checks": self.checks,
            "figures": self.figures,
            "regimes": [],
            "windows": [],
            "context": [0, 0],
            "obs_mode": self.obs_mode,
            "segments": [{"start": s.start, "lines": s.lines, "settings": asdict(s.settings)}
                         for s in self.segments],
        }
        with open(os.path.join(outdir, "case.json"), "w") as handle:
            json.dump(meta, handle, indent=1)


def settings(delay, **changes):
    """Observation path whose delay from the block output is `delay` samples."""
    whole = int(np.floor(delay))
    return ObsSettings(delay_samples=whole, fraction=delay - whole, **changes)

