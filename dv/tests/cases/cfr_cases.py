# =============================================================================
# cfr_cases.py : peak cancellation, drain, pulse tables and PAPR
# =============================================================================

import json
import os

import numpy as np

from tdpd_model import cfr, cfrcheck, ofdm, regmap, stimulus
from tdpd_model.case import Case
from tdpd_model.cfr import CfrConfig
from tdpd_model.cfrcheck import Apply, Record, Segment
from tdpd_model.stream import LANES

from .common import Entry

# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------
COUNTER_ADDRESS = {
    "clip": regmap.CFR_CLIP_COUNT,
    "over_a": regmap.CFR_A_OVER_COUNT,
    "over_b": regmap.CFR_B_OVER_COUNT,
    "peaks_a": regmap.CFR_A_PEAK_COUNT,
    "cancel_a": regmap.CFR_A_CANCEL_COUNT,
    "drop_a": regmap.CFR_A_DROP_COUNT,
    "peaks_b": regmap.CFR_B_PEAK_COUNT,
    "cancel_b": regmap.CFR_B_CANCEL_COUNT,
    "drop_b": regmap.CFR_B_DROP_COUNT,
}
PULSE_BASE = (regmap.address("CFR_A_PULSE"), regmap.address("CFR_B_PULSE"))
IRQ_CFR_DROP_A = 1 << 19
IRQ_CFR_DROP_B = 1 << 20

SUP_MODE = 0x1A0
CAP_LENGTH_K = 0x140
CAP_POWER_LOW = 0x148
ALIGN_WINDOW = 0x160
SUP_STATUS = 0x70000
STATE_SHIFT = 16
STATE_FIELD = 0x1F << STATE_SHIFT
STATE_CAPTURE = 3

FULL_SCALE = 32768
SAMPLE_RATE = 1474.56e6
SUBCARRIER = 30e3

# -----------------------------------------------------------------------------
# User settings
# -----------------------------------------------------------------------------
# Levels in dB above the carrier RMS. Stage A takes the large peaks, stage B
# the peaks that the sum of close pulses brings back, and the clip sits at the
# PAPR target as a backstop.
PAPR_RMS_DBFS = -12.0
STAGE_A_DB = 7.6
STAGE_B_DB = 7.4
CLIP_DB = 7.5
PULSE_BETA = 6.0


def cancellation_pulse(carriers, beta=PULSE_BETA):
    """Tap words of a Kaiser-windowed pulse that covers the occupied band of every carrier.

    Each carrier contributes a sinc over its occupied bandwidth, shifted to its
    centre, so the cancellation noise stays inside the carriers. Tap 128 is
    0x7FFF, which takes a lone peak down to the threshold.
    """
    rate = 2 * SAMPLE_RATE
    t = (np.arange(cfr.PULSE_TAPS) - cfr.PULSE_CENTRE) / rate
    shape = np.zeros(cfr.PULSE_TAPS, complex)
    for offset, count, _ in carriers:
        width = count * SUBCARRIER
        shape += width * np.sinc(width * t) * np.exp(2j * np.pi * offset * t)
    shape *= np.kaiser(cfr.PULSE_TAPS + 1, beta)[:cfr.PULSE_TAPS]
    shape *= 32767 / shape[cfr.PULSE_CENTRE].real
    taps = np.clip(np.round(shape.real), -32768, 32767) + 1j * np.clip(np.round(shape.imag), -32768, 32767)
    return cfr.pulse_words(taps)


def level(rms_dbfs, above_db):
    return int(round(FULL_SCALE * 10 ** ((rms_dbfs + above_db) / 20)))


def papr_settings(carriers, rms_dbfs=PAPR_RMS_DBFS, generators=8):
    """Both stages and the clip for a PAPR of 7.5 dB at 1e-4 on the given carriers."""
    pulse = cancellation_pulse(carriers)
    return CfrConfig(stage_enable=(True, True),
                     stage_threshold=(level(rms_dbfs, STAGE_A_DB), level(rms_dbfs, STAGE_B_DB)),
                     clip_enable=True, clip_level=level(rms_dbfs, CLIP_DB),
                     stage_generators=(generators, generators),
                     pulse=(pulse, pulse))


def random_pulse(rng, centre=0x7FFF, bits=16):
    """Tap words over the given range, with a real centre tap."""
    high = 1 << (bits - 1)
    taps = rng.integers(-high, high, cfr.PULSE_TAPS) + 1j * rng.integers(-high, high, cfr.PULSE_TAPS)
    taps[cfr.PULSE_CENTRE] = centre
    return cfr.pulse_words(taps)


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def add_bump(signal, centre, amplitude, phase, width=1.2, reach=24):
    """Add a narrow band-limited bump; a centre on a half sample puts its peak on an odd 2x position."""
    lo = max(0, int(centre) - reach)
    hi = min(signal.size, int(centre) + reach + 1)
    n = np.arange(lo, hi)
    shape = np.sinc((n - centre) / width) * np.exp(-((n - centre) / (4 * width)) ** 2)
    signal[lo:hi] += amplitude * FULL_SCALE * shape * np.exp(1j * phase)


