#!/usr/bin/env python3
# =============================================================================
# selftest.py : checks of the reference model against itself
# =============================================================================

import math
import os
import subprocess
import sys
import tempfile

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

from tdpd_model import actuator, cfr, cfrcheck, coefsets, measure, ofdm, powtab, stimulus  # noqa: E402
from tdpd_model.case import load_regimes  # noqa: E402
from tdpd_model.emulate import synthetic_dump, write_dump  # noqa: E402

import selftest_env  # noqa: E402
import selftest_obs  # noqa: E402
import selftest_subnyquist  # noqa: E402

failures = []


def check(condition, text):
    print("  %s %s" % ("pass" if condition else "FAIL", text))
    if not condition:
        failures.append(text)


def power_table(rng):
    print("power table")
    edges = [0, 1, 2, 3, (1 << 30) - 1, 1 << 30, (1 << 30) + 1, 1 << 31]
    edges += [1 << b for b in range(31)] + [(1 << b) - 1 for b in range(1, 31)]
    exact = np.concatenate([rng.integers(0, (1 << 31) + 1, 4000), edges])
    spread = np.concatenate([rng.integers(1, 1 << 30, 200000), rng.integers(1, 1 << 16, 50000)])
    magnitude = np.sqrt(spread / 2.0 ** 30)

    for bits in (powtab.ENGINE_POW_BITS, powtab.ACTUATOR_POW_BITS):
        rows = powtab.pow_rows(exact, bits)
        same = all(list(rows[:, i]) == powtab.pow_rows_reference(int(v), bits)
                   for i, v in enumerate(exact))
        check(same, "B = %d: vectorized rows equal the step-by-step definition on %d inputs"
              % (bits, exact.size))

        # the table error is fixed in absolute terms, so the bound grows with B
        rows = powtab.pow_rows(spread, bits)
        for k in range(1, powtab.ORDERS):
            error = np.abs(rows[k] - magnitude ** k * 2.0 ** bits).max()
            bound = (k * k / 16 + 1.5) * 2 ** (bits - powtab.ENGINE_POW_BITS)
            check(error <= bound, "B = %d: T_%d within %.2f LSB of |x|^%d (bound %.2f)"
                  % (bits, k, error, k, bound))

        one = 1 << bits
        full = powtab.pow_rows(np.array([1 << 30, 1 << 31, 0]), bits)
        check(np.all(full[:, :2] == one) and np.all(full[1:, 2] == 0) and full[0, 2] == one,
              "B = %d: T_k is one at and above full scale and zero at zero input" % bits)
    check(powtab.POW_ONE == 1 << powtab.ENGINE_POW_BITS and
          powtab.pow_rows_reference(1 << 20) == powtab.pow_rows_reference(1 << 20, powtab.ENGINE_POW_BITS),
          "the engines' rows are the default")


def actuator_reference(rng):
    print("actuator")
    for trial in range(8):
        cfg = coefsets.random_config(rng)
        coef = coefsets.random_full(rng) if trial % 2 else coefsets.random_small(rng)
        x = ofdm.uniform(400, rng, bits=int(rng.integers(4, 17)))
        x[100:120] = 0
        fast = actuator.actuate(x.real, x.imag, coef, cfg)
        slow, flags = actuator.actuate_reference(x, coef, cfg)
        check(np.array_equal(fast.samples, slow) and np.array_equal(fast.saturated, flags),
              "vectorized equals per-sample integers at %s" % (cfg,))
    identity = actuator.identity_set()
    x = ofdm.uniform(4000, rng)
    for cfg in (actuator.ActConfig(), actuator.ActConfig(13, 7, 4, 4, 7)):
        out = actuator.actuate(x.real, x.imag, identity, cfg).samples
        check(np.array_equal(out, x), "identity set passes samples unchanged at %s" % (cfg,))
    check(np.array_equal(actuator.apply_gain(x, actuator.UNITY_GAIN), x), "unity gain passes samples")
    half = actuator.apply_gain(np.array([3 + 5j, -3 - 5j, -32768 + 32767j]), 1 << 15)
    check(np.array_equal(half, np.array([2 + 3j, -1 - 2j, -16384 + 16384j])), "half gain rounds half up")


