# =============================================================================
# selftest_obs.py : checks of the model at decimated observation
# =============================================================================

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

from dataclasses import replace  # noqa: E402

from tdpd_model import learn, obs, ofdm, pachar, stat, statunit, supervisor  # noqa: E402
from tdpd_model.stream import LANES  # noqa: E402

LEARN_CONFIG = learn.Config(order=5, memory=2, lag=1, lead=0, cross_order=3,
                            pa_order=5, pa_memory=2)


def flags(count, decimation, phase):
    return [(n - phase) % decimation == 0 for n in range(count)]


def random_pairs(rng, count, scale):
    values = np.round(rng.normal(0.0, scale, (count, 2))).astype(np.int64)
    return [(int(a), int(b)) for a, b in np.clip(values, -32768, 32767)]


# -----------------------------------------------------------------------------
# PA characterization engine
# -----------------------------------------------------------------------------
def pachar_block(tuples, observed=None, blocks=1):
    engine = pachar.PaChar()
    engine.order = 5
    engine.memory = 2
    for slot in range(pachar.SLOTS):
        engine.set_step(slot, 6)
    for _ in range(blocks):
        engine.run_block(tuples, observed=observed)
    return engine


def pachar_checks(rng, check):
    count = 600
    yc = random_pairs(rng, count, 5000)
    z = [(int(0.9 * a - 0.1 * b) + 40, int(0.1 * a + 0.9 * b)) for a, b in yc]
    tuples = list(zip(yc, z))

    # every tuple observed
    plain = pachar_block(tuples)
    every = pachar_block(tuples, [True] * count)
    check(np.array_equal(plain.work_re, every.work_re) and np.array_equal(plain.work_im, every.work_im)
          and (plain.err_energy, plain.ref_energy) == (every.err_energy, every.ref_energy),
          "PA engine: every flag high gives the unflagged result")

    # no tuple observed
    none = pachar_block(tuples, [False] * count)
    check(not np.any(none.work_re) and not np.any(none.work_im)
          and none.err_energy == 0 and none.ref_energy == 0 and none.tuples == count,
          "PA engine: every flag low moves no coefficient and sums nothing over %d tuples" % count)

    # z of an unobserved tuple is never read
    observed = flags(count, 4, 1)
    garbage = [(z_pair if seen else (32767, -32768)) for z_pair, seen in zip(z, observed)]
    clean = [(z_pair if seen else (0, 0)) for z_pair, seen in zip(z, observed)]
    first = pachar_block(list(zip(yc, garbage)), observed)
    second = pachar_block(list(zip(yc, clean)), observed)
    check(np.array_equal(first.work_re, second.work_re) and np.array_equal(first.work_im, second.work_im)
          and (first.err_energy, first.ref_energy) == (second.err_energy, second.ref_energy),
          "PA engine at R = 4: z of the unobserved tuples changes nothing")
    expected_ref = sum(a * a + b * b for (a, b), seen in zip(z, observed) if seen)
    check(first.ref_energy == expected_ref,
          "PA engine at R = 4: E_ref sums |z|^2 over the observed tuples alone")

    # unobserved tail equals a shorter block
    tail = 37
    cut = [True] * (count - tail) + [False] * tail
    long_block = pachar_block(tuples, cut)
    short_block = pachar_block(tuples[:count - tail])
    check(np.array_equal(long_block.work_re, short_block.work_re)
          and np.array_equal(long_block.work_im, short_block.work_im)
          and (long_block.err_energy, long_block.ref_energy)
          == (short_block.err_energy, short_block.ref_energy),
          "PA engine: %d unobserved tuples at the end leave the result of the shorter block" % tail)

    # fit at R = 4 against R = 1 after as many updates
    full_rate = pachar_block(tuples, blocks=12)
    decimated = pachar_block(list(zip(yc, clean)), observed, blocks=48)
    full_nmse = 10 * np.log10(full_rate.err_energy / full_rate.ref_energy)
    decimated_nmse = 10 * np.log10(decimated.err_energy / decimated.ref_energy)
    check(abs(decimated_nmse - full_nmse) < 3.0,
          "PA engine: model NMSE %.1f dB at R = 4 after 48 blocks, %.1f dB at R = 1 after 12"
          % (decimated_nmse, full_nmse))