def quantize(signal):
    re = np.clip(np.round(signal.real), -32768, 32767)
    im = np.clip(np.round(signal.imag), -32768, 32767)
    return re + 1j * im


def background(rng, lines, rms_dbfs):
    return stimulus.ofdm_lines(rng, lines, rms_dbfs).ravel().astype(complex)


# -----------------------------------------------------------------------------
# Case builder
# -----------------------------------------------------------------------------
class CfrCase(Case):
    """Case whose output is the CFR model with the identity set.

    Applies under traffic take effect at a drain edge that the post-check
    finds in a window of lines, and resets split the stream into segments.
    """

    def __init__(self, name, seed, description):
        super().__init__(name, seed, description)
        self.read(regmap.ID, 0x54445044)
        self.read(regmap.LATENCY, 94)
        # a reset sets both tables to zero
        self.tables = [cfr.ZERO_PULSE, cfr.ZERO_PULSE]
        self.segments = [Segment(start=0, stop=0, configs=[CfrConfig()])]
        self.records = []
        self.checks = ["expect", "cfr_path"]
        self.max_cycles = 0
        self.obs_lines = 0

    @property
    def segment(self):
        return self.segments[-1]

    # pulse tables and settings
    def write_pulse(self, stage, words, strobes=None):
        assert not self.active_cfr.stage_enable[stage], "table written while the stage is enabled"
        table = list(self.tables[stage])
        for tap, word in enumerate(words):
            if strobes is None:
                self.write(PULSE_BASE[stage] + 4 * tap, word)
                table[tap] = word
            else:
                strobe = int(strobes[tap])
                self.commands.append("write_strb %05x %08x %x" % (PULSE_BASE[stage] + 4 * tap, word, strobe))
                mask = sum(0xFF << (8 * b) for b in range(4) if strobe >> b & 1)
                table[tap] = (table[tap] & ~mask) | (word & mask)
        self.tables[stage] = tuple(table)
        self._set_tables()

    def _set_tables(self):
        pulse = tuple(self.tables)
        self.shadow_cfr = CfrConfig(**{**self.shadow_cfr.__dict__, "pulse": pulse})
        self.active_cfr = CfrConfig(**{**self.active_cfr.__dict__, "pulse": pulse})
        self.segment.configs[-1] = self.active_cfr

    def read_pulse(self, stage, taps):
        for tap in taps:
            self.read(PULSE_BASE[stage] + 4 * tap, self.tables[stage][tap])

    def set_shadow(self, cfg):
        self.set_cfr(cfg)
        self.write(regmap.CFR_A_GENERATORS, cfg.stage_generators[0])
        self.write(regmap.CFR_B_GENERATORS, cfg.stage_generators[1])
        self.shadow_cfr = CfrConfig(**{**cfg.__dict__, "pulse": tuple(self.tables)})

    def configure(self, cfg):
        """Settings applied before the stream starts."""
        assert not self.streaming
        self.set_shadow(cfg)
        self.write(regmap.COMMAND, regmap.CMD_APPLY)
        self.poll(regmap.STATUS, 0, regmap.STATUS_APPLY_PENDING)
        self.active_cfr = self.shadow_cfr
        self.segment.configs[-1] = self.active_cfr

    def clear_counters(self):
        for address in COUNTER_ADDRESS.values():
            self.write(address, 0)

    def apply_traffic(self, line, cfg, window, note, prepare=200, poll=2000, draining=False):
        """Apply under traffic; the drain edge lies in lines line to line + window.

        With `draining`, the status read that follows the command must find
        the apply waiting for the drain, which the case makes last about 30
        cycles by keeping every generator busy.
        """
        self.at(line - prepare)
        self.set_shadow(cfg)
        self.at(line)
        self.write(regmap.COMMAND, regmap.CMD_APPLY)
        if draining:
            both = regmap.STATUS_APPLY_PENDING | regmap.STATUS_DRAINING
            self.read(regmap.STATUS, both, both)
        self.active_cfr = self.shadow_cfr
        self.segment.applies.append(Apply(lo=line, hi=line + window, note=note))
        self.segment.configs.append(self.active_cfr)
        self.poll(regmap.STATUS, 0, regmap.STATUS_APPLY_PENDING, poll)

    def reset_at(self, line, cycles):
        """Reset with rst_n low at lines line to line + cycles - 1; the next line is not taken."""
        self.at(line)
        self.commands.append("reset %d" % cycles)
        self.segment.stop = line
        self.segments.append(Segment(start=line + cycles + 1, stop=0, configs=[CfrConfig()]))
        self._after_reset()

    def reset_now(self, cycles):
        """Reset outside the stream; the next command is in the first cycle after it."""
        assert not self.streaming
        self.commands.append("reset %d" % cycles)
        self._after_reset()

    def _after_reset(self):
        self.tables = [cfr.ZERO_PULSE, cfr.ZERO_PULSE]
        self.shadow_cfr = CfrConfig()
        self.active_cfr = CfrConfig()
        self._set_tables()

    def record(self, kind):
        self.commands.append("record %05x" % COUNTER_ADDRESS[kind])
        self.records.append(Record(segment=len(self.segments) - 1, kind=kind))

    def record_all(self):
        for kind in cfrcheck.COUNTER_KINDS:
            self.record(kind)

    def read_counters(self, kinds=cfrcheck.COUNTER_KINDS):
        """Counter reads with values from the model; only for segments without applies."""
        self.commands.append("@counters %s" % " ".join(kinds))

    # model
    def run_model(self):
        lines = len(self.valid)
        self.segments[-1].stop = lines
        drains = [[a.lo for a in s.applies] for s in self.segments]
        out_valid, out_data, fronts = cfrcheck.model_lines(self.valid, self.data, self.segments, drains)
        # After an apply the allocations of a busy stage depend on the drain
        # edge for as long as its generators stay busy, so the testbench
        # compares the lines before the first apply of a segment and the
        # post-check every line.
        compare = np.ones(lines, bool)
        for segment in self.segments:
            if segment.applies:
                compare[max(0, segment.applies[0].lo - cfrcheck.EFFECT_BEFORE):segment.stop] = False
        self.fronts = fronts
        self.expect = (out_valid, out_data, compare)
        self.model_valid = out_valid
        self.model_data = out_data

    def finish(self):
        self.run_model()
        commands = []
        for command in self.commands:
            if command.startswith("@counters"):
                segment = len(self.segments) - 1
                assert not self.segments[segment].applies, "counters after an apply are recorded"
                front = self.fronts[segment][0]
                part = self.segments[segment]
                for kind in command.split()[1:]:
                    value = cfrcheck.counter(front, self.valid[part.start:part.stop], kind)
                    commands.append("read %05x %08x ffffffff" % (COUNTER_ADDRESS[kind], value))
                    self.figures["%s count" % kind] = value
            else:
                commands.append(command)
        self.commands = commands + ["end"]

    def write_folder(self, outdir):
        super().write_folder(outdir)
        path = os.path.join(outdir, "case.json")
        with open(path) as handle:
            meta = json.load(handle)
        meta["cfr"] = cfrcheck.plan_meta(self.segments, self.records)
        if self.max_cycles:
            meta["max_cycles"] = self.max_cycles
        if self.obs_lines:
            with open(os.path.join(outdir, "obs_zero.txt"), "w") as handle:
                handle.write(("1 " + "0" * 32 + "\n") * self.obs_lines)
        with open(path, "w") as handle:
            json.dump(meta, handle)


