# =============================================================================
# stat_apply.py : statistics fields changed by applies under traffic
# =============================================================================

import numpy as np

from tdpd_model import actuator, ofdm, regmap, stat, stimulus, transmit
from tdpd_model.cfr import CfrConfig
from tdpd_model.stat import StatConfig, carrier_field

from .common import Entry
from .stat_cases import (CONTROL, RAMP_CYCLES, TRIP_FLOOR, StatCase, blind, carrier_range, clear_trip,
                         expect_recovered, expect_trip, stepped_ofdm, trip_setup)

STATE = regmap.STAT_STATUS_HIST_STATE_MASK
COUNTING = stat.COUNTING << 3
RESTART = regmap.STAT_CONTROL_HIST_STOP | regmap.STAT_CONTROL_HIST_START
# A statistics read or a poll step takes a few cycles, which the waits after a
# synchronizing poll leave room for.
POLL_SLACK = 200


# -----------------------------------------------------------------------------
# Shared steps
# -----------------------------------------------------------------------------
def stage(case, cfg):
    """Statistics fields written to the shadow ahead of a timed apply."""
    for name, value in cfg.register_values():
        case.write(regmap.NAMES[name], value)


def fire(case, cfg):
    """The apply command alone, logged, so the post-check places it."""
    case.logw(regmap.COMMAND, regmap.COMMAND_APPLY)
    case.poll(regmap.STATUS, 0, regmap.STATUS_APPLY_PENDING, 200)
    case.stat_applies.append(cfg)


def window_groups(window_log2):
    return 1 << (max(2, window_log2) - 2)


def sync_close(case, window_log2, restart=True):
    """Return at a closing edge of the histogram meter, which shares the output meter's edges.

    The histogram restarts and waits for its reference window, and the poll
    ends a few cycles after the edge at which it starts counting.
    """
    if restart:
        case.logw(CONTROL, RESTART)
    case.poll(regmap.STAT_STATUS, COUNTING, STATE, 2 * window_groups(window_log2) + POLL_SLACK)
    case.log(regmap.STAT_HIST_REFERENCE)


def power_reads(case, count, spacing):
    for _ in range(count):
        case.wait(spacing)
        case.log(regmap.STAT_POWER)


def levels(rng, lines, span, low_dbfs, high_dbfs):
    """Power levels that change every span lines, so windows of other lengths read other means."""
    return [(line, float(rng.uniform(low_dbfs, high_dbfs))) for line in range(0, lines, span)]


# -----------------------------------------------------------------------------
# Meter window changed in mid-window
# -----------------------------------------------------------------------------
WINDOW_LINES = 22000