# -----------------------------------------------------------------------------
# Predistorter learning engine
# -----------------------------------------------------------------------------
def learn_inputs(rng, count):
    coef = [(0, 0)] * learn.SLOTS
    coef[0] = (32768, 0)
    for slot in range(1, learn.SLOTS):
        if learn.slot_enabled(slot, LEARN_CONFIG):
            coef[slot] = (int(rng.normal(0, 150)), int(rng.normal(0, 150)))
    h = [(0, 0)] * learn.PA_SLOTS
    h[0] = (30000, 2000)
    for slot in range(1, learn.PA_SLOTS):
        if learn.pa_slot_enabled(slot, LEARN_CONFIG):
            h[slot] = (int(rng.normal(0, 300)), int(rng.normal(0, 300)))
    u = random_pairs(rng, count, 5000)
    yc = learn.actuator_output(LEARN_CONFIG, coef, u)
    z = [(int(0.92 * a - 0.06 * b) + 30, int(0.06 * a + 0.92 * b)) for a, b in yc]
    weights = [(a << learn.WORK_EXTRA, b << learn.WORK_EXTRA) for a, b in coef]
    steps = [8] * learn.SLOTS
    return h, steps, weights, u, yc, z


def learn_checks(rng, check):
    count = 160
    h, steps, weights, u, yc, z = learn_inputs(rng, count)

    def run(z_values, observed, length=count):
        return learn.run_block(LEARN_CONFIG, h, steps, weights, u[:length], yc[:length],
                               z_values[:length], observed=observed)

    # every tuple observed
    plain = run(z, None)
    every = run(z, [True] * count)
    check(plain == every, "learning engine: every flag high gives the unflagged result")
    check(plain["weights"] != [tuple(w) for w in weights], "learning engine: the plain block moves the weights")

    # no tuple observed
    none = run(z, [False] * count)
    check(none["weights"] == [tuple(w) for w in weights] and none["err"] == 0 and none["ref"] == 0,
          "learning engine: every flag low leaves the weights and sums nothing")

    # z of an unobserved tuple is never read
    observed = flags(count, 4, 2)
    garbage = [(z_pair if seen else (-32768, 32767)) for z_pair, seen in zip(z, observed)]
    first = run(garbage, observed)
    second = run(z, observed)
    check(first == second, "learning engine at R = 4: z of the unobserved tuples changes nothing")
    check(first["weights"] != plain["weights"] and first["weights"] != [tuple(w) for w in weights],
          "learning engine at R = 4: the block moves the weights, and not as at R = 1")
    expected_ref = sum(a * a + b * b for (a, b), seen in zip(u, observed) if seen)
    check(first["ref"] == expected_ref, "learning engine at R = 4: E_ref sums |u|^2 over the observed tuples")

    # unobserved tail equals a shorter block, with no lead terms to reach past it
    tail = 11
    cut = [True] * (count - tail) + [False] * tail
    check(run(z, cut) == run(z, None, count - tail),
          "learning engine: %d unobserved tuples at the end leave the result of the shorter block" % tail)


# -----------------------------------------------------------------------------
# Observation path
# -----------------------------------------------------------------------------
def beat_outcome(valid, k0, decimation, length):
    """Result of the beat rules of a capture at R > 1, 'ok' or the abort case 1 to 3."""
    window = [k for k in range(k0 - decimation + 1, k0 + 1) if valid[k]]
    if not window:
        return 1, None
    k1 = window[0]
    last = k1 + length // LANES
    for k in range(k1 + 1, last + 1):
        due = (k - k1) % decimation == 0
        if due and not valid[k]:
            return 2, k1
        if not due and valid[k]:
            return 3, k1
    return "ok", k1