def papr_report(case):
    """PAPR and EVM of the model output, for the generator log."""
    valid = case.model_valid
    x = np.where(case.valid[:, None], case.data, 0)
    out, inp, evm = cfrcheck.papr_figures(valid, case.model_data, x)
    case.figures["model PAPR at 1e-4"] = "%.2f dB (95 %% %.2f to %.2f)" % (out.db, out.low_db, out.high_db)
    case.figures["input PAPR at 1e-4"] = "%.2f dB" % inp.db
    case.figures["model EVM"] = "%.2f %%" % evm.percent


# -----------------------------------------------------------------------------
# PAPR and EVM
# -----------------------------------------------------------------------------
PAPR_LINES = 1 << 18


def papr_case(carriers, label):
    def builder(name, seed):
        case = CfrCase(name, seed, "PAPR and EVM with both stages and the clip, %s" % label)
        rng = case.rng
        cfg = papr_settings(carriers)
        for stage in range(2):
            case.write_pulse(stage, cfg.pulse[stage])
        case.read_pulse(0, [0, 127, 128, 129, 255])
        case.configure(cfg)
        case.clear_counters()
        case.checks.append("cfr_papr")
        valid = np.ones(PAPR_LINES, bool)
        data = stimulus.ofdm_lines(rng, PAPR_LINES, PAPR_RMS_DBFS, carriers)
        case.start_stream(valid, data)
        case.end_stream()
        case.read_counters()
        case.run_model()
        papr_report(case)
        return case
    return builder