def apply_window(name, seed):
    """The meter window changed by applies in mid-window, and under the histogram's wait.

    Relies on the Statistics section, "Output power meter": a window closes
    at every edge j with j mod N = N - 1, N from k of edge j, and holds every
    group since the previous closing edge, so an apply in mid-window closes a
    window longer or shorter than 2^k samples, whose sum is divided by 2^k
    of its closing edge. The histogram reference is the mean of the second
    meter, with the same k and closing edges ("Commands and reference").
    Each apply that must be seen falls clear of every closing edge of the old
    and the new k within 64 cycles of its command, so its outcome does not
    depend on the apply edge.
    """
    case = StatCase(name, seed, "meter window changed by applies in mid-window")
    rng = case.rng
    data = stepped_ofdm(rng, WINDOW_LINES, levels(rng, WINDOW_LINES, 700, -22.0, -12.0))
    valid = np.ones(WINDOW_LINES, bool)
    first = StatConfig(window_log2=10, hist_tap=stat.TAP_OUTPUT)
    case.set_stat(first)
    case.apply()
    case.write(regmap.IRQ_STATUS2, 0xFFFFFFFF)
    case.start_stream(valid, data)
    straddles = 0

    case.comment("k 10 to 12 a quarter into a window: the window closes at the next 1024-group edge")
    longer = StatConfig(window_log2=12, hist_tap=stat.TAP_OUTPUT)
    case.at(600)
    stage(case, longer)
    case.logw(CONTROL, regmap.STAT_CONTROL_HIST_START)
    sync_close(case, 10, restart=False)
    case.wait(60)
    fire(case, longer)
    power_reads(case, 12, 200)
    straddles += 1

    case.comment("k 12 to 10 at 300 groups into a window: it closes after 512 groups, twice 2^k samples")
    shorter = StatConfig(window_log2=10, hist_tap=stat.TAP_OUTPUT)
    case.at(5000)
    stage(case, shorter)
    sync_close(case, 12)
    case.wait(300)
    fire(case, shorter)
    power_reads(case, 10, 150)
    straddles += 1

    case.comment("k 1, taken as 2: one group per window, then k 11 from a window of one group")
    single = StatConfig(window_log2=1, hist_tap=stat.TAP_OUTPUT)
    wide = StatConfig(window_log2=11, hist_tap=stat.TAP_OUTPUT)
    case.at(10000)
    stage(case, single)
    sync_close(case, 10)
    case.wait(100)
    fire(case, single)
    power_reads(case, 10, 37)
    stage(case, wide)
    fire(case, wide)
    power_reads(case, 8, 300)

    case.comment("k 11 to 9 while the histogram waits: its reference window is 256 groups long")
    narrow = StatConfig(window_log2=9, hist_tap=stat.TAP_OUTPUT)
    case.at(15000)
    stage(case, narrow)
    sync_close(case, 11)
    case.logw(CONTROL, RESTART)
    case.wait(150)
    fire(case, narrow)
    case.poll(regmap.STAT_STATUS, COUNTING, STATE, 2 * window_groups(11) + POLL_SLACK)
    case.wait(4)
    case.log(regmap.STAT_POWER)
    case.log(regmap.STAT_HIST_REFERENCE)
    case.log(regmap.STAT_STATUS)
    power_reads(case, 6, 300)
    straddles += 1

    case.at(19500)
    case.logw(CONTROL, regmap.STAT_CONTROL_HIST_STOP)
    case.log(regmap.STAT_HIST_TOTAL)
    case.log(regmap.STAT_HIST_REFERENCE)
    case.end_stream()
    case.read_bins("STAT_HIST")
    case.read(regmap.IRQ_STATUS2, regmap.IRQ_STAT_HIST_COUNTING, regmap.IRQ_STAT_HIST_COUNTING | regmap.IRQ_STAT_TRIP)
    case.checks.append("stat_straddle")
    case.stat_straddle = straddles
    return case


# -----------------------------------------------------------------------------
# Trip level raised and lowered across the measured power
# -----------------------------------------------------------------------------
TRIP_LINES = 28000
TRIP_LOG2 = 12
NORMAL_DBFS = -18.0
QUIET_DBFS = -34.0
QUIET = (13000, 20000)


