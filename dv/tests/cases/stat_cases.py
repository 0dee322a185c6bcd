# =============================================================================
# stat_cases.py : statistics unit at the top level
# =============================================================================

import json
import os
from dataclasses import replace

import numpy as np

from tdpd_model import actuator, envelope, measure, obs, ofdm, regmap, stat, stimulus, transmit
from tdpd_model.actuator import ActConfig
from tdpd_model.banks import Banks
from tdpd_model.case import Case, Window
from tdpd_model.cfr import CfrConfig
from tdpd_model.envelope import EnvConfig
from tdpd_model.stat import StatConfig, carrier_field

from .common import Entry, install

BIN_HZ = ofdm.SAMPLE_RATE / stat.FFT_POINTS
CARRIER_HZ = 3276 * 30e3
CONTROL = regmap.STAT_CONTROL
PLAN_GUARD = 1500


# -----------------------------------------------------------------------------
# Case with statistics reads
# -----------------------------------------------------------------------------
class StatCase(Case):
    """A case whose statistics reads are logged and replayed against the model."""

    def __init__(self, name, seed, description):
        super().__init__(name, seed, description)
        self.stat_configs = []
        self.stat_resets = []
        self.stat_trip = None
        self.stat_supervised = False
        self.stat_applies = []
        self.plans = []
        self.checks = ["expect", "stat_reads"]
        self.read(regmap.ID, regmap.ID_RESET)
        self.read(regmap.LATENCY, regmap.LATENCY_RESET)

    def plan(self, line, action, optional=False):
        """Run action (commands of the case) at a transmit line, in line order with other plans.

        An optional plan is dropped when it falls within PLAN_GUARD lines after
        a plan that is not optional, whose commands may still be running.
        """
        self.plans.append((line, len(self.plans), action, optional))

    def run_plans(self):
        fixed = [line for line, _, _, optional in self.plans if not optional]
        for line, _, action, optional in sorted(self.plans, key=lambda p: p[:2]):
            if optional and any(0 <= line - other < PLAN_GUARD for other in fixed):
                continue
            self.at(line)
            action()
        self.plans = []

    def set_stat(self, cfg, averages=None):
        """Shadow statistics fields, applied with the next apply."""
        for name, value in cfg.register_values():
            self.write(regmap.NAMES[name], value)
        self.stat_configs.append(cfg)
        if averages is not None:
            self.logw(regmap.STAT_FFT_AVERAGES, averages)

    def reset(self, cycles):
        self.commands.append("reset %d" % cycles)
        self.stat_resets.append(cycles)

    def read_results(self, carriers=4):
        """Every register of the window apart from the bins."""
        self.log(regmap.STAT_STATUS)
        self.log(regmap.STAT_POWER)
        self.log(regmap.STAT_SPECTRUM_COUNT)
        for c in range(carriers):
            self.log(regmap.NAMES["STAT_CARRIER_POWER%d" % c])
            self.log(regmap.STAT_RESULT_HIGH)
        self.log(regmap.STAT_OOB_POWER)
        self.log(regmap.STAT_RESULT_HIGH)

    def read_counters(self):
        for index in range(stat.COUNTERS):
            self.log(regmap.address("STAT_COUNT", index))

    def read_bins(self, name, count=stat.FFT_POINTS):
        for index in range(count):
            self.log(regmap.address(name, index))

    def write_folder(self, outdir):
        super().write_folder(outdir)
        path = os.path.join(outdir, "case.json")
        with open(path) as handle:
            meta = json.load(handle)
        meta["stat_config"] = [dict(vars(c), carrier_bins=list(c.carrier_bins)) for c in self.stat_configs]
        meta["stat_resets"] = self.stat_resets
        meta["stat_trip"] = self.stat_trip
        meta["stat_supervised"] = self.stat_supervised
        meta["stat_applies"] = [dict(vars(c), carrier_bins=list(c.carrier_bins)) for c in self.stat_applies]
        meta["stat_straddle"] = getattr(self, "stat_straddle", 0)
        meta["stat_saturated"] = getattr(self, "stat_saturated", 0)
        with open(path, "w") as handle:
            json.dump(meta, handle, indent=1)


def carrier_range(centre_hz, width_hz=CARRIER_HZ, bin_hz=BIN_HZ):
    """STAT_CARRIER_BIN value of the bins that lie inside a carrier."""
    first = int(np.ceil((centre_hz - width_hz / 2) / bin_hz))
    last = int(np.floor((centre_hz + width_hz / 2) / bin_hz))
    return carrier_field(first % stat.FFT_POINTS, last % stat.FFT_POINTS)


def float_ratio_db(samples, centres):
    """Out-of-band to in-carrier power from a float Welch spectrum, as an independent figure."""
    freq, psd = measure.welch(samples / 32768.0)
    inside = np.zeros(freq.size, bool)
    for centre in centres:
        inside |= np.abs(freq - centre) <= CARRIER_HZ / 2
    return measure.db(psd[~inside].sum() / psd[inside].sum())


# -----------------------------------------------------------------------------
# Carrier and out-of-band powers
# -----------------------------------------------------------------------------
CARRIER_PLANS = {
    1: ((0.0,), stat.TAP_OUTPUT, "output, identity set"),
    2: ((-100e6, 100e6), stat.TAP_INPUT, "transmit input"),
    3: ((-150e6, 0.0, 150e6), stat.TAP_CFR, "CFR output, hard clip on"),
    4: ((-150e6, -50e6, 50e6, 150e6), stat.TAP_OUTPUT, "output, nonlinear set"),
}
CARRIER_LINES = 26000
CARRIER_AVERAGES = 2


def carrier_case(count):
    centres, tap, where = CARRIER_PLANS[count]

    def builder(name, seed):
        case = StatCase(name, seed, "%d carrier(s) at the %s" % (count, where))
        rng = case.rng
        modulations = ("64qam", "qpsk", "256qam", "16qam")
        carriers = tuple((centre, 3276, modulations[i]) for i, centre in enumerate(centres))
        data = stimulus.ofdm_lines(rng, CARRIER_LINES, -13.0 - 2.0 * count, carriers)
        valid = stimulus.gap_pattern(rng, CARRIER_LINES, gap_probability=0.0005, longest=8)
        data = stimulus.with_garbage(rng, valid, data)

        if count == 4:
            # a compressive set, so that the output has spectral regrowth
            coef = actuator.identity_set()
            coef[actuator.main_slot(2, 0)] = [-6000, 2500]
            coef[actuator.main_slot(4, 0)] = [-3000, -1000]
            install(case, ActConfig(5, 0, 0, 0, 1), coef)
        if count == 3:
            case.set_cfr(CfrConfig(clip_enable=True, clip_level=12000))
        bins = [carrier_range(centre) for centre in centres] + [0] * (4 - count)
        cfg = StatConfig(fft_tap=tap, carriers=count, carrier_bins=tuple(bins))
        case.comment("statistics configuration")
        case.set_stat(cfg, averages=CARRIER_AVERAGES)
        case.apply()
        case.write(regmap.IRQ_STATUS2, 0xFFFFFFFF)
        case.start_stream(valid, data)

        run = stat.SNAPSHOT_PERIOD << CARRIER_AVERAGES
        case.plan(600, lambda: (case.logw(CONTROL, regmap.STAT_CONTROL_SPEC_START), case.read_results()))
        for line in range(1200, CARRIER_LINES - 500, 1700):
            case.plan(line, lambda: case.read_results(), optional=True)
        # one run's bins, read while the next run is being built
        case.plan(600 + 2 * run + stat.PUBLISH_DELAY + 300, lambda: case.read_bins("STAT_SPECTRUM"))
        case.run_plans()
        case.end_stream()
        case.logw(CONTROL, regmap.STAT_CONTROL_SPEC_STOP)
        case.read_results()
        case.read(regmap.IRQ_STATUS2, regmap.IRQ_STAT_SPECTRUM, regmap.IRQ_STAT_SPECTRUM)

        signal = transmit.run(valid, data, case.regime())
        samples = {stat.TAP_INPUT: transmit.gap_zeroed(valid, data), stat.TAP_CFR: signal.actuator_in,
                   stat.TAP_OUTPUT: signal.data}[stat.tap_code(tap)]
        case.figures["float out-of-band to carrier"] = "%.1f dB" % float_ratio_db(samples[valid], centres)
        return case
    return builder