# -----------------------------------------------------------------------------
# Close peaks across beat edges
# -----------------------------------------------------------------------------
def group_edge(name, seed):
    case = CfrCase(name, seed, "two and three peaks within 16 samples of a beat edge, even and odd 2x positions")
    rng = case.rng
    lines = 24000
    carriers = stimulus.FOUR_CARRIERS
    pulse = cancellation_pulse(carriers)
    case.write_pulse(0, pulse)
    case.write_pulse(1, random_pulse(rng, centre=0x6000, bits=12))
    cfg = CfrConfig(stage_enable=(True, True), stage_threshold=(0x3000, 0x3400),
                    clip_enable=True, clip_level=0x5000, stage_generators=(8, 8))
    case.configure(cfg)
    case.clear_counters()

    signal = background(rng, lines, -26.0)
    edges = []
    edge_line = 200
    while edge_line < lines - 200:
        edge = 4 * edge_line
        count = 2 + int(rng.integers(0, 2))
        offsets = rng.choice(np.arange(-16, 16), count, replace=False)
        # at least one peak on each side of the edge
        offsets[0] = -int(rng.integers(1, 17))
        offsets[1] = int(rng.integers(0, 16))
        for offset in offsets:
            odd = bool(rng.integers(0, 2))
            centre = edge + int(offset) + (0.5 if odd else 0.0)
            add_bump(signal, centre, float(rng.uniform(0.45, 0.95)), float(rng.uniform(-np.pi, np.pi)))
        edges.append(edge_line)
        edge_line += int(rng.integers(20, 90))
    data = quantize(signal).reshape(lines, LANES)
    valid = stimulus.gap_pattern(rng, lines, gap_probability=0.001, longest=20)
    data = stimulus.with_garbage(rng, valid, data)
    case.start_stream(valid, data)
    case.end_stream()
    case.read_counters()
    case.run_model()

    # the stimulus must put peaks on both sides of the edges, at both parities
    front = case.fronts[0][0]
    allocations = [a for a in front.allocations if a.stage == 0]
    positions = np.array([a.position for a in allocations])
    near = 0
    for edge_line in edges:
        beats = front.peaks[0][edge_line - 4:edge_line + 4]
        near += int(beats[:4].sum() > 0 and beats[4:].sum() > 0)
    triple = sum(int(front.peaks[0][edge_line - 4:edge_line + 4].sum() >= 3) for edge_line in edges)
    case.figures["edges with three or more stage A peaks within 16 samples"] = triple
    case.figures["edges"] = len(edges)
    case.figures["edges with stage A peaks on both sides"] = near
    case.figures["stage A allocations at even and odd 2x positions"] = (
        int((positions % 2 == 0).sum()), int((positions % 2 == 1).sum()))
    assert near > 0.8 * len(edges) and triple > 0.2 * len(edges)
    assert (positions % 2 == 0).sum() > 50 and (positions % 2 == 1).sum() > 50
    return case


# -----------------------------------------------------------------------------
# More peaks than generators
# -----------------------------------------------------------------------------
def drop_case(name, seed):
    case = CfrCase(name, seed, "peak bursts on every beat with fewer generators than peaks")
    rng = case.rng
    lines = 16000
    case.write_pulse(0, random_pulse(rng, bits=14))
    case.write_pulse(1, random_pulse(rng, centre=0x4000, bits=13))
    cfg = CfrConfig(stage_enable=(True, True), stage_threshold=(0x2800, 0x3000),
                    clip_enable=False, stage_generators=(3, 5))
    case.configure(cfg)
    case.clear_counters()
    case.write(regmap.IRQ_STATUS0, 0xFFFFFFFF)

    signal = background(rng, lines, -22.0)
    line = 100
    while line < lines - 200:
        length = int(rng.integers(4, 40))
        for beat in range(length):
            centre = 4 * (line + beat) + int(rng.integers(0, 4)) + 0.5 * int(rng.integers(0, 2))
            add_bump(signal, centre, float(rng.uniform(0.4, 0.9)), float(rng.uniform(-np.pi, np.pi)), width=0.9)
        line += length + int(rng.integers(5, 60))
    hot = stimulus.ofdm_lines(rng, 3000, -6.0).ravel()
    signal[-4 * 3200:-4 * 200] = hot
    data = quantize(signal).reshape(lines, LANES)
    valid = stimulus.gap_pattern(rng, lines, gap_probability=0.0005)
    data = stimulus.with_garbage(rng, valid, data)
    case.start_stream(valid, data)
    case.end_stream()
    case.read_counters()
    case.run_model()
    front = case.fronts[0][0]
    assert front.dropped[0].sum() > 500 and front.dropped[1].sum() > 0
    case.read(regmap.IRQ_STATUS0, IRQ_CFR_DROP_A | IRQ_CFR_DROP_B, IRQ_CFR_DROP_A | IRQ_CFR_DROP_B)
    return case


