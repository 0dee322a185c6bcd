#!/usr/bin/env python3
# =============================================================================
# selftest.py : checks of the reference model against itself
# =============================================================================

import os
import subprocess
import sys
import tempfile

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

from tdpd_model import actuator, cfr, coefsets, measure, ofdm, powtab, stimulus  # noqa: E402
from tdpd_model.case import load_regimes  # noqa: E402
from tdpd_model.emulate import synthetic_dump, write_dump  # noqa: E402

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
            out = synthetic_dump(valid, data, regimes, windows, switches)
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
            mixed = synthetic_dump(valid, data, regimes, windows,
                                   [(window.hi, window.lo + 40)] + switches[1:])
            other = synthetic_dump(valid, data, regimes, windows,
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
            late = synthetic_dump(valid, data, regimes, windows, [(window.hi, window.hi)] + switches[1:])
            early = synthetic_dump(valid, data, regimes, windows, [(window.lo, window.lo)] + switches[1:])
            flip = early.copy()
            candidates = [i for i in range(window.lo + 10, window.hi - 10)
                          if valid[i] and not np.array_equal(early[i], late[i])]
            flip[candidates[len(candidates) // 2]] = late[candidates[len(candidates) // 2]]
            write_dump(os.path.join(outdir, "dump.txt"), valid, flip)
            bad = subprocess.run([sys.executable, os.path.join(HERE, "check_case.py"), name, outdir],
                                 stdout=subprocess.PIPE, text=True)
            check(bad.returncode == 1, "%s fails a dump that switches back inside a window" % name)


def main():
    rng = np.random.default_rng(7)
    power_table(rng)
    actuator_reference(rng)
    actuator_float(rng)
    clip_and_counters(rng)
    post_checks(rng)
    print("SELFTEST %s" % ("PASS" if not failures else "FAIL %d" % len(failures)))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