# -----------------------------------------------------------------------------
# Carriers and taps changed by applies between runs
# -----------------------------------------------------------------------------
def apply_stat(case, cfg):
    """Statistics fields written to the shadow and applied under traffic, with the apply logged."""
    for name, value in cfg.register_values():
        case.write(regmap.NAMES[name], value)
    case.logw(regmap.COMMAND, regmap.COMMAND_APPLY)
    case.poll(regmap.STATUS, 0, regmap.STATUS_APPLY_PENDING, 200)
    case.stat_applies.append(cfg)


def apply_carriers(name, seed):
    case = StatCase(name, seed, "carrier ranges, count and spectrum tap changed by applies between runs")
    rng = case.rng
    lines = 36000
    centres = (-150e6, -50e6, 50e6, 150e6)
    data = stimulus.ofdm_lines(rng, lines, -19.0, stimulus.FOUR_CARRIERS)
    valid = np.ones(lines, bool)
    ranges = [carrier_range(centre) for centre in centres]
    plans = [
        (9000, StatConfig(fft_tap=stat.TAP_OUTPUT, carriers=2, carrier_bins=(ranges[1], ranges[2], 0, 0))),
        (18000, StatConfig(fft_tap=stat.TAP_CFR, carriers=0, carrier_bins=tuple(ranges))),
        # a range through bin 0 and two overlapping ranges
        (27000, StatConfig(fft_tap=stat.TAP_OUTPUT, carriers=3,
                           carrier_bins=(carrier_field(250, 5), carrier_field(240, 10), ranges[3], 0))),
    ]
    case.set_stat(StatConfig(fft_tap=stat.TAP_INPUT, carriers=4, carrier_bins=tuple(ranges)), averages=1)
    case.apply()
    case.start_stream(valid, data)
    case.plan(500, lambda: (case.logw(CONTROL, regmap.STAT_CONTROL_SPEC_START), case.read_results()))
    for line in range(1500, lines - 500, 1500):
        case.plan(line, lambda: case.read_results(), optional=True)
    for line, cfg in plans:
        case.plan(line, lambda cfg=cfg: apply_stat(case, cfg))
        case.plan(line + 6000, lambda: case.read_bins("STAT_SPECTRUM", 32))
    case.plan(6000, lambda: case.read_bins("STAT_SPECTRUM", 32))
    case.run_plans()
    case.end_stream()
    case.read_results()
    return case


# -----------------------------------------------------------------------------
# Spectrum and histogram of the observation input
# -----------------------------------------------------------------------------
OBS_LINES = 30000
OBS_RMS_DBFS = -12.0
OBS_PATH = obs.ObsSettings(pa=obs.PA_WH, delay_cycles=43, delay_samples=3, fraction=0.25, gain=0.9,
                           phase=25.0, snr=50.0, signal_dbfs=OBS_RMS_DBFS)
OBS_WINDOW_LOG2 = 12
# observation beats dropped inside a spectrum run and the histogram run
OBS_DROP = (9000, 37)


def obs_tap_case(name, seed, decimation=0, path_keys=None):
    """Spectrum and histogram on tap 3 with the testbench observation path enabled.

    The Wiener-Hammerstein PA of the path gives the observation its own
    spectral regrowth. The observation valid follows the transmit gaps
    through the path, so snapshots and the histogram meet beats without
    tvalid, and a burst of dropped beats falls inside the histogram run.
    At a decimation r the path delivers one beat in 2^r, the bins are
    2^r times narrower and every snapshot takes 64 (2^r - 1) edges longer.
    """
    rate = 1 << decimation
    description = "spectrum and histogram of the observation input"
    if decimation:
        description += " at R = %d" % rate
    case = StatCase(name, seed, description)
    rng = case.rng
    data = stimulus.ofdm_lines(rng, OBS_LINES, OBS_RMS_DBFS)
    valid = stimulus.gap_pattern(rng, OBS_LINES, gap_probability=0.005, longest=12)
    data = stimulus.with_garbage(rng, valid, data)
    cfg = StatConfig(window_log2=OBS_WINDOW_LOG2, fft_tap=stat.TAP_OBS, hist_tap=stat.TAP_OBS, carriers=1,
                     carrier_bins=(carrier_range(0.0, bin_hz=BIN_HZ / rate), 0, 0, 0))
    case.comment("observation path, and its beats recorded for the post-check")
    path = OBS_PATH if not decimation else replace(OBS_PATH, **path_keys)
    case.commands.extend(path.commands())
    case.commands.append("obsrecord %d" % (OBS_LINES + 4000))
    case.set_stat(cfg, averages=CARRIER_AVERAGES)
    if decimation:
        case.write(regmap.OBS_DECIMATION, decimation)
        case.meta_extra["obs_decimation"] = decimation
    case.apply()
    case.write(regmap.IRQ_STATUS2, 0xFFFFFFFF)
    case.start_stream(valid, data)
    state = regmap.STAT_STATUS_HIST_STATE_MASK
    window = 1 << (OBS_WINDOW_LOG2 - 2)

    run = (stat.SNAPSHOT_PERIOD + 64 * (rate - 1)) << CARRIER_AVERAGES
    # The path's valid history holds unknown values from before reset, so the
    # valid follows the delayed output only once that history has passed.
    case.plan(100, lambda: case.commands.append("obspath valid_mode 1"))
    case.plan(600, lambda: (case.logw(CONTROL, regmap.STAT_CONTROL_SPEC_START), case.read_results(1)))

    def hist_start():
        case.logw(CONTROL, regmap.STAT_CONTROL_HIST_START)
        case.poll(regmap.STAT_STATUS, stat.COUNTING << 3, state, 2 * window + 200)
        case.log(regmap.STAT_HIST_REFERENCE)
    case.plan(1000, hist_start)
    case.plan(OBS_DROP[0], lambda: case.commands.append("obspath drop %d" % OBS_DROP[1]))
    for line in range(4000, OBS_LINES - 500, 1900):
        case.plan(line, lambda: case.read_results(1), optional=True)
    case.plan(600 + 2 * run + stat.PUBLISH_DELAY + 300, lambda: case.read_bins("STAT_SPECTRUM"))

    def hist_stop():
        case.logw(CONTROL, regmap.STAT_CONTROL_HIST_STOP)
        case.log(regmap.STAT_HIST_TOTAL)
        case.log(regmap.STAT_HIST_REFERENCE)
        case.read_bins("STAT_HIST")
    case.plan(23000, hist_stop)
    case.run_plans()
    case.end_stream()
    case.logw(CONTROL, regmap.STAT_CONTROL_SPEC_STOP)
    case.read_results(1)
    case.read(regmap.IRQ_STATUS2, regmap.IRQ_STAT_SPECTRUM | regmap.IRQ_STAT_HIST_COUNTING,
              regmap.IRQ_STAT_SPECTRUM | regmap.IRQ_STAT_HIST_COUNTING)
    case.checks.append("stat_ccdf")

    if decimation:
        return case
    # independent figure from the model path with its own noise sequence
    output = transmit.run(valid, data, case.regime()).data
    observed = obs.obs_stream_from_y(output.ravel(), OBS_PATH, OBS_LINES)
    steady = np.zeros(OBS_LINES, bool)
    steady[transmit.LATENCY + 200:] = True
    case.figures["float out-of-band to carrier"] = "%.1f dB" % float_ratio_db(observed[steady].ravel(), (0.0,))
    return case