# -----------------------------------------------------------------------------
# Threshold, tone and zero input
# -----------------------------------------------------------------------------
THRESHOLD = 25000


def threshold_case(name, seed):
    """Samples exactly at the threshold are no peaks, one LSB of power above it they are."""
    case = CfrCase(name, seed, "peaks exactly at and just above the threshold")
    rng = case.rng
    lines = 6000
    case.write_pulse(0, random_pulse(rng, bits=15))
    case.write_pulse(1, random_pulse(rng, bits=15))
    cfg = CfrConfig(stage_enable=(True, True), stage_threshold=(THRESHOLD, THRESHOLD),
                    clip_enable=True, clip_level=THRESHOLD, stage_generators=(8, 8))
    case.configure(cfg)
    case.clear_counters()

    # |x|^2 = T^2 from the 3-4-5 triangle, and T^2 + 1 on the axes
    at = [15000 + 20000j, -20000 + 15000j, 7000 - 24000j, -25000 + 0j]
    above = [25000 + 1j, 1 - 25000j, 15000 + 20001j, -20001 - 15000j]
    # Two equal samples between zeros interpolate to floor((2 h_0 a + 2^14) / 2^15),
    # which is (15000, 20000) for a = (12295, 16393) and (15000, 20001) for
    # a = (12295, 16394), so the odd 2x position lands at T^2 and at T^2 + 40001.
    odd = {2: 12295 + 16393j, 3: 12295 + 16394j}
    signal = np.zeros(4 * lines, complex)
    index = 400
    kinds = []
    while index < signal.size - 400:
        kind = int(rng.integers(0, 4))
        if kind < 2:
            value = (at if kind == 0 else above)[int(rng.integers(0, 4))]
            # a lone sample over small neighbours keeps the interpolated samples low
            signal[index] = value
            signal[index - 1] = value * 0.05
            signal[index + 1] = value * 0.05
        else:
            signal[index] = signal[index + 1] = odd[kind]
        kinds.append(kind)
        index += int(rng.integers(40, 400))
    data = quantize(signal).reshape(lines, LANES)
    valid = np.ones(lines, bool)
    case.start_stream(valid, data)
    case.end_stream()
    case.read_counters()
    case.run_model()
    front = case.fronts[0][0]
    assert front.peaks[0].sum() == kinds.count(1) + kinds.count(3)
    odd_peaks = [a.position % 2 for a in front.allocations if a.stage == 0]
    assert sum(odd_peaks) == kinds.count(3)
    case.figures["even samples at and above the threshold"] = (kinds.count(0), kinds.count(1))
    case.figures["odd 2x samples at and above the threshold"] = (kinds.count(2), kinds.count(3))
    return case


def tone_case(name, seed):
    case = CfrCase(name, seed, "full-scale tones with both stages and the clip")
    rng = case.rng
    lines = 12000
    case.write_pulse(0, cancellation_pulse(stimulus.FOUR_CARRIERS))
    case.write_pulse(1, random_pulse(rng))
    cfg = CfrConfig(stage_enable=(True, True), stage_threshold=(0x6000, 0x5000),
                    clip_enable=True, clip_level=0x5800, stage_generators=(8, 8))
    case.configure(cfg)
    case.clear_counters()
    samples = 4 * lines
    third = samples // 3
    tone = np.concatenate([
        ofdm.tone(third, 1.0e6, amplitude=1.0),
        ofdm.tone(third, -200.0e6, amplitude=1.0, phase=0.3),
        ofdm.tone(samples - 2 * third, 368.64e6, amplitude=1.0, phase=np.pi / 4),
    ]).reshape(lines, LANES)
    valid = np.ones(lines, bool)
    valid[5000:5040] = False
    data = stimulus.with_garbage(rng, valid, tone)
    case.start_stream(valid, data)
    case.end_stream()
    case.read_counters()
    case.run_model()
    return case


def zero_case(name, seed):
    case = CfrCase(name, seed, "zero input with both stages and the clip at their lowest levels")
    rng = case.rng
    lines = 4000
    case.write_pulse(0, random_pulse(rng))
    case.write_pulse(1, random_pulse(rng))
    cfg = CfrConfig(stage_enable=(True, True), stage_threshold=(0, 0), clip_enable=True, clip_level=0,
                    stage_generators=(8, 8))
    case.configure(cfg)
    case.clear_counters()
    valid = stimulus.gap_pattern(rng, lines, gap_probability=0.005)
    data = stimulus.with_garbage(rng, valid, np.zeros((lines, LANES), complex))
    case.start_stream(valid, data)
    case.end_stream()
    case.read_counters()
    return case


