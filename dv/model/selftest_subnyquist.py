# =============================================================================
# selftest_subnyquist.py : capture and alignment checks at every decimation
# =============================================================================

import sys

import numpy as np

from tdpd_model import align, capture, obs, ofdm
from tdpd_model.stream import LANES

LENGTH = 4096
POISON = 32767 + 32767j
TX_LINES = 1600
RMS_DBFS = -15.0


# -----------------------------------------------------------------------------
# Edge streams with a known observation
# -----------------------------------------------------------------------------
def transmit(rng):
    data = ofdm.to_fixed(ofdm.nr_ofdm(TX_LINES * LANES, rng), RMS_DBFS)
    return data.reshape(TX_LINES, LANES)


def full_rate_observation(data, loop_delay, lag, edges):
    """Observation sample s, in the numbering of the edges, that meets u(n) at lag.

    u sample 4k + l of edge k is transmit sample 4(k - 72) + l, and the capture
    places observation sample s_0 + n at index n, so o(n + 260 + lag) = u(n)
    asks for sample s to be transmit sample s - D - lag - 288.
    """
    flat = data.ravel()
    s = np.arange(edges * LANES)
    source = s - loop_delay - lag - LANES * obs.CFR_DELAY
    inside = (source >= 0) & (source < flat.size)
    out = np.zeros(s.size, complex)
    out[inside] = flat[source[inside]]
    return out


def edge_streams(data, beats_valid, beats):
    valid = np.ones(data.shape[0], bool)
    return obs.EdgeStreams(valid, data, data, beats_valid, beats)


def capture_config(decimation, loop_delay):
    return obs.CaptureConfig(length_k=LENGTH // 1024, window_log2=6, loop_delay=loop_delay,
                             overrange=0x6000, decimation=decimation)