def path_checks(rng, check):
    lines = 1200
    y = np.zeros(lines * LANES, complex)
    y[200 * LANES:] = ofdm.to_fixed(ofdm.nr_ofdm((lines - 200) * LANES, rng), -12.0)

    # R = 1 unchanged
    base = obs.ObsSettings(pa=obs.PA_ARCTAN, delay_samples=140, fraction=0.25, phase=30.0,
                           noise_dbfs=-60.0, seed=4)
    valid, beats = obs.path_beats(y, base, lines)
    check(valid.all() and np.array_equal(beats, obs.observe(y, base).reshape(-1, LANES)),
          "path at R = 1: every line valid and the beats are the path samples")
    check(base.commands() == ["obspath %s %s" % (name, obs._number(getattr(base, name)))
                              for name in list(base.__dataclass_fields__)[:15]] + ["obspath enable 1"],
          "path at R = 1: case lines carry no link key")

    # one sample in R, at 4k + lR of the full-rate path
    quiet = replace(base, noise_dbfs=-2000.0)
    full = obs.observe(y, quiet)
    for decimation, phase in ((2, 1), (4, 3), (8, 6)):
        settings = replace(quiet, decimation=decimation, beat_phase=phase)
        valid, beats = obs.path_beats(y, settings, lines)
        k = np.nonzero(valid)[0]
        index = LANES * k[:, None] + np.arange(LANES)[None, :] * decimation
        inside = index[:, -1] < full.size
        check(np.array_equal(k, np.arange(phase, lines, decimation))
              and np.array_equal(beats[k[inside]], full[index[inside]])
              and not np.any(beats[~valid]),
              "path at R = %d, phase %d: beats every R lines, sample l at 4k + lR" % (decimation, phase))

    # too short a delay for the look-ahead
    try:
        obs.path_beats(y, replace(quiet, decimation=8, delay_samples=46), lines)
        refused = False
    except ValueError:
        refused = True
    check(refused, "path at R = 8: a fractional delay under 47 samples is refused")

    # link modes against the beat rules of the capture
    length = 1024
    k0 = 400
    expected = {"regular": "ok", "first_early": "ok", "first_late": "ok", "none_in_window": 1,
                "miss": 2, "extra": 3, "dead_adc": "ok", "silent": "ok", "dead_link": 1}
    for decimation in (2, 4, 8):
        for mode, outcome in expected.items():
            settings = obs.link_mode(replace(base, decimation=decimation, beat_phase=1), mode, k0,
                                     length)
            valid, beats = obs.path_beats(y, settings, lines)
            seen, k1 = beat_outcome(valid, k0, decimation, length)
            good = seen == outcome
            if mode == "first_early":
                good = good and k1 == k0 - decimation + 1
            if mode == "first_late":
                good = good and k1 == k0
            if mode == "dead_adc":
                good = good and not np.any(beats)
            if mode == "silent":
                noise = beats[valid]
                good = good and np.any(noise) and np.mean(np.abs(noise) ** 2) < 1e-4 * 32768 ** 2
            check(good, "link mode %s at R = %d: %s (first beat %s)" % (mode, decimation, seen, k1))


# -----------------------------------------------------------------------------
# Supervisor
# -----------------------------------------------------------------------------
def supervisor_checks(check):
    counts = [supervisor.written_samples(16384, r) for r in range(4)]
    check(counts == [16384, 8196, 4100, 2052] and supervisor.written_samples(1024, 3) == 132,
          "J = L at r = 0 and L / 2^r + 4 otherwise: %s" % counts)

    # the floor is a mean per written sample, the product exact
    floor = 0xFFFFFFFF
    for r in range(4):
        bound = floor * supervisor.written_samples(16384, r)
        check(not supervisor.power_low(bound, floor, 16384, r) and supervisor.power_low(bound - 1, floor, 16384, r),
              "low power at r = %d exactly below floor times J (%d)" % (r, bound))

    # reason order
    order = [supervisor.first_failed(failed) for failed in
             ({"abort", "overrange", "low_power", "align"}, {"overrange", "low_power", "align"},
              {"low_power", "align"}, {"align"}, set())]
    check(order == [supervisor.FREEZE_ABORT, supervisor.FREEZE_OVERRANGE, supervisor.FREEZE_LOW_POWER,
                    supervisor.FREEZE_ALIGN, supervisor.FREEZE_NONE],
          "freeze reason order abort, overrange, low power, alignment: %s" % order)
    silent = supervisor.capture_verdict(False, 0, 131 * 1000, 1000, 1024, 3)
    usable = supervisor.capture_verdict(False, 0, 132 * 1000, 1000, 1024, 3)
    check(silent == (supervisor.FREEZE_LOW_POWER, False) and usable == (supervisor.FREEZE_NONE, True),
          "a low-power capture never starts the alignment, a capture at the floor does")


# -----------------------------------------------------------------------------
# Statistics
# -----------------------------------------------------------------------------
class Access:
    def __init__(self, kind, addr, data):
        self.kind = kind
        self.addr = addr
        self.args = (data, 0xF)