# -----------------------------------------------------------------------------
# Applies with pulses in flight
# -----------------------------------------------------------------------------
def dense_peaks(rng, lines, rms_dbfs=-24.0, amplitude=(0.5, 0.9)):
    """One narrow peak in every beat over low-level OFDM."""
    signal = background(rng, lines, rms_dbfs)
    for line in range(lines):
        centre = 4 * line + int(rng.integers(0, 4)) + 0.5 * int(rng.integers(0, 2))
        add_bump(signal, centre, float(rng.uniform(*amplitude)), float(rng.uniform(-np.pi, np.pi)), width=0.8)
    return quantize(signal).reshape(lines, LANES)


def drain_case(name, seed):
    case = CfrCase(name, seed, "applies that disable each stage with eight pulses in flight")
    rng = case.rng
    lines = 9000
    case.write_pulse(0, cancellation_pulse(stimulus.FOUR_CARRIERS))
    case.write_pulse(1, random_pulse(rng, centre=0x5000, bits=13))
    both = CfrConfig(stage_enable=(True, True), stage_threshold=(0x2400, 0x2C00),
                     clip_enable=True, clip_level=0x6000, stage_generators=(8, 8))
    case.configure(both)
    case.clear_counters()
    data = dense_peaks(rng, lines)
    valid = np.ones(lines, bool)
    case.start_stream(valid, data)

    only_b = CfrConfig(**{**both.__dict__, "stage_enable": (False, True)})
    case.apply_traffic(3000, only_b, 60, "stage A disable", draining=True)
    # the disabled stage's table can be written at once, under traffic
    case.write_pulse(0, random_pulse(rng, centre=0x7000, bits=14))
    case.read_pulse(0, range(120, 136))
    case.apply_traffic(6000, CfrConfig(**{**only_b.__dict__, "stage_enable": (False, False)}), 60,
                       "stage B disable")
    case.end_stream()
    case.record_all()
    case.run_model()

    # drain edges of the window meet seven or eight stage A generators playing
    front, _ = cfrcheck.segment_front(case.valid, case.data, case.segments[0], [])
    edges = np.array([a.edge for a in front.allocations if a.stage == 0])
    busy = [int(((edges > drain - cfr.BUSY_EDGES) & (edges <= drain)).sum()) for drain in range(3000, 3041)]
    case.figures["busy stage A generators at the drain edges of the first window"] = (min(busy), max(busy))
    assert max(busy) == 8 and min(busy) >= 7, busy
    return case


def generators_case(name, seed):
    """Generator counts from 1 to 8 changed by applies with every generator playing."""
    case = CfrCase(name, seed, "generator counts changed under traffic with pulses in flight")
    rng = case.rng
    counts = [(1, 8), (8, 1), (2, 7), (7, 3), (4, 4), (6, 2), (3, 6), (5, 5)]
    spacing = 1500
    lines = spacing * (len(counts) + 1)
    case.write_pulse(0, random_pulse(rng, centre=0x6000, bits=13))
    case.write_pulse(1, cancellation_pulse(stimulus.FOUR_CARRIERS))
    cfg = CfrConfig(stage_enable=(True, True), stage_threshold=(0x2400, 0x2C00),
                    clip_enable=True, clip_level=0x6000, stage_generators=counts[0])
    case.configure(cfg)
    case.clear_counters()
    data = dense_peaks(rng, lines)
    valid = stimulus.gap_pattern(rng, lines, gap_probability=0.0005)
    data = stimulus.with_garbage(rng, valid, data)
    case.start_stream(valid, data)
    for index, pair in enumerate(counts[1:], start=1):
        cfg = CfrConfig(**{**cfg.__dict__, "stage_generators": pair})
        case.apply_traffic(spacing * index, cfg, 60, "generators %d and %d" % pair)
    case.end_stream()
    case.record_all()
    return case