def actuator_float(rng):
    print("fixed point against the float GMP")
    cfg = actuator.ActConfig(7, 2, 1, 1, 2)
    x = stimulus.ofdm_lines(rng, 32768, -12.0).ravel()
    coef = coefsets.pa_inverse(x[:65536] / 32768, cfg)
    fixed = actuator.actuate(x.real, x.imag, coef, cfg).samples / 32768
    reference = actuator.gmp_float(x / 32768, coef, cfg)
    figure = measure.error_dbc(fixed, reference)
    check(figure <= -70.0, "realistic set at -12 dBFS: %.2f dBc" % figure)
    unit = x / 32768
    z = coefsets.pa_model(fixed)
    raw = coefsets.pa_model(unit)
    before = measure.error_dbc(raw / (np.vdot(unit, raw) / np.vdot(unit, unit)), unit)
    after = measure.error_dbc(z / (np.vdot(unit, z) / np.vdot(unit, unit)), unit)
    check(after < before - 20, "the set linearizes the mild PA: NMSE %.1f dB to %.1f dB" % (before, after))
    cfg = actuator.ActConfig(13, 7, 4, 4, 7)
    coef = coefsets.random_small(rng, high_bits=6, unity_spread=256)
    x = stimulus.ofdm_lines(rng, 8192, -12.0).ravel()
    fixed = actuator.actuate(x.real, x.imag, coef, cfg).samples / 32768
    figure = measure.error_dbc(fixed, actuator.gmp_float(x / 32768, coef, cfg))
    check(figure <= -70.0, "small random set at the largest structure: %.2f dBc" % figure)


def clip_and_counters(rng):
    print("CFR")
    index = np.arange(128 * 256, 512 * 256)
    table = cfr.RSQRT_TABLE
    root = table[index >> 8] + (((table[(index >> 8) + 1] - table[index >> 8]) * (index & 255)) >> 8)
    relative = np.concatenate([root * np.sqrt((index << 15).astype(float)) / 2.0 ** 32 - 1,
                               root * np.sqrt(((index + 1) << 15).astype(float)) / 2.0 ** 32 - 1])
    check(relative.min() > -2.5e-5 and relative.max() < 2.5e-5,
          "reciprocal square root relative error %.2e to %.2e" % (relative.min(), relative.max()))
    x = ofdm.uniform(100000, rng)
    for level in (32767, 0x4800, 1000, 1):
        y, clipped = cfr.hard_clip(x, level)
        magnitude = np.abs(y[clipped])
        check(np.array_equal(y[~clipped], x[~clipped]) and magnitude.max() <= level + 2,
              "clip at %d: unclipped samples pass, clipped magnitude at most level + 2" % level)
    ramp = np.zeros(64, complex)
    ramp[20] = 20000
    z_re, _ = cfr.interpolate(ramp)
    check(z_re[40] == 20000 and z_re[39] == z_re[41] == (19989 * 20000 + (1 << 14)) >> 15,
          "half-band impulse response")
    dc = np.full(64, 1000 + 0j)
    z_re, _ = cfr.interpolate(dc)
    check(np.all(z_re[10:100] == 1000), "half-band gain at DC is one")