def obs_streams(rng, length, decimation, phase, missing=()):
    streams = statunit.Streams(length)
    samples = ofdm.to_fixed(ofdm.nr_ofdm(length * LANES, rng), -15.0)
    valid = ((np.arange(length) - phase) % decimation == 0).astype(np.int64)
    valid[list(missing)] = 0
    streams.set(stat.TAP_OBS, 0, samples, valid)
    return streams


def spectrum_run(streams, cfg, length):
    """Edge of the publish and the published bins of one run of one snapshot."""
    unit = statunit.Unit(streams)
    writes = {1: Access("write", statunit.AVERAGES, 0), 2: Access("write", statunit.CONTROL, statunit.SPEC_START)}
    count = unit.spec_count
    for t in range(length):
        unit.edge(t, writes.get(t), 0, False, cfg)
        if unit.spec_count != count:
            return t, list(unit.published), unit
    return None, None, unit


def stat_checks(rng, check):
    shifts = [stat.schedule_shift(r) for r in range(4)]
    check(shifts == [0, 64, 192, 448] and 1411 + shifts[3] == 1859,
          "snapshot schedule moves by 64 (R - 1): %s" % shifts)
    check(abs(stat.bin_frequency_mhz(10, 2) - 10 * 1474.56 / 1024) < 1e-12
          and abs(stat.bin_frequency_mhz(200, 3) + 56 * 1474.56 / 2048) < 1e-12,
          "bins of the observation at R stand for k 1474.56 MHz / (256 R)")

    # first 64 valid beats of the span, zeros for those that do not arrive
    length = 4200
    j0 = stat.SNAPSHOT_PERIOD
    for decimation, phase, missing in ((1, 0, ()), (4, 3, ()), (8, 5, (j0 + 5 + 8 * 40,))):
        r = decimation.bit_length() - 1
        streams = obs_streams(rng, length, decimation, phase, missing)
        span = slice(j0, j0 + stat.snapshot_span(r))
        valid = streams.valid[span, stat.TAP_OBS].astype(bool)
        data = streams.i[span, stat.TAP_OBS] + 1j * streams.q[span, stat.TAP_OBS]
        samples = stat.snapshot_samples(valid, data, r)
        beats = data[valid][:stat.SNAPSHOT_GROUPS].ravel()
        expected = np.concatenate([beats, np.zeros(stat.FFT_POINTS - beats.size)])
        check(np.array_equal(samples, expected) and (r == 0 or valid.sum() == 64 - len(missing)),
              "snapshot at R = %d, phase %d: %d beats taken in order, %d zero samples"
              % (decimation, phase, min(valid.sum(), 64), 256 - beats.size))

        cfg = statunit.Config(fft_tap=stat.TAP_OBS, r=r)
        publish, bins, _ = spectrum_run(streams, cfg, length)
        truth = stat.run_result(stat.bin_power(samples.real.astype(np.int64)[None, :],
                                               samples.imag.astype(np.int64)[None, :]), 0)
        check(publish == j0 + stat.PUBLISH_DELAY + stat.schedule_shift(r)
              and bins == [int(b) for b in truth],
              "spectrum run at R = %d: published at j0 + %d with the bins of the ADC stream"
              % (decimation, None if publish is None else publish - j0))

    # histogram reference per ADC sample
    constant = statunit.Streams(600)
    level = 3000 + 4000j
    valid = (np.arange(600) % 4 == 1).astype(np.int64)
    constant.set(stat.TAP_OBS, 0, np.full(600 * LANES, level), valid)
    for r, expected in ((2, 25000000), (0, 25000000 // 4)):
        unit = statunit.Unit(constant)
        cfg = statunit.Config(k=6, hist_tap=stat.TAP_OBS, r=r)
        unit.edge(0, Access("write", statunit.CONTROL, statunit.HIST_START), 0, False, cfg)
        for t in range(1, 300):
            unit.edge(t, None, 0, False, cfg)
        check(unit.reference == expected,
              "histogram reference at tap 3, r = %d: %d, per %s" % (r, unit.reference,
                                                                  "ADC sample" if r else "full-rate sample"))


def run(check):
    rng = np.random.default_rng(12)
    pachar_checks(rng, check)
    learn_checks(rng, check)
    path_checks(rng, check)
    supervisor_checks(check)
    stat_checks(rng, check)