def capture_apply(name, seed):
    """Apply requested while the supervisor captures; allocation goes on until the safe point."""
    case = CfrCase(name, seed, "apply requested in mid-capture, taken at the safe point")
    rng = case.rng
    lines = 40000
    case.write_pulse(0, cancellation_pulse(stimulus.FOUR_CARRIERS))
    case.write_pulse(1, cancellation_pulse(stimulus.FOUR_CARRIERS))
    cfg = CfrConfig(stage_enable=(True, True), stage_threshold=(0x2400, 0x2C00),
                    clip_enable=True, clip_level=0x6000, stage_generators=(8, 8))
    case.write(CAP_LENGTH_K, 1)
    case.write(CAP_POWER_LOW, 0)
    case.write(ALIGN_WINDOW, 512)
    case.write(SUP_MODE, 1)
    case.configure(cfg)
    case.clear_counters()
    data = dense_peaks(rng, lines)
    valid = np.ones(lines, bool)
    case.commands.append("obs obs_zero.txt")
    case.obs_lines = lines + 400
    case.start_stream(valid, data)

    # the capture cycle starts at line 1000, and the apply is written as soon
    # as the supervisor is seen in its capture state
    after = CfrConfig(**{**cfg.__dict__, "stage_threshold": (0x2800, 0x3000), "stage_generators": (2, 4)})
    case.at(900)
    case.set_shadow(after)
    case.at(1000)
    case.write(regmap.COMMAND, regmap.CMD_START)
    case.poll(SUP_STATUS, STATE_CAPTURE << STATE_SHIFT, STATE_FIELD, 4000)
    case.write(regmap.COMMAND, regmap.CMD_APPLY)
    case.read(SUP_STATUS, STATE_CAPTURE << STATE_SHIFT, STATE_FIELD)
    case.read(regmap.STATUS, regmap.STATUS_APPLY_PENDING, regmap.STATUS_APPLY_PENDING | regmap.STATUS_DRAINING)
    case.active_cfr = case.shadow_cfr
    case.segment.applies.append(Apply(lo=1000, hi=36000, note="apply in mid-capture"))
    case.segment.configs.append(case.active_cfr)
    case.poll(regmap.STATUS, 0, regmap.STATUS_APPLY_PENDING, 200000)
    case.write(regmap.COMMAND, regmap.CMD_STOP)
    case.end_stream()
    case.record_all()
    case.max_cycles = lines + 100000
    return case


# -----------------------------------------------------------------------------
# Pulse-table access and reset
# -----------------------------------------------------------------------------
def table_access(name, seed):
    case = CfrCase(name, seed, "pulse-table writes and reads, strobes, refusals and the first cycle after reset")
    rng = case.rng
    for stage in range(2):
        case.write_pulse(stage, random_pulse(rng))
        case.read_pulse(stage, range(cfr.PULSE_TAPS))
    # byte strobes, including none
    strobes = rng.integers(0, 16, cfr.PULSE_TAPS)
    case.write_pulse(1, random_pulse(rng), strobes=strobes)
    case.read_pulse(1, range(cfr.PULSE_TAPS))

    # refused while the stage is enabled, and the other table stays open
    cfg = CfrConfig(stage_enable=(True, False), stage_threshold=(0x3000, 0x7FFF), stage_generators=(8, 8))
    case.configure(cfg)
    case.write_err(PULSE_BASE[0] + 4 * 7, 0x12345678)
    case.read_err(PULSE_BASE[0] + 4 * 7)
    case.read_err(PULSE_BASE[0] + 4 * 128)
    case.write(PULSE_BASE[1] + 4 * 9, 0x0BAD0BAD)
    case.tables[1] = case.tables[1][:9] + (0x0BAD0BAD,) + case.tables[1][10:]
    case._set_tables()
    case.read_pulse(1, [8, 9, 10])
    # words that the window does not list
    for offset in (0x24, 0x40, 0x0FFC, 0x1400, 0x1FFC, 0x2400, 0x3000):
        case.read_err(regmap.CFR_BASE + offset)
        case.write_err(regmap.CFR_BASE + offset, 0xFFFFFFFF)

    # reset, then a read and a write in the first cycle after it; the reset
    # sets both tables to zero
    case.reset_now(3)
    case.read_pulse(0, [7])
    case.write(PULSE_BASE[0] + 4 * 7, 0x7FFF8001)
    case.tables[0] = case.tables[0][:7] + (0x7FFF8001,) + case.tables[0][8:]
    case._set_tables()
    case.read_pulse(0, range(cfr.PULSE_TAPS))
    case.read_pulse(1, range(cfr.PULSE_TAPS))
    case.reset_now(1)
    case.write(PULSE_BASE[1] + 4 * 200, 0x00017FFF)
    case.tables[1] = case.tables[1][:200] + (0x00017FFF,) + case.tables[1][201:]
    case._set_tables()
    case.read_pulse(1, [199, 200, 201])
    case.read_pulse(0, [6, 7, 8])
    case.read(regmap.ACTIVE_OFFSET + regmap.CFR_A_ENABLE, 0)

    # new tables cancel peaks after the resets
    for stage in range(2):
        case.write_pulse(stage, random_pulse(rng, centre=0x6000, bits=13))
    cfg = CfrConfig(stage_enable=(True, True), stage_threshold=(0x3000, 0x3800), clip_enable=True,
                    clip_level=0x6000, stage_generators=(4, 8))
    case.configure(cfg)
    case.clear_counters()
    lines = 3000
    data = dense_peaks(rng, lines)
    case.start_stream(np.ones(lines, bool), data)
    case.end_stream()
    case.read_counters()
    return case