# -----------------------------------------------------------------------------
# Peak cancellation, one sample at a time in Python integers
# -----------------------------------------------------------------------------
def rsqrt_reference(s, width):
    b = s.bit_length() - 1
    e = (width - 1 - b) >> 1
    n = s << (2 * e)
    j = n >> (width - 9)
    r = (n >> (width - 17)) % 256

    def entry(index):
        return (math.isqrt((1 << 43) // index) + 1) // 2

    return entry(j) + (entry(j + 1) - entry(j)) * r // 256, e


def stage_reference(x, valid, stage, config_at, blocked):
    """Stage output samples, per-beat counts and allocation edges, from the specification text."""
    count = len(x)
    beats = count // 4

    def sample(i):
        return x[i] if 0 <= i < count else (0, 0)

    def z(m):
        if m < 0 or m >= 2 * count:
            return (0, 0)
        if m % 2 == 0:
            return sample(m // 2)
        n = (m - 1) // 2
        parts = []
        for part in range(2):
            acc = sum(h * (sample(n - k)[part] + sample(n + 1 + k)[part]) for k, h in enumerate(cfr.HALFBAND))
            parts.append((acc + (1 << 14)) >> 15)
        return tuple(parts)

    def p(m):
        zi, zq = z(m)
        return zi * zi + zq * zq

    load = cfr.STAGE_LOAD[stage]
    last = [None] * 8
    total = [[0, 0] for _ in range(count)]
    over, peaks, cancelled, edges = [0] * beats, [0] * beats, [0] * beats, []
    for e in range(beats):
        cfg = config_at(e + load)
        if not (valid[e] and cfg.stage_enable[stage]):
            continue
        t = cfg.stage_threshold[stage]
        found = []
        for d in range(8):
            m = 8 * e + d
            over[e] += p(m) > t * t
            if p(m) > t * t and p(m) > p(m - 1) and p(m) >= p(m + 1):
                found.append(m)
        peaks[e] = len(found)
        if not found:
            continue
        m = found[0]
        for candidate in found[1:]:
            if p(candidate) > p(m):
                m = candidate
        edge = e + load + cfr.ALLOCATION_DELAY
        now = config_at(edge)
        if not now.stage_enable[stage] or blocked(edge):
            continue
        free = [g for g in range(now.stage_generators[stage]) if last[g] is None or edge >= last[g] + 33]
        if not free:
            continue
        last[free[0]] = edge
        cancelled[e] = 1
        edges.append(edge)
        w, shift = rsqrt_reference(p(m), 34)
        r = ((t * w) * (1 << shift) + (1 << 15)) // (1 << 16)
        c = max(0, (1 << 17) - r)
        alpha = [(part * c + (1 << 16)) // (1 << 17) for part in z(m)]
        words = now.pulse[stage]
        for n in range(count):
            tap = 2 * n - m + 128
            if 0 <= tap <= 255:
                word = words[tap]
                h_i = ((word & 0xFFFF) ^ 0x8000) - 0x8000
                h_q = (((word >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
                total[n][0] += alpha[0] * h_i - alpha[1] * h_q
                total[n][1] += alpha[0] * h_q + alpha[1] * h_i
    out = []
    for n in range(count):
        out.append(tuple(max(-32768, min(32767, (x[n][part] * (1 << 15) - total[n][part] + (1 << 14)) >> 15))
                         for part in range(2)))
    return out, over, peaks, cancelled, edges


def cfr_reference(x, valid, configs, drains):
    """Actuator input and counts; apply k raises its drain request at edge drains[k]."""
    samples = [(int(v.real), int(v.imag)) for v in x]
    applies = []

    def config_at(edge):
        return configs[sum(1 for a in applies if a < edge)]

    def blocked(edge):
        return any(d < edge <= a for d, a in zip(drains, applies))

    for drain in drains + [None]:
        stage_in = samples
        results = []
        edges = []
        for stage in range(2):
            result = stage_reference(stage_in, valid, stage, config_at, blocked)
            results.append(result)
            edges += result[4]
            stage_in = result[0]
        if drain is None:
            break
        before = [e for e in edges if e <= drain]
        applies.append(max(drain + 1, (max(before) + 32) if before else drain + 1))
    u = []
    for n, (i, q) in enumerate(stage_in):
        cfg = config_at(n // 4 + cfr.CLIP_LOAD)
        level = min(cfg.clip_level, 32767)
        s = i * i + q * q
        if cfg.clip_enable and s > level * level:
            w, e = rsqrt_reference(s, 32)
            i, q = [max(-32768, min(32767, ((part * level << e) * w + (1 << 31)) >> 32)) for part in (i, q)]
        u.append(complex(i, q) if valid[n // 4] else 0)
    return np.array(u), results, applies


def peak_cancellation(rng):
    print("peak cancellation against a per-sample reference")
    lines = 160
    for trial in range(6):
        signal = ofdm.uniform(4 * lines, rng, bits=11).astype(complex)
        for line in range(lines):
            if rng.random() < 0.7:
                centre = 4 * line + int(rng.integers(0, 4))
                width = float(rng.uniform(0.7, 2.0))
                for n in range(max(0, centre - 6), min(4 * lines, centre + 7)):
                    signal[n] += float(rng.uniform(8000, 26000)) * np.sinc((n - centre) / width)
        x = np.clip(np.round(signal.real), -32768, 32767) + 1j * np.clip(np.round(signal.imag), -32768, 32767)
        valid = rng.random(lines) > 0.1
        x = np.where(np.repeat(valid, 4), x, 0)
        configs = []
        for _ in range(3):
            pulse = tuple(cfr.pulse_words(ofdm.uniform(cfr.PULSE_TAPS, rng, bits=int(rng.integers(10, 17)))))
            configs.append(cfr.CfrConfig(stage_enable=(bool(rng.integers(0, 4)), bool(rng.integers(0, 4))),
                                         stage_threshold=(int(rng.integers(6000, 20000)), int(rng.integers(6000, 20000))),
                                         clip_enable=bool(rng.integers(0, 2)), clip_level=int(rng.integers(8000, 40000)),
                                         stage_generators=(int(rng.integers(1, 9)), int(rng.integers(1, 9))),
                                         pulse=(pulse, tuple(cfr.pulse_words(ofdm.uniform(256, rng))))))
        first = int(rng.integers(20, lines // 2 - 20))
        drains = [first, first + int(rng.integers(40, lines // 2))]
        u, results, applies = cfr_reference(x, valid, configs, drains)
        schedule = cfr.resolve(x, valid, configs, drains)
        front = cfr.cfr_front(x, valid, schedule)
        same = np.array_equal(front.u, u) and schedule.apply == applies
        for stage in range(2):
            same &= np.array_equal(front.over[stage], results[stage][1])
            same &= np.array_equal(front.peaks[stage], results[stage][2])
            same &= np.array_equal(front.cancelled[stage], results[stage][3])
        check(same, "trial %d: output, applies %s and counts equal, %d and %d peaks cancelled"
              % (trial, applies, int(np.sum(results[0][3])), int(np.sum(results[1][3]))))


def post_checks(rng):
    print("post-checks on synthetic dumps")
    with tempfile.TemporaryDirectory() as folder:
        for name in ("swap_atomic", "mode_change_traffic", "act_dbc_400m"):
            outdir = os.path.join(folder, name)
            subprocess.run([sys.executable, os.path.join(HERE, "make_case.py"), name, outdir],
                           check=True, stdout=subprocess.DEVNULL)
            meta, arrays, regimes, windows = load_regimes(outdir)
            valid, data = arrays["valid"], arrays["data"]
            switches = []
            for window in windows:
                line = int(rng.integers(window.lo, window.hi + 1))
                switches.append((min(window.hi, line + int(rng.integers(5, 24))), line))
            out = synthetic_dump(valid, data, regimes, switches)
            write_dump(os.path.join(outdir, "dump.txt"), valid, out)
            good = subprocess.run([sys.executable, os.path.join(HERE, "check_case.py"), name, outdir],
                                  stdout=subprocess.PIPE, text=True)
            check(good.returncode == 0, "%s passes an ideal dump" % name)
            if good.returncode:
                print(good.stdout)
            if not windows:
                bad_out = out.copy()
                bad_out[valid] += 1
                write_dump(os.path.join(outdir, "dump.txt"), valid, bad_out)
                bad = subprocess.run([sys.executable, os.path.join(HERE, "check_case.py"), name, outdir],
                                     stdout=subprocess.PIPE, text=True)
                check(bad.returncode == 1, "%s fails a dump that is off by one LSB" % name)
                continue
            # a group that mixes the two sets inside one window
            window = windows[0]
            mixed = synthetic_dump(valid, data, regimes,
                                   [(window.hi, window.lo + 40)] + switches[1:])
            other = synthetic_dump(valid, data, regimes,
                                   [(window.lo, window.lo)] + switches[1:])
            line = window.lo + 10
            while not valid[line] or np.array_equal(mixed[line, 2:], other[line, 2:]):
                line += 1
            assert line < window.lo + 40
            mixed[line, 2:] = other[line, 2:]
            write_dump(os.path.join(outdir, "dump.txt"), valid, mixed)
            bad = subprocess.run([sys.executable, os.path.join(HERE, "check_case.py"), name, outdir],
                                 stdout=subprocess.PIPE, text=True)
            check(bad.returncode == 1, "%s fails a dump with one group mixing two sets" % name)
            # a switch that goes back
            late = synthetic_dump(valid, data, regimes, [(window.hi, window.hi)] + switches[1:])
            early = synthetic_dump(valid, data, regimes, [(window.lo, window.lo)] + switches[1:])
            flip = early.copy()
            candidates = [i for i in range(window.lo + 10, window.hi - 10)
                          if valid[i] and not np.array_equal(early[i], late[i])]
            flip[candidates[len(candidates) // 2]] = late[candidates[len(candidates) // 2]]
            write_dump(os.path.join(outdir, "dump.txt"), valid, flip)
            bad = subprocess.run([sys.executable, os.path.join(HERE, "check_case.py"), name, outdir],
                                 stdout=subprocess.PIPE, text=True)
            check(bad.returncode == 1, "%s fails a dump that switches back inside a window" % name)


def cfr_post_check(rng):
    print("CFR post-check on synthetic dumps")
    with tempfile.TemporaryDirectory() as folder:
        outdir = os.path.join(folder, "cfr_drain")
        subprocess.run([sys.executable, os.path.join(HERE, "make_case.py"), "cfr_drain", outdir],
                       check=True, stdout=subprocess.DEVNULL)
        meta, arrays, _, _ = load_regimes(outdir)
        segments, records = cfrcheck.load_plan(meta)
        valid, data = arrays["valid"], arrays["data"]
        segment = segments[0]
        first, second = [a.lo + int(rng.integers(1, 8)) for a in segment.applies]
        _, schedule = cfrcheck.segment_front(valid, data, segment, [first])
        for label, delay, want in (("passes a drain of the specified length", schedule.apply[0] - first, 0),
                                   ("fails a drain 8 edges too long", schedule.apply[0] - first + 8, 1)):
            front, _ = cfrcheck.segment_front(valid, data, segment, [first], [first + delay])
            edge = cfr.apply_edge(front.allocations, second)
            front, _ = cfrcheck.segment_front(valid, data, segment, [first, second], [first + delay, edge])
            write_dump(os.path.join(outdir, "dump.txt"), valid, cfrcheck.block_output(front, valid))
            with open(os.path.join(outdir, "record.txt"), "w") as handle:
                for record in records:
                    handle.write("%05x %08x\n" % (0, cfrcheck.counter(front, valid, record.kind)))
            run = subprocess.run([sys.executable, os.path.join(HERE, "check_case.py"), "cfr_drain", outdir],
                                 stdout=subprocess.PIPE, text=True)
            check(run.returncode == want, "cfr_drain %s" % label)


def main():
    rng = np.random.default_rng(7)
    power_table(rng)
    actuator_reference(rng)
    actuator_float(rng)
    clip_and_counters(rng)
    peak_cancellation(rng)
    post_checks(rng)
    cfr_post_check(rng)
    selftest_env.run(check)
    selftest_obs.run(check)
    selftest_subnyquist.run(check)
    print("SELFTEST %s" % ("PASS" if not failures else "FAIL %d" % len(failures)))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