# -----------------------------------------------------------------------------
# Full-scale DC, clamped bin and 40-bit sums
# -----------------------------------------------------------------------------
def spectrum_clamp(name, seed):
    """Full-scale DC at the input saturates bin 0, so the sums pass 2^32."""
    case = StatCase(name, seed, "bin result clamped at 2^32 - 1, 40-bit carrier sums")
    rng = case.rng
    lines = 12000
    data = np.full((lines, 4), complex(32767, 32767))
    data[lines // 2:] = ofdm.tone(4 * (lines - lines // 2), 3 * BIN_HZ, amplitude=1.0).reshape(-1, 4)
    valid = np.ones(lines, bool)
    # a meter window of 2^0 samples acts as 2^2, one group
    cfg = StatConfig(window_log2=0, fft_tap=stat.TAP_INPUT, carriers=2,
                     carrier_bins=(carrier_field(255, 1), carrier_field(0, 255), 0, 0))
    case.set_stat(cfg, averages=0)
    case.apply()
    case.start_stream(valid, stimulus.with_garbage(rng, valid, data))
    case.at(300)
    case.commands.append("write_strb %05x %08x e" % (CONTROL, regmap.STAT_CONTROL_SPEC_START))
    case.log(regmap.STAT_STATUS)
    case.logw(CONTROL, regmap.STAT_CONTROL_SPEC_START)
    for line in (3000, 5400):
        case.at(line)
        case.read_results(2)
        case.read_bins("STAT_SPECTRUM", 4)
        case.log(regmap.address("STAT_SPECTRUM", 255))
    case.at(9000)
    case.read_results(2)
    case.read_bins("STAT_SPECTRUM", 8)
    # stop and start in one write begins a new run; a start while running does nothing
    case.logw(CONTROL, regmap.STAT_CONTROL_SPEC_START | regmap.STAT_CONTROL_SPEC_STOP)
    case.logw(CONTROL, regmap.STAT_CONTROL_SPEC_START)
    case.log(regmap.STAT_STATUS)
    case.end_stream()
    case.read_results(2)
    case.write_err(regmap.STAT_FFT_AVERAGES, 9)
    case.log(regmap.STAT_FFT_AVERAGES)
    case.write_err(regmap.STAT_POWER, 1)
    case.read_err(regmap.WIN_STAT + 0x024)
    case.read_err(regmap.WIN_STAT + 0xC00)
    return case


# -----------------------------------------------------------------------------
# CCDF from the histogram against the measured PAPR
# -----------------------------------------------------------------------------
CCDF_LINES = 64000
CCDF_PROBABILITY = 1e-4
CCDF_WINDOW_LOG2 = 15
CCDF_FIRST_RUN = (500, 40000)
CCDF_SECOND_RUN = (44000, CCDF_LINES - 1500)
HIST_PRESET = 0xFFFFFF00
TOTAL_PRESET = 0xFFFFC000


def ccdf_case(name, seed):
    case = StatCase(name, seed, "CCDF of the histogram against the PAPR of the same output")
    rng = case.rng
    data = stimulus.ofdm_lines(rng, CCDF_LINES, -14.0)
    valid = stimulus.gap_pattern(rng, CCDF_LINES, gap_probability=0.0005, longest=16)
    data = stimulus.with_garbage(rng, valid, data)
    cfg = StatConfig(window_log2=CCDF_WINDOW_LOG2, hist_tap=stat.TAP_OUTPUT)
    case.set_stat(cfg)
    case.apply()
    case.start_stream(valid, data)
    state = regmap.STAT_STATUS_HIST_STATE_MASK
    window = 1 << (CCDF_WINDOW_LOG2 - 2)

    case.comment("first run, every bin read")
    case.at(CCDF_FIRST_RUN[0])
    case.logw(CONTROL, regmap.STAT_CONTROL_HIST_START)
    case.log(regmap.STAT_STATUS)
    case.read_err(regmap.address("STAT_HIST", 10))
    case.poll(regmap.STAT_STATUS, stat.COUNTING << 3, state, 2 * window + 200)
    case.log(regmap.STAT_HIST_REFERENCE)
    case.log(regmap.STAT_STATUS)
    case.read_err(regmap.address("STAT_HIST", 200))
    case.at(CCDF_FIRST_RUN[1])
    case.logw(CONTROL, regmap.STAT_CONTROL_HIST_STOP)
    case.log(regmap.STAT_STATUS)
    case.log(regmap.STAT_HIST_TOTAL)
    case.log(regmap.STAT_HIST_REFERENCE)
    case.read_bins("STAT_HIST")

    case.comment("presets next to the limit, so the second run saturates bin 0 and the total")
    case.logw(regmap.address("STAT_HIST", 0), HIST_PRESET)
    case.logw(regmap.STAT_HIST_TOTAL, TOTAL_PRESET)
    case.log(regmap.address("STAT_HIST", 0))
    case.log(regmap.STAT_HIST_TOTAL)

    case.comment("second run adds to the first with its own reference")
    case.at(CCDF_SECOND_RUN[0])
    case.logw(CONTROL, regmap.STAT_CONTROL_HIST_START)
    case.write_err(regmap.address("STAT_HIST", 5), 1)
    case.write_err(regmap.STAT_HIST_TOTAL, 1)
    case.poll(regmap.STAT_STATUS, stat.COUNTING << 3, state, 2 * window + 200)
    for _ in range(4):
        case.wait(3000)
        case.log(regmap.STAT_HIST_TOTAL)
    case.write_err(regmap.address("STAT_HIST", 5), 1)
    case.at(CCDF_SECOND_RUN[1])
    case.logw(CONTROL, regmap.STAT_CONTROL_HIST_STOP | regmap.STAT_CONTROL_HIST_START)
    case.log(regmap.STAT_STATUS)
    case.logw(CONTROL, regmap.STAT_CONTROL_HIST_STOP)
    case.log(regmap.STAT_HIST_TOTAL)
    case.log(regmap.STAT_HIST_REFERENCE)
    case.read_bins("STAT_HIST", 64)
    case.end_stream()
    case.read(regmap.IRQ_STATUS2, regmap.IRQ_STAT_HIST_COUNTING, regmap.IRQ_STAT_HIST_COUNTING)

    case.comment("clear, start held until the clear ends, stop")
    case.logw(CONTROL, regmap.STAT_CONTROL_HIST_CLEAR)
    case.log(regmap.STAT_HIST_TOTAL)
    case.log(regmap.STAT_STATUS)
    case.read_err(regmap.address("STAT_HIST", 1))
    case.logw(CONTROL, regmap.STAT_CONTROL_HIST_START)
    case.poll(regmap.STAT_STATUS, stat.WAITING << 3, state, 400)
    case.logw(CONTROL, regmap.STAT_CONTROL_HIST_STOP)
    case.log(regmap.STAT_STATUS)
    case.read_bins("STAT_HIST", 4)
    case.log(regmap.STAT_HIST_TOTAL)

    case.checks.append("stat_ccdf")
    output = transmit.run(valid, data, case.regime()).data[valid]
    case.figures["model PAPR at 1e-4"] = "%.2f dB" % measure.papr_db(output, CCDF_PROBABILITY)
    return case


# -----------------------------------------------------------------------------
# Output-power trip
# -----------------------------------------------------------------------------
TRIP_WINDOW_LOG2 = 8
TRIP_LEVEL = 60000000
TRIP_STEP = 0x100
TRIP_FLOOR = 0x4000
TRIP_NORMAL_DBFS = -18.0
TRIP_HIGH_DBFS = -8.0
# Longest delay from a trip or a clear to the first gain step that the ramp
# check tries. It must then find the delays of the Statistics section.
TRIP_RAMP_LIMIT = 16
RAMP_CYCLES = (actuator.UNITY_GAIN - TRIP_FLOOR) // TRIP_STEP
# the output carries a power step at most two windows and its latency later
TRIP_REACH = transmit.LATENCY + 2 * (1 << (TRIP_WINDOW_LOG2 - 2)) + stat.TRIP_DELAY


def stepped_ofdm(rng, lines, levels):
    """One OFDM carrier whose RMS in dBFS changes at the given (line, level) pairs."""
    unit = ofdm.nr_ofdm(lines * 4, rng).reshape(lines, 4)
    scale = np.zeros(lines)
    for line, level in levels:
        scale[line:] = 10 ** (level / 20) * ofdm.FULL_SCALE
    samples = unit * scale[:, None]
    re = np.clip(np.round(samples.real), -32768, 32767)
    im = np.clip(np.round(samples.imag), -32768, 32767)
    return re + 1j * im


def blind(case, lo, hi, gain, note):
    """Lines lo to hi are not compared, and the output gain from hi on is gain."""
    case.windows.append(Window(line=lo, lo=lo, hi=hi, note=note))
    regime = case.regime()
    case.regimes.append(transmit.Regime(coef=regime.coef, act=regime.act, cfr=regime.cfr, gain=gain))


def trip_setup(case, trips, cfg=None):
    """Trip settings, the gain ramp and cleared events, with the ramp check of the case."""
    if cfg is None:
        cfg = StatConfig(window_log2=TRIP_WINDOW_LOG2, trip_level=TRIP_LEVEL, hist_tap=stat.TAP_OUTPUT)
    case.set_stat(cfg)
    case.write(regmap.ACT_GAIN_STEP, TRIP_STEP)
    case.write(regmap.ACT_GAIN_FLOOR, TRIP_FLOOR)
    case.apply()
    case.write(regmap.IRQ_STATUS0, 0xFFFFFFFF)
    case.write(regmap.IRQ_STATUS1, 0xFFFFFFFF)
    case.write(regmap.IRQ_STATUS2, 0xFFFFFFFF)
    case.write(regmap.IRQ_ENABLE2, regmap.IRQ_STAT_TRIP)
    case.checks.append("stat_trip")
    case.stat_trip = {"floor": TRIP_FLOOR, "step": TRIP_STEP, "limit": TRIP_RAMP_LIMIT, "trips": trips}


def expect_trip(case):
    """After a power step reaches the output: trip flag, events, irq, and the gain at the floor in time."""
    case.poll(regmap.STAT_STATUS, regmap.STAT_STATUS_TRIP, regmap.STAT_STATUS_TRIP, TRIP_REACH + 20)
    case.poll(regmap.ACT_STATUS, regmap.ACT_STATUS_AT_FLOOR, regmap.ACT_STATUS_AT_FLOOR,
              RAMP_CYCLES + TRIP_RAMP_LIMIT + 40)
    case.log(regmap.STAT_STATUS)
    case.read(regmap.ACT_GAIN, TRIP_FLOOR)
    case.read(regmap.SUP_STATUS, regmap.SUP_STATUS_TRIPPED, regmap.SUP_STATUS_TRIPPED)
    case.irq(1)
    case.read(regmap.IRQ_STATUS2, regmap.IRQ_STAT_TRIP, 0xFF)
    case.read(regmap.IRQ_STATUS1, regmap.IRQ_SUP_TRIP, regmap.IRQ_SUP_TRIP)
    case.read(regmap.IRQ_STATUS0, regmap.IRQ_ACT_AT_FLOOR, regmap.IRQ_ACT_AT_FLOOR)
    case.write(regmap.IRQ_STATUS2, regmap.IRQ_STAT_TRIP)
    case.wait(2)
    case.irq(0)
    case.log(regmap.address("STAT_COUNT", stat.COUNT_TRIPS))


def clear_trip(case):
    case.logw(regmap.COMMAND, regmap.COMMAND_CLEAR_TRIP)


def expect_recovered(case):
    case.poll(regmap.ACT_STATUS, regmap.ACT_STATUS_AT_UNITY, regmap.ACT_STATUS_AT_UNITY,
              RAMP_CYCLES + TRIP_RAMP_LIMIT + 40)
    case.read(regmap.SUP_STATUS, 0, regmap.SUP_STATUS_TRIPPED)
    case.log(regmap.STAT_STATUS)
    case.read(regmap.IRQ_STATUS0, regmap.IRQ_ACT_AT_UNITY, regmap.IRQ_ACT_AT_UNITY)


def trip_stopped(name, seed):
    """Trips with adaptation stopped: ramp, status and irq, clear, a clear under high power."""
    case = StatCase(name, seed, "output-power trips with adaptation stopped")
    rng = case.rng
    lines = 15000
    high = [(3000, 6000), (9000, 12000)]
    levels = [(0, TRIP_NORMAL_DBFS)]
    for first, last in high:
        levels += [(first, TRIP_HIGH_DBFS), (last, TRIP_NORMAL_DBFS)]
    data = stepped_ofdm(rng, lines, levels)
    valid = np.ones(lines, bool)
    trip_setup(case, trips=3)
    case.start_stream(valid, data)
    for line in range(400, lines - 300, 900):
        case.plan(line, lambda: (case.log(regmap.STAT_POWER), case.log(regmap.STAT_STATUS)), optional=True)

    # first trip, cleared at normal power
    blind(case, high[0][0], high[0][0] + 700, TRIP_FLOOR, "trip")
    case.plan(high[0][0] + transmit.LATENCY, lambda: expect_trip(case))
    blind(case, 7000 - 100, 7000 + 400, actuator.UNITY_GAIN, "clear")
    case.plan(7000, lambda: (clear_trip(case), expect_recovered(case)))

    # second trip, cleared while the power is still high, so it trips again
    blind(case, high[1][0], high[1][0] + 700, TRIP_FLOOR, "trip")
    case.plan(high[1][0] + transmit.LATENCY, lambda: expect_trip(case))
    blind(case, 10500 - 100, 13000 + 400, actuator.UNITY_GAIN, "clear, trip again, clear")

    def trip_again():
        clear_trip(case)
        case.wait(RAMP_CYCLES + 200)
        case.poll(regmap.ACT_STATUS, regmap.ACT_STATUS_AT_FLOOR, regmap.ACT_STATUS_AT_FLOOR, 600)
        case.log(regmap.STAT_STATUS)
        case.read(regmap.SUP_STATUS, regmap.SUP_STATUS_TRIPPED, regmap.SUP_STATUS_TRIPPED)
    case.plan(10500, trip_again)
    case.plan(13000, lambda: (clear_trip(case), expect_recovered(case)))
    case.run_plans()
    case.end_stream()
    case.read_counters()
    case.log(regmap.STAT_STATUS)
    case.read(regmap.SUP_STATUS, 0, regmap.SUP_STATUS_RUNNING)
    return case


# -----------------------------------------------------------------------------
# Counters: clear under traffic, reset in mid-traffic, first access after it
# -----------------------------------------------------------------------------
SATURATING_SET = ((0, (62000, 3000)),)
COUNTER_CLIP = CfrConfig(clip_enable=True, clip_level=20000)
COUNTER_TRIP_LEVEL = 600000000


def after_reset(case, line, cycles):
    """Model state after a reset at line: every register and bank at its reset value."""
    case.banks = Banks()
    case.shadow_act = case.active_act = ActConfig()
    case.shadow_cfr = case.active_cfr = CfrConfig()
    case.stat_configs.append(StatConfig())
    blind(case, line - transmit.LATENCY - 8, line + cycles + 8, actuator.UNITY_GAIN, "reset")


def counters_reset(name, seed):
    case = StatCase(name, seed, "counters cleared under traffic, resets in mid-traffic")
    rng = case.rng
    lines = 16000
    burst = (3000, 3200)
    data = stepped_ofdm(rng, lines, [(0, -10.0), (burst[0], -6.0), (burst[1], -10.0)])
    valid = stimulus.gap_pattern(rng, lines, gap_probability=0.001, longest=24)
    data = stimulus.with_garbage(rng, valid, data)

    coef = actuator.identity_set()
    for slot, value in SATURATING_SET:
        coef[slot] = value
    install(case, ActConfig(), coef)
    case.set_cfr(COUNTER_CLIP)
    case.set_stat(StatConfig(window_log2=8, trip_level=COUNTER_TRIP_LEVEL, hist_tap=stat.TAP_OUTPUT), averages=0)
    case.write(regmap.ACT_GAIN_STEP, TRIP_STEP)
    case.apply()
    case.checks.append("stat_trip")
    case.stat_trip = {"floor": TRIP_FLOOR, "step": TRIP_STEP, "limit": TRIP_RAMP_LIMIT, "trips": 1}
    case.write(regmap.IRQ_STATUS2, 0xFFFFFFFF)
    case.start_stream(valid, data)
    # the burst trips once, and the gain stays at the floor until the reset
    blind(case, burst[0], burst[0] + 700, TRIP_FLOOR, "trip")
    case.at(300)
    case.logw(CONTROL, regmap.STAT_CONTROL_SPEC_START | regmap.STAT_CONTROL_HIST_START)
    case.read_counters()
    for line in range(700, 8000, 700):
        case.at(line)
        case.read_counters()
        case.log(regmap.STAT_STATUS)
        case.log(regmap.STAT_POWER)
        if line in (2100, 4900):
            case.logw(regmap.STAT_COUNTER_CLEAR, 0x03 if line == 2100 else 0x81)
            case.read_counters()
        if line == 1400:
            case.comment("presets next to the limit: the trip and the clips take them to 2^32 - 1")
            case.logw(regmap.address("STAT_COUNT", stat.COUNT_TRIPS), 0xFFFFFFFE)
            case.logw(regmap.address("STAT_COUNT", stat.COUNT_CFR_CLIPPED), 0xFFFFFFF0)
            case.logw(regmap.address("STAT_COUNT", stat.COUNT_CFR_DROPPED), 0x12345678)
            case.read_counters()
        if line == 4200:
            case.read(regmap.IRQ_STATUS2, regmap.IRQ_STAT_COUNTER_FULL | regmap.IRQ_STAT_TRIP,
                      regmap.IRQ_STAT_COUNTER_FULL | regmap.IRQ_STAT_TRIP)
            case.write(regmap.IRQ_STATUS2, regmap.IRQ_STAT_COUNTER_FULL)
            case.read(regmap.IRQ_STATUS2, 0, regmap.IRQ_STAT_COUNTER_FULL)
    case.at(8100)
    case.logw(CONTROL, regmap.STAT_CONTROL_HIST_STOP)
    case.log(regmap.STAT_HIST_TOTAL)
    case.read_bins("STAT_HIST", 40)
    case.read_results(0)

    case.comment("reset in mid-traffic, reads in the first cycle after it")
    case.at(8600)
    case.reset(3)
    after_reset(case, 8600, 3)
    case.log(regmap.STAT_STATUS)
    case.read_counters()
    case.log(regmap.STAT_POWER)
    case.log(regmap.STAT_HIST_TOTAL)
    case.read_results(0)
    case.read(regmap.IRQ_STATUS2, 0)
    case.poll(regmap.STAT_STATUS, stat.STOPPED << 3, regmap.STAT_STATUS_HIST_STATE_MASK, 300)
    case.read_bins("STAT_HIST", 4)

    case.comment("a command in the first cycle after a reset")
    case.at(9400)
    case.reset(1)
    after_reset(case, 9400, 1)
    case.logw(CONTROL, regmap.STAT_CONTROL_SPEC_START)
    case.log(regmap.STAT_STATUS)
    case.apply_at(11000, cfr=COUNTER_CLIP)
    case.checks.append("switches")
    for line in range(11700, lines - 300, 700):
        case.at(line)
        case.read_counters()
        case.read_results(0)
        case.log(regmap.STAT_STATUS)
    case.end_stream()
    case.read_counters()
    case.read_results(0)
    return case


# -----------------------------------------------------------------------------
# Clamped-code counter: clear, preset and full event
# -----------------------------------------------------------------------------
# Every supply code of a zero input sits below the floor and is clamped, and
# every code of the half-scale tone lies far above it, so the counter's
# source is constant over each stretch of the stream.
CLAMP_FLOOR = 0x4000
CLAMP_TONE = 0.5
CLAMP_STRETCHES = ((0, True), (1000, False), (3000, True), (5000, False), (7000, True))
CLAMP_LINES = 8000
CLAMPED = regmap.address("STAT_COUNT", stat.COUNT_ENV_CLAMPED)
CLEAR_CLAMPED = 1 << stat.COUNT_ENV_CLAMPED


def clamp_stream(rng):
    valid = np.zeros(CLAMP_LINES, bool)
    data = np.zeros((CLAMP_LINES, 4), complex)
    bounds = [line for line, _ in CLAMP_STRETCHES[1:]] + [CLAMP_LINES]
    for (line, tone), end in zip(CLAMP_STRETCHES, bounds):
        if tone:
            valid[line:end] = True
            data[line:end] = ofdm.tone((end - line) * 4, 37e6, amplitude=CLAMP_TONE).reshape(-1, 4)
    return valid, stimulus.with_garbage(rng, valid, data)


def full_event(case, expected):
    case.read(regmap.IRQ_STATUS2, regmap.IRQ_STAT_COUNTER_FULL if expected else 0,
              regmap.IRQ_STAT_COUNTER_FULL)


def clear_full_event(case):
    case.write(regmap.IRQ_STATUS2, regmap.IRQ_STAT_COUNTER_FULL)
    full_event(case, False)


def env_clamped_counter(name, seed):
    case = StatCase(name, seed, "clamped-code counter: clear, preset and COUNTER_FULL on and off its source")
    case.stat_configs.append(StatConfig())
    # Write the settings before the supply check starts, because the case
    # builder counts clamps outside the stream only for idle codes that are
    # not clamped. The first clear drops every count before the stream.
    settings = EnvConfig(enable=True, floor=CLAMP_FLOOR)
    for field, value in settings.fields().items():
        if value != EnvConfig().fields()[field]:
            case.write(envelope.SHADOW[field], value)
    case.shadow_env = settings
    case.apply()
    case.env_check()
    case.read_env(active=True)
    valid, data = clamp_stream(case.rng)
    case.start_stream(valid, data)

    case.comment("clear with the source low, which also drops the beats clamped before the stream")
    case.at(300)
    case.logw(regmap.STAT_COUNTER_CLEAR, CLEAR_CLAMPED)
    case.log(CLAMPED)
    case.at(700)
    case.log(CLAMPED)
    case.read_counters()

    case.comment("counting, then a clear with the source high")
    case.at(1500)
    case.log(CLAMPED)
    case.at(1600)
    case.logw(regmap.STAT_COUNTER_CLEAR, CLEAR_CLAMPED)
    case.log(CLAMPED)
    case.log(CLAMPED)

    case.comment("bits 7:0 and a bit 8 without pstrb[1] leave the counter")
    case.at(1700)
    case.log(CLAMPED)
    case.logw(regmap.STAT_COUNTER_CLEAR, 0xFF)
    case.log(CLAMPED)
    case.write_strb(regmap.STAT_COUNTER_CLEAR, CLEAR_CLAMPED, 0x1)
    case.log(CLAMPED)
    case.read_counters()

    case.comment("preset with the source high, then next to the limit")
    case.at(2000)
    case.logw(CLAMPED, 0x12345678)
    case.log(CLAMPED)
    case.at(2200)
    clear_full_event(case)
    case.logw(CLAMPED, 0xFFFFFFF0)
    case.log(CLAMPED)
    case.wait(40)
    case.log(CLAMPED)
    full_event(case, True)

    case.comment("2^32 - 2 held with the source low, taken to the limit when the clamps return")
    case.at(3500)
    clear_full_event(case)
    case.logw(CLAMPED, 0xFFFFFFFE)
    case.log(CLAMPED)
    case.at(4500)
    case.log(CLAMPED)
    full_event(case, False)
    case.at(5200)
    case.log(CLAMPED)
    full_event(case, True)

    case.comment("a preset of 2^32 - 1 raises no event, one of 2^32 - 2 on a clamped edge does")
    case.at(5400)
    clear_full_event(case)
    case.logw(CLAMPED, 0xFFFFFFFF)
    case.wait(20)
    case.log(CLAMPED)
    full_event(case, False)
    case.at(5600)
    case.logw(CLAMPED, 0xFFFFFFFE)
    case.wait(20)
    case.log(CLAMPED)
    full_event(case, True)
    case.write(regmap.IRQ_STATUS2, regmap.IRQ_STAT_COUNTER_FULL)

    case.comment("a preset and a clear with the source low")
    case.at(7200)
    case.logw(CLAMPED, 0x00001000)
    case.log(CLAMPED)
    case.at(7400)
    case.logw(regmap.STAT_COUNTER_CLEAR, CLEAR_CLAMPED)
    case.log(CLAMPED)
    case.end_stream()
    case.log(CLAMPED)
    case.read_counters()
    full_event(case, False)
    return case


# -----------------------------------------------------------------------------
# Trips while the supervisor runs
# -----------------------------------------------------------------------------
# The path delay of 172 samples plus the 88 of the block matches the coarse
# loop delay of 260, so the residual lag is zero.
PATH = obs.ObsSettings(delay_cycles=43, delay_samples=0)
LOOP_DELAY = 260
ALIGN_WINDOW = 512


def db_word(value_db):
    return int(round(value_db * 256)) & 0xFFFF


def supervisor_setup(case, mode, length_k, pa, act=None, retry=1000, pa_limit_db=20.0, power_low=0):
    """Loop settings for short capture cycles through the testbench observation path."""
    case.comment("loop settings")
    if act is not None:
        case.set_act(act)
    case.write(regmap.CAP_LENGTH_K, length_k)
    case.write(regmap.CAP_POWER_WINDOW_LOG2, 2)
    case.write(regmap.CAP_POWER_LOW, power_low)
    case.write(regmap.CAP_LOOP_DELAY, LOOP_DELAY)
    case.write(regmap.ALIGN_WINDOW, ALIGN_WINDOW)
    case.write(regmap.ENG_PA_ORDER, pa[0])
    case.write(regmap.ENG_PA_MEMORY, pa[1])
    case.write(regmap.SUP_MODE, mode)
    case.write(regmap.SUP_PA_NMSE_LIMIT, db_word(pa_limit_db))
    case.write(regmap.SUP_RETRY_INTERVAL, retry)
    case.commands.extend(PATH.commands())
    case.stat_supervised = True


def supervisor_counts(case):
    """Counters of supervisor events, each next to the supervisor's own count."""
    for index, name in ((stat.COUNT_COMMITS, "SUP_COMMITS"), (stat.COUNT_ROLLBACKS, "SUP_ROLLBACKS"),
                        (stat.COUNT_FREEZES, "SUP_FREEZES")):
        case.log(regmap.address("STAT_COUNT", index))
        case.log(regmap.NAMES[name])


def state_field(state):
    return state << regmap.SUP_STATUS_STATE_SHIFT


def trip_capture(name, seed):
    """Frozen-mode cycles: a trip while a capture runs stops it and freezes, a clear recovers."""
    case = StatCase(name, seed, "trip during a capture of a frozen-mode cycle")
    rng = case.rng
    lines = 20000
    start, step, back, clear = 500, 520, 2500, 3000
    data = stepped_ofdm(rng, lines, [(0, TRIP_NORMAL_DBFS), (step, TRIP_HIGH_DBFS), (back, TRIP_NORMAL_DBFS)])
    valid = np.ones(lines, bool)
    supervisor_setup(case, regmap.MODE_FROZEN, 4, (5, 2))
    trip_setup(case, trips=1)
    case.write(regmap.IRQ_STATUS3, 0xFFFFFFFF)
    case.start_stream(valid, data)

    case.at(start - 300)
    case.log(regmap.STAT_POWER)
    case.read_counters()
    case.at(start)
    case.logw(regmap.COMMAND, regmap.COMMAND_START)
    case.poll(regmap.CAP_STATUS, regmap.CAP_STATUS_BUSY, regmap.CAP_STATUS_BUSY, 40)
    blind(case, step, step + 700, TRIP_FLOOR, "trip")
    case.at(step + transmit.LATENCY)
    expect_trip(case)
    frozen = (regmap.SUP_STATUS_RUNNING | regmap.SUP_STATUS_FROZEN | regmap.SUP_STATUS_TRIPPED
              | regmap.FREEZE_TRIP << regmap.SUP_STATUS_FREEZE_REASON_SHIFT)
    case.poll(regmap.SUP_STATUS, frozen | state_field(regmap.SUP_STATE_IDLE),
              frozen | regmap.SUP_STATUS_FREEZE_REASON_MASK | regmap.SUP_STATUS_STATE_MASK, 600)
    case.read(regmap.CAP_STATUS, regmap.CAP_STATUS_DONE | regmap.CAP_REASON_STOPPED << regmap.CAP_STATUS_REASON_SHIFT,
              regmap.CAP_STATUS_BUSY | regmap.CAP_STATUS_DONE | regmap.CAP_STATUS_REASON_MASK)
    case.read(regmap.IRQ_STATUS3, regmap.IRQ_CAP_ABORT, regmap.IRQ_CAP_ABORT | regmap.IRQ_CAP_DONE)
    case.read(regmap.IRQ_STATUS1, regmap.IRQ_SUP_FROZEN, regmap.IRQ_SUP_FROZEN)
    case.read(regmap.SUP_FREEZES, 1)
    case.log(regmap.STAT_STATUS)

    case.comment("no capture while the trip is active")
    case.wait(1500)
    case.read(regmap.CAP_STATUS, 0, regmap.CAP_STATUS_BUSY)
    case.read(regmap.SUP_CYCLES, 1)

    blind(case, clear - 100, clear + 400, actuator.UNITY_GAIN, "clear")
    case.at(clear)
    clear_trip(case)
    expect_recovered(case)
    case.comment("the next capture after the retry interval is usable and clears the freeze")
    case.poll(regmap.SUP_STATUS, regmap.SUP_STATUS_RUNNING,
              regmap.SUP_STATUS_RUNNING | regmap.SUP_STATUS_FROZEN | regmap.SUP_STATUS_FREEZE_REASON_MASK, 20000)
    case.log(regmap.STAT_STATUS)
    case.logw(regmap.COMMAND, regmap.COMMAND_STOP)
    case.poll(regmap.SUP_STATUS, state_field(regmap.SUP_STATE_STOPPED), regmap.SUP_STATUS_STATE_MASK, 2000)
    case.read(regmap.SUP_COMMITS, 0)
    supervisor_counts(case)
    case.log(regmap.address("STAT_COUNT", stat.COUNT_TRIPS))
    case.end_stream()
    return case


def trip_learn(name, seed):
    """Learn mode: a trip during the learning pass stops both engines, commits nothing, and freezes.

    The first run characterizes the PA once and is stopped while its second
    cycle waits for a trigger in a stretch of low power. The start at a known
    line then gives a capture at that line and a learning pass long enough
    that the power step lands inside it, which the case checks before the
    step reaches the output.
    """
    case = StatCase(name, seed, "trip during the learning pass of a learn-mode cycle")
    rng = case.rng
    cold, quiet, start = 500, 1200, 30000
    step, back, clear = start + 18000, start + 21000, start + 22000
    lines = start + 36000
    data = stepped_ofdm(rng, lines, [(0, TRIP_NORMAL_DBFS), (quiet, -40.0), (start - 100, TRIP_NORMAL_DBFS),
                                     (step, TRIP_HIGH_DBFS), (back, TRIP_NORMAL_DBFS)])
    valid = np.ones(lines, bool)
    supervisor_setup(case, regmap.MODE_LEARN, 1, (13, 7), act=ActConfig(13, 7, 4, 4, 7),
                     power_low=1 << 20)
    trip_setup(case, trips=1)
    case.start_stream(valid, data)

    case.comment("first run: one PA characterization, then stopped in the trigger wait")
    case.at(cold)
    case.write(regmap.COMMAND, regmap.COMMAND_COLD_START)
    waiting = regmap.SUP_STATUS_PA_READY | state_field(regmap.SUP_STATE_CAPTURE)
    case.poll(regmap.SUP_STATUS, waiting, regmap.SUP_STATUS_PA_READY | regmap.SUP_STATUS_STATE_MASK, 40000)
    case.write(regmap.COMMAND, regmap.COMMAND_STOP)
    case.poll(regmap.SUP_STATUS, state_field(regmap.SUP_STATE_STOPPED), regmap.SUP_STATUS_STATE_MASK, 2000)

    case.comment("second run: capture at the start, learning pass under the power step")
    case.at(start)
    case.logw(regmap.COMMAND, regmap.COMMAND_START)
    case.log(regmap.STAT_POWER)
    case.read_counters()
    case.at(start + 12000)
    case.log(regmap.STAT_POWER)
    case.log(regmap.STAT_STATUS)
    case.poll(regmap.SUP_STATUS, state_field(regmap.SUP_STATE_LEARN), regmap.SUP_STATUS_STATE_MASK,
              step - start - 12000)
    case.read(regmap.LEARN_STATUS, regmap.LEARN_STATUS_BUSY, regmap.LEARN_STATUS_BUSY)
    blind(case, step, step + 700, TRIP_FLOOR, "trip")
    case.at(step + transmit.LATENCY)
    expect_trip(case)
    frozen = (regmap.SUP_STATUS_RUNNING | regmap.SUP_STATUS_FROZEN | regmap.SUP_STATUS_TRIPPED
              | regmap.FREEZE_TRIP << regmap.SUP_STATUS_FREEZE_REASON_SHIFT)
    case.poll(regmap.SUP_STATUS, frozen | state_field(regmap.SUP_STATE_IDLE),
              frozen | regmap.SUP_STATUS_FREEZE_REASON_MASK | regmap.SUP_STATUS_STATE_MASK, 600)
    case.read(regmap.LEARN_STATUS, 0, regmap.LEARN_STATUS_BUSY | regmap.LEARN_STATUS_DONE)
    case.read(regmap.PACHAR_STATUS, 0, regmap.PACHAR_STATUS_BUSY)
    case.read(regmap.SUP_COMMITS, 0)
    case.read(regmap.STATUS, regmap.STATUS_VERIFIED, regmap.STATUS_VERIFIED | regmap.STATUS_BANK_BUSY)

    blind(case, clear - 100, clear + 400, actuator.UNITY_GAIN, "clear")
    case.at(clear)
    clear_trip(case)
    expect_recovered(case)
    case.poll(regmap.SUP_STATUS, regmap.SUP_STATUS_RUNNING,
              regmap.SUP_STATUS_RUNNING | regmap.SUP_STATUS_FROZEN | regmap.SUP_STATUS_FREEZE_REASON_MASK, 13000)
    case.logw(regmap.COMMAND, regmap.COMMAND_STOP)
    case.poll(regmap.SUP_STATUS, state_field(regmap.SUP_STATE_STOPPED), regmap.SUP_STATUS_STATE_MASK, 2000)
    case.read(regmap.SUP_COMMITS, 0)
    supervisor_counts(case)
    case.log(regmap.address("STAT_COUNT", stat.COUNT_TRIPS))
    case.log(regmap.STAT_STATUS)
    case.end_stream()
    return case


# -----------------------------------------------------------------------------
# Drifting PA
# -----------------------------------------------------------------------------
DRIFT_GAIN = 4.0
DRIFT_PHASE = 30.0
OVERRANGE_LEVEL = 32764


def drift_pa(name, seed):
    """A PA gain and AM/PM step between captures: overrange freeze counted, meters unchanged.

    The meters watch the transmit output, which the frozen set keeps as the
    model gives it, so they read the model's values through the step, while
    the supervisor's freezes and the statistics freeze count move together.
    """
    case = StatCase(name, seed, "drifting PA in frozen-mode cycles, meters and counters")
    rng = case.rng
    lines = 50000
    data = stimulus.ofdm_lines(rng, lines, TRIP_NORMAL_DBFS)
    valid = np.ones(lines, bool)
    supervisor_setup(case, regmap.MODE_FROZEN, 4, (5, 2))
    case.write(regmap.CAP_OVERRANGE, OVERRANGE_LEVEL)
    case.commands.append("obspath pa %d" % obs.PA_WH)
    case.set_stat(StatConfig(window_log2=12, fft_tap=stat.TAP_OUTPUT, carriers=1,
                             carrier_bins=(carrier_range(0.0), 0, 0, 0)), averages=2)
    case.apply()
    case.start_stream(valid, data)

    case.at(500)
    case.logw(CONTROL, regmap.STAT_CONTROL_SPEC_START)
    case.logw(regmap.COMMAND, regmap.COMMAND_START)
    case.poll(regmap.SUP_STATUS, regmap.SUP_STATUS_BEST_KNOWN, regmap.SUP_STATUS_BEST_KNOWN, 20000)
    case.log(regmap.SUP_SYSTEM_NMSE)
    case.read_results(1)

    case.comment("PA gain and AM/PM step while the next block is evaluated")
    case.poll(regmap.SUP_STATUS, state_field(regmap.SUP_STATE_EVALUATE), regmap.SUP_STATUS_STATE_MASK, 20000)
    case.commands.append("obspath pa_gain %s" % DRIFT_GAIN)
    case.commands.append("obspath pa_phase %s" % DRIFT_PHASE)
    overrange = regmap.SUP_STATUS_FROZEN | regmap.FREEZE_OVERRANGE << regmap.SUP_STATUS_FREEZE_REASON_SHIFT
    case.poll(regmap.SUP_STATUS, overrange, regmap.SUP_STATUS_FROZEN | regmap.SUP_STATUS_FREEZE_REASON_MASK, 20000)
    case.read_results(1)
    case.log(regmap.STAT_POWER)
    case.log(regmap.address("STAT_COUNT", stat.COUNT_FREEZES))
    case.log(regmap.SUP_FREEZES)

    case.comment("gain back, the phase step stays: the next capture is usable again")
    case.commands.append("obspath pa_gain 1")
    case.poll(regmap.SUP_STATUS, 0, regmap.SUP_STATUS_FROZEN | regmap.SUP_STATUS_FREEZE_REASON_MASK, 20000)
    case.log(regmap.SUP_SYSTEM_NMSE)
    case.read_results(1)
    case.logw(regmap.COMMAND, regmap.COMMAND_STOP)
    case.poll(regmap.SUP_STATUS, state_field(regmap.SUP_STATE_STOPPED), regmap.SUP_STATUS_STATE_MASK, 2000)
    supervisor_counts(case)
    case.read_counters()
    case.log(regmap.STAT_STATUS)
    case.end_stream()
    case.read_results(1)
    return case


# -----------------------------------------------------------------------------
# Out-of-band estimate of a closed-loop case
# -----------------------------------------------------------------------------
OOB_AVERAGES = 4
# Bins past the carrier that still hold its window main lobe, counted in band
OOB_GUARD_BINS = 3
OOB_RUN_CYCLES = (stat.SNAPSHOT_PERIOD << OOB_AVERAGES) + 2 * stat.SNAPSHOT_PERIOD + stat.PUBLISH_DELAY
OOB_LABEL = "out-of-band estimate, "


def oob_configure(case, carrier_hz=0.0, tap=stat.TAP_OBS):
    """Shadow statistics fields for the estimate, on the observation input by default.

    Call before the case's own configuration apply, which takes them along.
    The averages register belongs to the statistics window and acts at once.
    All are logged, so the post-check needs nothing else from the case.
    """
    guard = 2 * OOB_GUARD_BINS * BIN_HZ
    case.commands.append("logw %05x %08x" % (regmap.STAT_FFT_TAP, tap))
    case.write(regmap.STAT_CARRIERS, 1)
    case.commands.append("logw %05x %08x" % (regmap.STAT_CARRIER_BIN0, carrier_range(carrier_hz, CARRIER_HZ + guard)))
    case.commands.append("logw %05x %08x" % (regmap.STAT_FFT_AVERAGES, OOB_AVERAGES))
    case.oob_tap = tap
    if "stat_oob" not in case.checks:
        case.checks.append("stat_oob")


def oob_measure(case, line, label):
    """One spectrum run from line on, in a stretch of at least OOB_RUN_CYCLES lines of steady output.

    The run's carrier and out-of-band powers are logged and the engine is
    stopped again. The post-check replays the run on the dump, or on the
    observation beats that the testbench records for the run.
    """
    runs = sum(1 for command in case.commands if command.startswith("# " + OOB_LABEL)) + 1
    case.at(line)
    case.comment("%s%s" % (OOB_LABEL, label))
    if getattr(case, "oob_tap", stat.TAP_OUTPUT) == stat.TAP_OBS:
        case.commands.append("obsrecord %d" % (OOB_RUN_CYCLES + 2000))
    case.commands.append("logw %05x %08x" % (CONTROL, regmap.STAT_CONTROL_SPEC_START))
    case.poll(regmap.STAT_SPECTRUM_COUNT, runs, 0xFFFFFFFF, OOB_RUN_CYCLES)
    case.commands.append("logw %05x %08x" % (CONTROL, regmap.STAT_CONTROL_SPEC_STOP))
    for addr in (regmap.STAT_CARRIER_POWER0, regmap.STAT_RESULT_HIGH, regmap.STAT_OOB_POWER,
                 regmap.STAT_RESULT_HIGH):
        case.commands.append("log %05x" % addr)


CASES = {
    "stat_carriers_1": Entry(carrier_case(1), 8101, "spectrum, one carrier at the output"),
    "stat_carriers_2": Entry(carrier_case(2), 8102, "spectrum, two carriers at the input"),
    "stat_carriers_3": Entry(carrier_case(3), 8103, "spectrum, three carriers after the clip"),
    "stat_carriers_4": Entry(carrier_case(4), 8104, "spectrum, four carriers with regrowth"),
    "stat_spectrum_clamp": Entry(spectrum_clamp, 8105, "clamped bin and 40-bit sums"),
    "stat_obs_tap": Entry(obs_tap_case, 8113, "spectrum and histogram of the observation input"),
    "stat_apply_carriers": Entry(apply_carriers, 8112, "carriers and tap changed by applies between runs"),
    "stat_ccdf": Entry(ccdf_case, 8106, "histogram CCDF against the measured PAPR"),
    "stat_trip_stopped": Entry(trip_stopped, 8107, "trips with adaptation stopped"),
    "stat_counters_reset": Entry(counters_reset, 8108, "counters, clears and resets under traffic"),
    "stat_trip_capture": Entry(trip_capture, 8109, "trip during a capture of a frozen-mode cycle"),
    "stat_trip_learn": Entry(trip_learn, 8110, "trip during the learning pass of a learn-mode cycle"),
    "stat_drift_pa": Entry(drift_pa, 8111, "drifting PA seen in the meters and the counters"),
    "stat_env_clamped": Entry(env_clamped_counter, 8114, "clamped-code counter: clear, preset, COUNTER_FULL"),
}