def reset_traffic(name, seed):
    case = CfrCase(name, seed, "resets in mid-traffic with pulses in flight, stages enabled again after them")
    rng = case.rng
    lines = 14000
    case.write_pulse(0, cancellation_pulse(stimulus.FOUR_CARRIERS))
    case.write_pulse(1, random_pulse(rng, centre=0x5000, bits=13))
    cfg = CfrConfig(stage_enable=(True, True), stage_threshold=(0x2400, 0x2C00),
                    clip_enable=True, clip_level=0x6000, stage_generators=(8, 6))
    case.configure(cfg)
    case.clear_counters()
    data = dense_peaks(rng, lines)
    valid = stimulus.gap_pattern(rng, lines, gap_probability=0.001)
    data = stimulus.with_garbage(rng, valid, data)
    case.start_stream(valid, data)

    # the first access after each reset reads a table that the reset cleared,
    # and new tables are written under traffic before the stages return
    case.reset_at(3000, 3)
    case.read_pulse(0, [128])
    case.write_pulse(0, random_pulse(rng, centre=0x7000, bits=14))
    case.write_pulse(1, cancellation_pulse(stimulus.FOUR_CARRIERS))
    case.apply_traffic(6000, cfg, 60, "stages enabled after the first reset")
    case.reset_at(9000, 1)
    case.read_pulse(1, [128])
    case.write_pulse(1, random_pulse(rng, centre=0x5000, bits=13))
    case.apply_traffic(12000, cfg, 60, "stages enabled after the second reset, stage A table zero")
    case.end_stream()
    case.record_all()
    return case


CASES = {
    "cfr_papr_100m": Entry(papr_case(((0.0, 3276, "64qam"),), "100 MHz carrier"), 4001,
                           "PAPR and EVM, 100 MHz carrier"),
    "cfr_papr_400m": Entry(papr_case(stimulus.FOUR_CARRIERS, "four carriers over 400 MHz"), 4002,
                           "PAPR and EVM, four carriers over 400 MHz"),
    "cfr_papr_100m_s2": Entry(papr_case(((0.0, 3276, "64qam"),), "100 MHz carrier"), 2,
                              "PAPR and EVM, 100 MHz carrier, stimulus seed 2"),
    "cfr_papr_100m_s3": Entry(papr_case(((0.0, 3276, "64qam"),), "100 MHz carrier"), 3,
                              "PAPR and EVM, 100 MHz carrier, stimulus seed 3"),
    "cfr_papr_100m_s11": Entry(papr_case(((0.0, 3276, "64qam"),), "100 MHz carrier"), 11,
                               "PAPR and EVM, 100 MHz carrier, stimulus seed 11"),
    "cfr_papr_400m_s2": Entry(papr_case(stimulus.FOUR_CARRIERS, "four carriers over 400 MHz"), 2,
                              "PAPR and EVM, four carriers over 400 MHz, stimulus seed 2"),
    "cfr_papr_400m_s3": Entry(papr_case(stimulus.FOUR_CARRIERS, "four carriers over 400 MHz"), 3,
                              "PAPR and EVM, four carriers over 400 MHz, stimulus seed 3"),
    "cfr_papr_400m_s8": Entry(papr_case(stimulus.FOUR_CARRIERS, "four carriers over 400 MHz"), 8,
                              "PAPR and EVM, four carriers over 400 MHz, stimulus seed 8"),
    "cfr_group_edge": Entry(group_edge, 4003, "close peaks across beat edges"),
    "cfr_drop": Entry(drop_case, 4004, "more peaks than generators"),
    "cfr_threshold": Entry(threshold_case, 4005, "peaks at and above the threshold"),
    "cfr_tone": Entry(tone_case, 4006, "full-scale tones"),
    "cfr_zero": Entry(zero_case, 4007, "zero input at zero thresholds"),
    "cfr_drain": Entry(drain_case, 4008, "stage disables with pulses in flight"),
    "cfr_generators": Entry(generators_case, 4012, "generator counts changed under traffic"),
    "cfr_apply_capture": Entry(capture_apply, 4009, "apply in mid-capture"),
    "cfr_table_access": Entry(table_access, 4010, "pulse-table access and reset"),
    "cfr_reset_traffic": Entry(reset_traffic, 4011, "resets with pulses in flight"),
}