def apply_trip(name, seed):
    """Trip level lowered below and raised above the output power by applies.

    Relies on the Statistics section, "Output-power trip": the flag sets at
    edge j + 4 when P of the window closing at j exceeds T of edge j + 4,
    and clears only at a clear pulse, so raising T above P leaves a set flag
    set and lowering T below P sets it at the next window. The ramp and the
    interrupt follow from the same section and the Supervisor section.
    """
    case = StatCase(name, seed, "trip level raised and lowered by applies across the output power")
    rng = case.rng
    data = stepped_ofdm(rng, TRIP_LINES, [(0, NORMAL_DBFS), (QUIET[0], QUIET_DBFS), (QUIET[1], NORMAL_DBFS)])
    valid = np.ones(TRIP_LINES, bool)

    # levels set from the model's output windows, with margins to every window mean
    means = sliding_means(data[:QUIET[0] - 2000], 1 << TRIP_LOG2)
    low, high = int(means.min() // 2), int(means.max() * 2)
    floor_power = means.max() * (TRIP_FLOOR / actuator.UNITY_GAIN) ** 2
    quiet = sliding_means(data[QUIET[0] + 1200:QUIET[1] - 200], 1 << TRIP_LOG2).max()
    assert floor_power < low / 2 and quiet < low / 2, (floor_power, quiet, low)
    case.figures["window means at the normal level"] = "%d to %d" % (means.min(), means.max())
    case.figures["trip levels low, high"] = "%d, %d" % (low, high)

    above = StatConfig(window_log2=TRIP_LOG2, trip_level=high, hist_tap=stat.TAP_OUTPUT)
    below = StatConfig(window_log2=TRIP_LOG2, trip_level=low, hist_tap=stat.TAP_OUTPUT)
    trip_setup(case, 2, above)
    case.start_stream(valid, data)
    window = window_groups(TRIP_LOG2)

    case.at(600)
    case.log(regmap.STAT_POWER)
    case.log(regmap.STAT_STATUS)

    case.comment("level lowered below the power 300 groups into a window: the next window trips")
    case.at(1500)
    stage(case, below)
    case.logw(CONTROL, regmap.STAT_CONTROL_HIST_START)
    sync_close(case, TRIP_LOG2, restart=False)
    case.write(regmap.IRQ_STATUS2, regmap.IRQ_STAT_HIST_COUNTING)
    case.wait(300)
    fire(case, below)
    case.log(regmap.STAT_STATUS)
    blind(case, 2400, 3700, TRIP_FLOOR, "trip after the level is lowered")
    case.poll(regmap.STAT_STATUS, regmap.STAT_STATUS_TRIP, regmap.STAT_STATUS_TRIP, window + POLL_SLACK)
    expect_trip(case)

    case.comment("level raised above the power while tripped: the flag stays set")
    case.at(5000)
    stage(case, above)
    fire(case, above)
    case.wait(2 * window + 100)
    case.log(regmap.STAT_STATUS)
    case.read(regmap.SUP_STATUS, regmap.SUP_STATUS_TRIPPED, regmap.SUP_STATUS_TRIPPED)
    case.read(regmap.ACT_STATUS, regmap.ACT_STATUS_AT_FLOOR, regmap.ACT_STATUS_AT_FLOOR)
    case.log(regmap.address("STAT_COUNT", stat.COUNT_TRIPS))

    case.comment("clear: the gain returns and the power stays below the raised level")
    blind(case, 8400, 8900, actuator.UNITY_GAIN, "clear")
    case.at(8500)
    clear_trip(case)
    expect_recovered(case)
    for line in (10000, 11000, 12000):
        case.at(line)
        case.log(regmap.STAT_STATUS)
        case.log(regmap.STAT_POWER)

    case.comment("level lowered in a quiet stretch, still above its power: no trip")
    case.at(15000)
    stage(case, below)
    fire(case, below)
    for line in (17000, 19000):
        case.at(line)
        case.log(regmap.STAT_STATUS)
        case.log(regmap.STAT_POWER)
        case.read(regmap.ACT_STATUS, regmap.ACT_STATUS_AT_UNITY, regmap.ACT_STATUS_AT_UNITY)

    case.comment("normal power again: the lowered level trips")
    blind(case, QUIET[1] - 100, QUIET[1] + 2 * window + 300, TRIP_FLOOR, "trip at the end of the quiet stretch")
    case.at(QUIET[1])
    case.poll(regmap.STAT_STATUS, regmap.STAT_STATUS_TRIP, regmap.STAT_STATUS_TRIP, 2 * window + POLL_SLACK)
    expect_trip(case)

    case.comment("raised again, then cleared: no further trip")
    case.at(23500)
    stage(case, above)
    fire(case, above)
    blind(case, 24400, 24900, actuator.UNITY_GAIN, "clear")
    case.at(24500)
    clear_trip(case)
    expect_recovered(case)
    for line in (26000, 27000):
        case.at(line)
        case.log(regmap.STAT_STATUS)
        case.log(regmap.STAT_POWER)
    case.end_stream()
    case.read_counters()
    case.read(regmap.SUP_STATUS, 0, regmap.SUP_STATUS_TRIPPED | regmap.SUP_STATUS_RUNNING)
    return case


# -----------------------------------------------------------------------------
# Stretched window whose mean saturates
# -----------------------------------------------------------------------------
SATURATE_LINES = 13000
SATURATE_AMPLITUDE = 0.9
LONG_LOG2 = 13
SHORT_LOG2 = 9
# The apply falls this many short windows after a long closing edge, so the
# stretched window holds STRETCH_SLOTS short windows of groups.
STRETCH_SLOTS = 14
# Wait from the end of a synchronizing poll to the apply command, which puts
# the apply and the 64 cycles after it between two short closing edges.
STRETCH_WAIT = (STRETCH_SLOTS - 1) * window_groups(SHORT_LOG2) + 24
SATURATED = stat.COUNT_MAX
TRIP_BELOW_MAX = SATURATED - 1


def apply_saturate(name, seed):
    """A window stretched by an apply that lowers k in mid-window saturates its mean.

    Relies on the Statistics section, "Output power meter": the window that
    straddles an apply from k = 13 to k = 9 holds every group since the last
    long closing edge and is divided by 2^9, so at a high level its mean is
    2^32 or more and P reads 2^32 - 1. "Output-power trip" then sets the flag
    for T = 2^32 - 2 and never for T = 2^32 - 1. A mean that wrapped modulo
    2^32 would fall below either level.
    """
    case = StatCase(name, seed, "stretched meter window saturates its mean")
    tone = ofdm.tone(SATURATE_LINES * 4, 20e6, SATURATE_AMPLITUDE)
    data = tone.reshape(SATURATE_LINES, 4)
    valid = np.ones(SATURATE_LINES, bool)

    # smallest stretched mean that the stream can give, from the model's output
    output = transmit.run(valid, data, case.regime())
    groups = STRETCH_SLOTS * window_groups(SHORT_LOG2)
    sums = sliding_means(output.data, 4 * groups) * 4 * groups
    least = int(sums.min()) >> SHORT_LOG2
    assert least > SATURATED, "stretched window mean %d does not saturate" % least
    case.figures["least stretched window mean"] = "%d (%.2f times 2^32)" % (least, least / 2.0 ** 32)

    long_trip = StatConfig(window_log2=LONG_LOG2, trip_level=TRIP_BELOW_MAX, hist_tap=stat.TAP_OUTPUT)
    short_trip = StatConfig(window_log2=SHORT_LOG2, trip_level=TRIP_BELOW_MAX, hist_tap=stat.TAP_OUTPUT)
    long_quiet = StatConfig(window_log2=LONG_LOG2, hist_tap=stat.TAP_OUTPUT)
    short_quiet = StatConfig(window_log2=SHORT_LOG2, hist_tap=stat.TAP_OUTPUT)
    trip_setup(case, 1, long_trip)
    case.checks += ["stat_straddle", "stat_saturated"]
    case.stat_straddle = 2
    case.stat_saturated = 2
    case.start_stream(valid, data)

    case.comment("k 13 to 9 late in a window with T at 2^32 - 2: the saturated mean trips")
    case.at(600)
    stage(case, short_trip)
    case.logw(CONTROL, regmap.STAT_CONTROL_HIST_START)
    sync_close(case, LONG_LOG2, restart=False)
    case.write(regmap.IRQ_STATUS2, regmap.IRQ_STAT_HIST_COUNTING)
    case.wait(STRETCH_WAIT)
    fire(case, short_trip)
    blind(case, 2200, 4800, TRIP_FLOOR, "trip at the stretched window")
    case.poll(regmap.STAT_STATUS, regmap.STAT_STATUS_TRIP, regmap.STAT_STATUS_TRIP,
              window_groups(SHORT_LOG2) + POLL_SLACK)
    case.log(regmap.STAT_POWER)
    expect_trip(case)

    case.comment("clear: full power in windows of 2^9 samples stays below T")
    blind(case, 5400, 5900, actuator.UNITY_GAIN, "clear")
    case.at(5500)
    clear_trip(case)
    expect_recovered(case)
    case.at(6200)
    case.log(regmap.STAT_STATUS)
    case.log(regmap.STAT_POWER)

    case.comment("the same stretch with T at 2^32 - 1: no trip")
    case.at(6500)
    stage(case, long_quiet)
    fire(case, long_quiet)
    stage(case, short_quiet)
    sync_close(case, LONG_LOG2)
    case.wait(STRETCH_WAIT)
    fire(case, short_quiet)
    power_reads(case, 6, 30)
    case.log(regmap.STAT_STATUS)
    case.wait(300)
    case.log(regmap.STAT_STATUS)
    case.log(regmap.STAT_POWER)

    case.at(11500)
    case.read(regmap.SUP_STATUS, 0, regmap.SUP_STATUS_TRIPPED)
    case.read(regmap.ACT_STATUS, regmap.ACT_STATUS_AT_UNITY, regmap.ACT_STATUS_AT_UNITY)
    case.read(regmap.IRQ_STATUS2, 0, regmap.IRQ_STAT_TRIP)
    case.end_stream()
    case.read_counters()
    return case


def sliding_means(data, samples):
    """Mean sample power over every run of the given number of consecutive samples."""
    power = stat.sample_power(np.asarray(data).ravel())
    total = np.concatenate([[0], np.cumsum(power)])
    return (total[samples:] - total[:-samples]) / samples


# -----------------------------------------------------------------------------
# Histogram and spectrum taps and carrier ranges changed while they accumulate
# -----------------------------------------------------------------------------
TAPS_LINES = 56000
# the histogram tap changes inside these transmit gaps, where both taps are empty
TAP_GAPS = ((5000, 400, stat.TAP_INPUT), (9000, 400, stat.TAP_CFR))
# and once while the histogram waits, with a reference window of 4096 groups
WAIT_GAP = (15000, 350, stat.TAP_OUTPUT)
WAIT_LOG2 = 14
TAP_CLIP = CfrConfig(clip_enable=True, clip_level=14000)
SPECTRUM_START = 23500


def apply_taps(name, seed):
    """Histogram and spectrum taps and carrier ranges changed by applies in mid-run.

    Relies on the Statistics section: the histogram takes its tap from the
    active configuration at the edge that samples the group ("Histogram"),
    a snapshot takes the tap of its start edge j0 ("Spectrum"), and C and
    the ranges come from the start edge of the run's last snapshot ("Power
    spectrum and results"). Each histogram tap change falls in a transmit
    gap that empties the old and the new tap, so the counts do not depend on
    the apply edge. The change while the histogram waits takes the second
    meter as reading, at each edge, the tap of that edge ("A second meter of
    the same design ... measures the histogram tap, taking each group from
    the tap that STAT_HIST_TAP selects at the edge that samples it").
    """
    case = StatCase(name, seed, "histogram and spectrum taps and carrier ranges changed in mid-run")
    rng = case.rng
    centres = (-150e6, -50e6, 50e6, 150e6)
    data = stimulus.ofdm_lines(rng, TAPS_LINES, -14.0, stimulus.FOUR_CARRIERS)
    valid = np.ones(TAPS_LINES, bool)
    for line, length, _ in TAP_GAPS + (WAIT_GAP,):
        valid[line:line + length] = False
    data = stimulus.with_garbage(rng, valid, data)
    ranges = [carrier_range(centre) for centre in centres]

    hist_tap = stat.TAP_OUTPUT
    cfg = StatConfig(fft_tap=stat.TAP_INPUT, hist_tap=hist_tap, carriers=2, carrier_bins=(ranges[0], ranges[1], 0, 0))
    case.set_cfr(TAP_CLIP)
    case.set_stat(cfg, averages=1)
    case.apply()
    case.write(regmap.IRQ_STATUS2, 0xFFFFFFFF)
    case.start_stream(valid, data)

    case.comment("histogram on the output, then the input, then the CFR output")
    case.at(1000)
    case.logw(CONTROL, regmap.STAT_CONTROL_HIST_START)
    sync_close(case, cfg.window_log2, restart=False)
    for line, length, tap in TAP_GAPS:
        cfg = StatConfig(**dict(vars(cfg), hist_tap=tap))
        case.at(line - 200)
        stage(case, cfg)
        case.log(regmap.STAT_HIST_TOTAL)
        case.at(line + 150)
        fire(case, cfg)
        case.log(regmap.STAT_STATUS)
    case.at(12000)
    case.logw(CONTROL, regmap.STAT_CONTROL_HIST_STOP)
    case.log(regmap.STAT_HIST_TOTAL)
    case.log(regmap.STAT_HIST_REFERENCE)

    # The start falls in the gap, a few lines before the apply, so that the
    # reference window most likely holds groups of the old tap before the gap
    # and of the new one after it. The counts stay exact wherever the window
    # falls.
    case.comment("histogram tap changed while the histogram waits for its reference")
    cfg = StatConfig(**dict(vars(cfg), window_log2=WAIT_LOG2))
    stage(case, cfg)
    fire(case, cfg)
    line, length, tap = WAIT_GAP
    cfg = StatConfig(**dict(vars(cfg), hist_tap=tap))
    case.at(line + 100)
    stage(case, cfg)
    case.at(line + 140)
    case.logw(CONTROL, regmap.STAT_CONTROL_HIST_START)
    case.at(line + 150)
    fire(case, cfg)
    case.log(regmap.STAT_STATUS)
    case.poll(regmap.STAT_STATUS, COUNTING, STATE, 2 * window_groups(WAIT_LOG2) + POLL_SLACK)
    case.wait(4)
    case.log(regmap.STAT_HIST_REFERENCE)
    case.at(line + 8000)
    case.logw(CONTROL, regmap.STAT_CONTROL_HIST_STOP)
    case.log(regmap.STAT_HIST_TOTAL)

    run = stat.SNAPSHOT_PERIOD << 1
    publish_to_next = stat.SNAPSHOT_PERIOD - stat.PUBLISH_DELAY
    into = 20
    case.comment("spectrum runs of two snapshots")
    case.at(SPECTRUM_START)
    case.logw(CONTROL, regmap.STAT_CONTROL_SPEC_START)

    case.comment("tap and ranges changed while a run's first snapshot fills: "
                 "that snapshot keeps the input, the run takes the new ranges")
    cfg = StatConfig(**dict(vars(cfg), fft_tap=stat.TAP_OUTPUT, carriers=3,
                            carrier_bins=(ranges[1], ranges[2], ranges[3], 0)))
    stage(case, cfg)
    spectrum_after(case, 1, 2 * run + stat.PUBLISH_DELAY + POLL_SLACK, results=False)
    case.wait(publish_to_next + into)
    fire(case, cfg)
    case.log(regmap.STAT_STATUS)
    case.read_results()
    spectrum_after(case, 2, run + POLL_SLACK)
    case.read_bins("STAT_SPECTRUM", 24)

    case.comment("tap and ranges changed while a run's last snapshot fills: "
                 "the run keeps the old tap and ranges")
    cfg = StatConfig(**dict(vars(cfg), fft_tap=stat.TAP_CFR, carriers=4, carrier_bins=tuple(ranges)))
    stage(case, cfg)
    spectrum_after(case, 3, run + POLL_SLACK, results=False)
    case.wait(publish_to_next + stat.SNAPSHOT_PERIOD + into)
    fire(case, cfg)
    spectrum_after(case, 4, run + POLL_SLACK)
    case.read_bins("STAT_SPECTRUM", 24)

    case.comment("ranges changed while the last snapshot of a run is transformed: the run keeps the old ones")
    cfg = StatConfig(**dict(vars(cfg), carriers=1, carrier_bins=(carrier_field(250, 20), 0, 0, 0)))
    stage(case, cfg)
    spectrum_after(case, 5, run + POLL_SLACK, results=False)
    case.wait(publish_to_next + stat.SNAPSHOT_PERIOD + 500)
    fire(case, cfg)
    spectrum_after(case, 6, run + POLL_SLACK)
    spectrum_after(case, 7, run + POLL_SLACK)
    case.end_stream()
    case.logw(CONTROL, regmap.STAT_CONTROL_SPEC_STOP)
    case.read_results()
    case.read_bins("STAT_HIST")
    case.read(regmap.IRQ_STATUS2, regmap.IRQ_STAT_SPECTRUM | regmap.IRQ_STAT_HIST_COUNTING,
              regmap.IRQ_STAT_SPECTRUM | regmap.IRQ_STAT_HIST_COUNTING)
    output = transmit.run(valid, data, case.regime())
    case.figures["clipped samples"] = int(output.clipped.sum())
    return case


def spectrum_after(case, runs, cycles, results=True):
    """Wait for a publish; the poll ends a few cycles after its edge."""
    case.poll(regmap.STAT_SPECTRUM_COUNT, runs, 0xFFFFFFFF, cycles)
    if results:
        case.read_results()


# -----------------------------------------------------------------------------
# First edge of use of an applied value
# -----------------------------------------------------------------------------
EDGE_LINES = 12000
EDGE_DBFS = -18.0
# transmit gaps: the histogram tap moves to the input as the first ends and
# to the CFR output as the second begins
EDGE_GAPS = ((3000, 400), (5000, 400))
# lines from a gap edge to the apply command, well inside the 72 edges in
# which only one of the two taps holds groups
EDGE_LEAD = 20


def apply_edge(name, seed):
    """Statistics fields whose reads change with the edge at which an apply takes effect.

    Relies on the Registers section, "Configuration apply": with the
    supervisor stopped and no CFR peak to drain, the apply edge is D = X + 2
    for a command that completes at edge X, and the applied values are used
    from edge D + 1. The Statistics section, "Configuration", gives the
    first use of each field. The histogram counts its tap of every edge, so
    a tap change next to a gap edge, where the input and the CFR output
    differ in validity, moves the total by four for every edge that the
    apply edge moves. A meter window raised from k = 2 closes a window that
    holds exactly the groups after edge D, and a trip level lowered under a
    meter of one group per window sets the flag at edge D + 1, which the
    ramp check holds to the gain in the dump.
    """
    case = StatCase(name, seed, "first edge at which applied statistics fields are used")
    rng = case.rng
    data = stepped_ofdm(rng, EDGE_LINES, [(0, EDGE_DBFS)])
    valid = np.ones(EDGE_LINES, bool)
    for line, length in EDGE_GAPS:
        valid[line:line + length] = False
    data = stimulus.with_garbage(rng, valid, data)

    cfg = StatConfig(window_log2=10, hist_tap=stat.TAP_CFR)
    trip_setup(case, 1, cfg)
    case.start_stream(valid, data)

    case.comment("histogram tap to the input as the input resumes, the CFR output still empty")
    case.at(1000)
    case.logw(CONTROL, regmap.STAT_CONTROL_HIST_START)
    sync_close(case, cfg.window_log2, restart=False)
    case.write(regmap.IRQ_STATUS2, regmap.IRQ_STAT_HIST_COUNTING)
    first, second = EDGE_GAPS
    cfg = StatConfig(**dict(vars(cfg), hist_tap=stat.TAP_INPUT))
    case.at(first[0] + first[1] - 200)
    stage(case, cfg)
    case.log(regmap.STAT_HIST_TOTAL)
    case.at(first[0] + first[1] + EDGE_LEAD)
    fire(case, cfg)

    case.comment("histogram tap to the CFR output as the input stops, the CFR output still full")
    cfg = StatConfig(**dict(vars(cfg), hist_tap=stat.TAP_CFR))
    case.at(second[0] - 200)
    stage(case, cfg)
    case.at(second[0] + EDGE_LEAD)
    fire(case, cfg)
    case.at(second[0] + second[1] + 200)
    case.logw(CONTROL, regmap.STAT_CONTROL_HIST_STOP)
    case.log(regmap.STAT_HIST_TOTAL)
    case.log(regmap.STAT_HIST_REFERENCE)

    case.comment("meter window from k = 2 to k = 10: the first long window starts after edge D")
    single = StatConfig(**dict(vars(cfg), window_log2=2))
    case.at(6200)
    stage(case, single)
    fire(case, single)
    case.wait(100)
    long = StatConfig(**dict(vars(cfg), window_log2=10))
    stage(case, long)
    fire(case, long)
    power_reads(case, 5, 90)

    case.comment("trip level lowered under one-group windows: the flag sets at edge D + 1")
    case.at(7500)
    stage(case, single)
    fire(case, single)
    below = StatConfig(**dict(vars(single), trip_level=0))
    stage(case, below)
    blind(case, 7650, 7650 + RAMP_CYCLES + 600, TRIP_FLOOR, "trip at the lowered level")
    case.at(7800)
    fire(case, below)
    expect_trip(case)

    case.comment("level raised while tripped, then cleared")
    case.at(9500)
    stage(case, single)
    fire(case, single)
    blind(case, 9850, 9850 + RAMP_CYCLES + 600, actuator.UNITY_GAIN, "clear")
    case.at(10000)
    clear_trip(case)
    expect_recovered(case)
    case.end_stream()
    case.read_counters()
    return case


CASES = {
    "stat_apply_window": Entry(apply_window, 8121, "meter window changed by applies in mid-window"),
    "stat_apply_trip": Entry(apply_trip, 8122, "trip level raised and lowered by applies"),
    "stat_apply_taps": Entry(apply_taps, 8123, "histogram and spectrum taps and carriers changed in mid-run"),
    "stat_apply_saturate": Entry(apply_saturate, 8124, "stretched meter window saturates its mean"),
    "stat_apply_edge": Entry(apply_edge, 8125, "first edge at which applied statistics fields are used"),
}