# -----------------------------------------------------------------------------
# Capture
# -----------------------------------------------------------------------------
def capture_checks(check, rng):
    print("capture at decimated observation")
    data = transmit(rng)
    edges = data.shape[0] + 200
    arm_edge = 10

    # full range of n_0 and the words written
    for decimation in (1, 2, 3):
        rate = 1 << decimation
        firsts = set()
        exact = True
        bounded = True
        complete = True
        for extra in range(LANES):
            loop_delay = 300 + extra
            full = full_rate_observation(data, loop_delay, 5, edges)
            for phase in range(rate):
                valid, beats = capture.adc_beats(full, decimation, phase, edges)
                cfg = capture_config(decimation, loop_delay)
                result = capture.capture(edge_streams(data, valid, beats), arm_edge, cfg)
                if result.reason != obs.CAP_OK:
                    complete = False
                    continue
                e = result.trigger_edge
                s0 = LANES * (e + obs.CFR_DELAY) + loop_delay - obs.CAP_LEAD_IN
                j = np.arange(LENGTH // rate + 4)
                expected = full[s0 + result.obs_first + rate * j]
                exact = exact and result.obs.size == j.size and np.array_equal(result.obs, expected)
                exact = exact and result.energy == sum(int(v.real) ** 2 + int(v.imag) ** 2
                                                       for v in expected)
                exact = exact and result.overrange == obs.overrange_count(expected, cfg.overrange)
                bounded = bounded and -(4 * rate - 1) <= result.obs_first <= 0
                firsts.add(result.obs_first)
        check(complete, "R = %d: every phase and D mod 4 captures with CAP_OK" % rate)
        check(exact, "R = %d: J = L/R + 4 ADC samples, sample j the observation at n_0 + jR, "
              "E_obs and overrange over them" % rate)
        check(bounded and firsts == set(range(-(4 * rate - 1), 1)),
              "R = %d: n_0 takes every value from -(4R - 1) to 0" % rate)

    # the three aborts and the beats that are not checked
    decimation = 2
    rate = 1 << decimation
    loop_delay = 262
    cfg = capture_config(decimation, loop_delay)
    full = full_rate_observation(data, loop_delay, 5, edges)
    valid, beats = capture.adc_beats(full, decimation, 1, edges)
    good = capture.capture(edge_streams(data, valid, beats), arm_edge, cfg)
    k0 = capture.first_beat_edge(good.trigger_edge, loop_delay)
    k1 = good.first_edge
    last = k1 + LENGTH // LANES
    check(good.reason == obs.CAP_OK and k0 - rate < k1 <= k0,
          "R = 4: first beat within k_0 - R + 1 to k_0")

    def abort(label, edges, value, edge):
        changed = valid.copy()
        changed[edges] = value
        result = capture.capture(edge_streams(data, changed, beats), arm_edge, cfg)
        zero = (result.length, result.overrange, result.energy, result.obs_first) == (0, 0, 0, 0)
        check(result.reason == obs.CAP_OBS_MISS and result.end_edge == edge and zero,
              "R = 4: %s aborts with CAP_OBS_MISS at its edge, result zero" % label)

    abort("no beat in the first window", slice(0, None), False, k0)
    abort("a missing due beat", k1 + 40 * rate, False, k1 + 40 * rate)
    abort("a beat between due edges", k1 + 7 * rate + 2, True, k1 + 7 * rate + 2)
    second = k1 + 1 if k1 < k0 else k1 - 1
    abort("a second beat in the first window", second, True, max(second, k1))
    fast, fast_beats = capture.adc_beats(full, 1, 1, edges)
    result = capture.capture(edge_streams(data, fast, fast_beats), arm_edge, cfg)
    check(result.reason == obs.CAP_OBS_MISS, "R = 4: an ADC at R = 2 aborts with CAP_OBS_MISS")

    outside = valid.copy()
    early = next(k for k in range(k0 - rate, 0, -1) if not valid[k])
    late = last + 2
    fresh = not valid[late]
    outside[early] = True
    outside[late] = True
    result = capture.capture(edge_streams(data, outside, beats), arm_edge, cfg)
    check(fresh and result.reason == obs.CAP_OK and np.array_equal(result.obs, good.obs),
          "R = 4: beats before k_0 - R + 1 and after k_1 + L/4 are not checked")

    # r = 0 keeps the full-rate capture and sums E_obs over L samples
    full = full_rate_observation(data, 261, 5, edges)
    beats = full.reshape(-1, LANES)
    result = capture.capture(edge_streams(data, np.ones(edges, bool), beats), arm_edge,
                             capture_config(0, 261))
    energy = sum(int(v.real) ** 2 + int(v.imag) ** 2 for v in result.obs)
    check(result.reason == obs.CAP_OK and result.obs.size == LENGTH and result.obs_first == 0
          and result.energy == energy, "R = 1: L samples, n_0 = 0 and E_obs over them")


# -----------------------------------------------------------------------------
# Alignment
# -----------------------------------------------------------------------------
def decimated_buffer(full, decimation, first, length):
    """Observation buffer of ADC samples j at full-rate index first + jR of full."""
    rate = 1 << decimation
    index = first + rate * np.arange(length // rate + 4) + obs.CAP_LEAD_IN
    return full[index]


def noiseless(rng, length, lag):
    """u(n) and a full-rate observation o(i) = u(i - 260 - lag), offset by the lead-in."""
    pad = 3 * obs.CAP_LEAD_IN
    x = ofdm.to_fixed(ofdm.nr_ofdm(length + 2 * pad, rng), RMS_DBFS)
    u = x[pad:pad + length]
    i = np.arange(length + 2 * obs.CAP_LEAD_IN) - obs.CAP_LEAD_IN
    full = x[pad + i - obs.CAP_LEAD_IN - lag]
    return u, full


def quality_checks(check, rng):
    print("alignment quality at decimated observation")
    cfg = align.AlignConfig(window=4096)
    for decimation in range(4):
        rate = 1 << decimation
        firsts = sorted({0, -(4 * rate - 1) if decimation else 0, -rate if decimation else 0})
        at_lane = []
        anywhere = []
        observed = []
        for lag in (-225, -1, 95, -200, 37, 150):
            u, full = noiseless(rng, LENGTH, lag)
            for first in firsts:
                buffer = decimated_buffer(full, decimation, first, LENGTH) if decimation \
                    else full[obs.CAP_LEAD_IN:obs.CAP_LEAD_IN + LENGTH]
                unit = align.AlignUnit()
                result = unit.evaluate(u, buffer, LENGTH, cfg, decimation=decimation,
                                       obs_first=first)
                corr = result.correlation
                first_lane = (lag + align.MAX_LAG) % align.LAG_LANES == 0
                (at_lane if first_lane else anywhere).append(
                    (corr.ok and corr.lag == lag, corr.quality))
                if corr.ok:
                    observed.append(int(result.observed.sum()) == corr.block // rate)
        check(all(ok and q == 65535 for ok, q in at_lane),
              "R = %d: noiseless q is 65535, 1.0 within the rounding, at lags of lane 0" % rate)
        worst = min(q for _, q in anywhere)
        check(all(ok for ok, _ in anywhere) and worst >= 0.98 * 65536,
              "R = %d: noiseless q is within 2 %% of 1.0 at other lags (worst %.4f)"
              % (rate, worst / 65536))
        check(observed and all(observed), "R = %d: exactly B/R tuples are observed" % rate)


def periodic(rng, size, delay):
    """A band-limited periodic signal at -15 dBFS and its copy delayed by delay samples."""
    freq = np.fft.fftfreq(size)
    spectrum = np.where(np.abs(freq) < 0.15, np.exp(2j * np.pi * rng.random(size)), 0)
    scale = 10 ** (RMS_DBFS / 20) * 32768 / np.sqrt(np.mean(np.abs(np.fft.ifft(spectrum)) ** 2))
    signals = []
    for shift in (0.0, delay):
        x = np.fft.ifft(spectrum * np.exp(-2j * np.pi * freq * shift)) * scale
        signals.append(np.round(x.real) + 1j * np.round(x.imag))
    return signals


def stream_checks(check, rng):
    print("stream at the path delay")
    size = 8192
    unity = (32768, 0)
    for decimation in range(4):
        rate = 1 << decimation
        worst = -1000.0
        for delay in (12.25, -40.59375, 101.90625, -256.0, 255.984375):
            x, delayed = periodic(rng, size, obs.CAP_LEAD_IN + delay)
            first = -(2 * rate - 1) if decimation else 0
            if decimation:
                index = first + rate * np.arange(LENGTH // rate + 4)
            else:
                index = np.arange(LENGTH)
            sums = align.stream_sums(x[:LENGTH], delayed[index % size], LENGTH - align.GUARD,
                                     int(delay * align.FRAC_ONE), unity, decimation, first)
            worst = max(worst, 10 * np.log10(max(sums.err_energy, 1) / sums.ref_energy))
        check(worst < -40.0, "R = %d: a noiseless stream at the path delay has an NMSE below "
              "-40 dB (worst %.1f dB)" % (rate, worst))


# -----------------------------------------------------------------------------
# Delay accuracy, a test of its own
# -----------------------------------------------------------------------------
SWEEP = (-256.0, -200.25, -131.875, -64.5, -0.015625, 0.0, 0.5, 1.25, 37.71875, 99.0,
         187.40625, 240.5)
TOLERANCE = 3


def delay_checks(check, rng):
    """Measured delay against the path delay at L = 16K, as the full-rate cases check it."""
    print("measured delay of a noiseless four-carrier OFDM observation, L = 16K, W = 4096")
    length = 16384
    pad = 800
    cfg = align.AlignConfig(window=4096)
    for decimation in range(4):
        rate = 1 << decimation
        errors = []
        for delay in SWEEP:
            x = ofdm.to_fixed(ofdm.nr_ofdm(length + 2 * pad, rng), RMS_DBFS)
            whole = int(np.floor(obs.CAP_LEAD_IN + delay))
            path = obs.ObsSettings(delay_samples=whole, fraction=delay - np.floor(delay))
            full = obs.observe(x, path)
            u = x[pad:pad + length]
            firsts = (0,) if decimation == 0 else (0, -(2 * rate - 1), -(4 * rate - 1))
            for first in firsts:
                if decimation:
                    buffer = full[pad + first + rate * np.arange(length // rate + 4)]
                else:
                    buffer = full[pad:pad + length]
                corr = align.correlate(u, buffer, length, cfg, decimation, first)
                errors.append(corr.refined - delay * align.FRAC_ONE if corr.ok else np.inf)
        errors = np.abs(np.array(errors))
        check(errors.max() <= TOLERANCE,
              "R = %d: every measured delay within %d/64 sample of the path (worst %.2f/64, "
              "%d of %d beyond)" % (rate, TOLERANCE, errors.max(), int(np.sum(errors > TOLERANCE)),
                                    errors.size),
              "delay_r%d" % rate)


def read_range_checks(check, rng):
    print("stream reads at the lag limits")
    limits = (align.DELAY_MIN, align.DELAY_MIN + 1, align.DELAY_MIN + 63,
              align.DELAY_MAX - 63, align.DELAY_MAX, -1, 0, 1)
    norm = (23170, -23170)
    for length in (1024, 16384):
        block = length - align.GUARD
        for decimation in (1, 2, 3):
            rate = 1 << decimation
            inside = True
            counted = True
            covered = True
            for first in (0, -(4 * rate - 1), -1):
                count = length // rate + 4
                written = ofdm.to_fixed(ofdm.nr_ofdm(count, rng), -6.0)
                u_data = ofdm.to_fixed(ofdm.nr_ofdm(length, rng), -6.0)

                # everything outside the stated ranges poisoned
                u_clean = np.zeros(obs.CAP_DEPTH, complex)
                u_clean[:length] = u_data
                u_poison = np.full(obs.CAP_DEPTH, POISON)
                u_poison[:length - 520] = u_data[:length - 520]
                low = -((first - 7) // rate)
                high = (length - 9 - first) // rate
                o_clean = np.zeros(obs.CAP_DEPTH, complex)
                o_clean[:count] = written
                o_poison = np.full(obs.CAP_DEPTH, POISON)
                o_poison[low:high + 1] = written[low:high + 1]
                for delay in limits:
                    clean = align.aligned_stream(u_clean, u_clean, o_clean, block, delay, norm,
                                                 decimation, first)
                    poisoned = align.aligned_stream(u_poison, u_poison, o_poison, block, delay,
                                                    norm, decimation, first)
                    inside = inside and all(np.array_equal(a, b) for a, b in (
                        (clean.u, poisoned.u), (clean.y, poisoned.y), (clean.z, poisoned.z),
                        (clean.observed, poisoned.observed)))
                    counted = counted and int(clean.observed.sum()) == block // rate

                    # the words of the read schedule hold every sample the stream uses
                    lag = delay // align.FRAC_ONE
                    position = clean.index[clean.observed] + obs.CAP_LEAD_IN + lag
                    words = (position - first) // rate // LANES
                    plan = align.read_words(length, 4096, delay, decimation, first)
                    low, high = plan["stream"]["obs"]
                    covered = covered and low <= words.min() and words.max() <= high
            check(inside, "L = %d, R = %d: u and y taps stay in 0 to L - 521 and the observation "
                  "in 7 to L - 9 at every lag limit" % (length, rate))
            check(counted, "L = %d, R = %d: B/R tuples observed at every lag limit"
                  % (length, rate))
            check(covered, "L = %d, R = %d: the stream's observation words hold every observed "
                  "sample at every lag limit" % (length, rate))


def read_word_checks(check):
    print("capture words read at the lag limits")
    for decimation in range(4):
        rate = 1 << decimation
        firsts = (0,) if decimation == 0 else (0, -(4 * rate - 1))
        inside = True
        for length in (1024, 4096, 16384):
            limit = length // 4 if decimation == 0 else length // (4 * rate) + 1
            for first in firsts:
                for delay in (align.DELAY_MIN, align.DELAY_MAX, 0):
                    plan = align.read_words(length, 4096, delay, decimation, first)
                    for ranges in plan.values():
                        for key, (low, high) in ranges.items():
                            top = limit if key == "obs" else length // 4
                            inside = inside and 0 <= low <= high < top
        check(inside, "R = %d: every capture read addresses a word below %s" %
              (rate, "L/4" if decimation == 0 else "L/(4R) + 1 in the observation, L/4 elsewhere"))


def end_to_end_checks(check, rng):
    print("capture and alignment at R = 4")
    data = transmit(rng)
    edges = data.shape[0] + 200
    decimation = 2
    lag = 21
    loop_delay = 263
    full = full_rate_observation(data, loop_delay, lag, edges)
    valid, beats = capture.adc_beats(full, decimation, 3, edges)
    cfg = capture_config(decimation, loop_delay)
    result = capture.capture(edge_streams(data, valid, beats), 10, cfg)
    unit = align.AlignUnit()
    evaluated = unit.evaluate(result.u, result.obs, result.length, align.AlignConfig(),
                              decimation=result.decimation, obs_first=result.obs_first)
    corr = evaluated.correlation
    aligned = corr.ok and corr.lag == lag and corr.quality >= 0.98 * 65536
    check(result.reason == obs.CAP_OK and aligned,
          "the capture's buffer and n_0 align at the lag of the path (q %.4f)"
          % (corr.quality / 65536))
    tuples = unit.stream(result.u, result.y, result.obs)
    check(tuples is not None and np.array_equal(tuples.z, evaluated.z)
          and int(tuples.observed.sum()) == corr.block // 4,
          "a stream pass repeats the tuples of the evaluate pass")
    unit.stop(correlation=True)
    check(unit.stream(result.u, result.y, result.obs) is None,
          "a stream pass after a stopped correlation fails")


def run(check):
    rng = np.random.default_rng(12)
    capture_checks(check, rng)
    quality_checks(check, rng)
    stream_checks(check, rng)
    read_range_checks(check, rng)
    read_word_checks(check)
    end_to_end_checks(check, rng)


def main():
    failures = []

    def check(condition, text, name=None):
        print("  %s %s" % ("pass" if condition else "FAIL", text))
        if not condition:
            failures.append(name)

    # The delay checks close with the names of those that failed, so that the
    # known-issues list can waive each on its own.
    if sys.argv[1:] == ["--delay"]:
        delay_checks(check, np.random.default_rng(9))
        print("CHECK delay %s" % " ".join(["FAIL"] + failures if failures else ["PASS"]))
    else:
        run(check)
        print("SELFTEST %s" % ("PASS" if not failures else "FAIL %d" % len(failures)))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
