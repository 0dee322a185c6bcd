#!/usr/bin/env python3
# =============================================================================
# gen_cases.py : alignment unit test cases from the model
# =============================================================================
"""Writes the alignment unit test cases and their expected results."""

import argparse
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, 'dv', 'model'))
from tdpd_model import align  # noqa: E402
from tdpd_model.align import LEAD_IN  # noqa: E402

SAMPLE_RATE_MHZ = 1474.56
CFG = {'window': 1024, 'quality': 16384, 'unique_ratio': 32, 'min_curvature': 16}


def band_noise(rng, n, band):
    spec = rng.normal(size=n) + 1j * rng.normal(size=n)
    freq = np.fft.fftfreq(n)
    spec[np.abs(freq) > band] = 0
    return spec


def ofdm(rng, n, band):
    spec = np.zeros(n, dtype=complex)
    freq = np.fft.fftfreq(n)
    used = (np.abs(freq) <= band) & (freq != 0)
    qam = (rng.integers(0, 4, size=n) * 2 - 3) + 1j * (rng.integers(0, 4, size=n) * 2 - 3)
    spec[used] = qam[used]
    return spec


def flat_band(rng, n, band):
    freq = np.fft.fftfreq(n)
    spec = np.exp(2j * np.pi * rng.random(n))
    spec[np.abs(freq) > band] = 0
    return spec


def carriers(rng, n, centres, half_width):
    freq = np.fft.fftfreq(n)
    qam = (rng.integers(0, 4, size=n) * 2 - 3) + 1j * (rng.integers(0, 4, size=n) * 2 - 3)
    used = np.zeros(n, dtype=bool)
    for centre in centres:
        used |= np.abs(freq - centre) <= half_width
    return np.where(used, qam, 0)


def to_time(spec, delay, rms):
    n = len(spec)
    freq = np.fft.fftfreq(n)
    sig = np.fft.ifft(spec * np.exp(-2j * np.pi * freq * delay))
    sig = sig / np.sqrt(np.mean(np.abs(np.fft.ifft(spec)) ** 2)) * rms
    return sig


def quantize(sig):
    re = np.clip(np.round(sig.real * 32768), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(sig.imag * 32768), -32768, 32767).astype(np.int64)
    return re + 1j * im


def make_case(rng, kind, length, delay, gain, noise=1e-3, decimation=0, obs_first=0):
    n = 4 * length
    if kind == 'noise':
        spec = band_noise(rng, n, 0.2)
    elif kind == 'flat400':
        spec = flat_band(rng, n, 200 / SAMPLE_RATE_MHZ)
    elif kind == 'carriers':
        spec = carriers(rng, n, (150 / SAMPLE_RATE_MHZ, -150 / SAMPLE_RATE_MHZ), 50 / SAMPLE_RATE_MHZ)
    elif kind == 'ofdm':
        spec = ofdm(rng, n, 0.034)
    else:
        spec = np.zeros(n, dtype=complex)
        spec[int(0.05 * n)] = 1.0
    u_full = to_time(spec, 0, 0.2)
    o_full = to_time(spec, LEAD_IN + delay, 0.2) * gain
    if kind == 'dead':
        o_full = 0 * o_full
    o_full = o_full + noise * (rng.normal(size=n) + 1j * rng.normal(size=n))
    u = quantize(u_full[:length])
    y = quantize(u_full[:length] * (1.0 - 0.5 * np.abs(u_full[:length]) ** 2) * 0.9)
    if decimation == 0:
        return u, y, quantize(o_full[:length])

    # ADC sample j of the full-rate index n_0 + jR, the signal being periodic
    # in n. The words past the written samples hold a loud earlier capture.
    rate = 1 << decimation
    written = length // rate + 4
    position = (obs_first + rate * np.arange(written)) % n
    stale = 0.5 * (rng.normal(size=length - written) + 1j * rng.normal(size=length - written))
    o = np.concatenate([quantize(o_full[position]), quantize(stale)])
    return u, y, o


def write_hex(path, sig):
    with open(path, 'w') as handle:
        for value in sig:
            re = int(value.real) & 0xFFFF
            im = int(value.imag) & 0xFFFF
            handle.write(f'{(im << 16) | re:08x}\n')


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', required=True)
    parser.add_argument('--long', action='store_true', help='add a 16K capture at a 4K window')
    parser.add_argument('--refine', action='store_true',
                        help='wideband cases whose delay must come out within 1/64 sample')
    parser.add_argument('--hold', action='store_true',
                        help='a sequence of correlations through the delay hold')
    parser.add_argument('--decimated', action='store_true',
                        help='correlations and streams at R = 2, 4 and 8')
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(7)
    g1 = 0.8 * np.exp(0.5j)
    g2 = 0.7 * np.exp(-2.0j)
    norm1 = (int(round(32768 / 0.8)), 0)
    norm2 = (int(round(32768 / 0.7 * np.cos(0.3))), int(round(32768 / 0.7 * np.sin(0.3))))
    if args.refine:
        run(args.out, np.random.default_rng(11), refine_plan(g1, g2, norm1, norm2), True)
        return
    if args.hold:
        run(args.out, np.random.default_rng(13), hold_plan(g1, g2, norm1, norm2), False)
        return
    if args.decimated:
        run(args.out, np.random.default_rng(17), decimated_plan(g1, g2, norm1, norm2), False)
        return
    plan = [
        # name, kind, length, delay, gain, norm, apply
        ('lag0', 'noise', 2048, 0.0, g1, norm1, 1),
        ('ofdm', 'ofdm', 2048, 37.3, g1, norm1, 0),
        ('low_edge', 'noise', 2048, -255.8, g1, norm1, 0),
        ('high_edge', 'noise', 2048, 255.7, g1, norm1, 0),
        ('over_high', 'noise', 2048, 257.0, g1, norm1, 0),
        ('over_low', 'noise', 2048, -257.0, g1, norm1, 0),
        ('tone', 'tone', 2048, 10.0, g1, norm1, 0),
        ('dead', 'dead', 2048, 0.0, g1, norm1, 0),
        ('rotated', 'noise', 2048, -100.45, g2, norm2, 0),
        # within one sample of the last delay, so the phase stays held
        ('held', 'noise', 2048, -100.1, g1, norm2, 0),
        ('applied', 'ofdm', 3072, 150.85, g2, norm2, 1),
        ('frac_plus', 'noise', 2048, 3.25, g2, norm2, 0),
        ('frac_minus', 'noise', 2048, -3.4, g2, norm2, 0),
        # peak and left neighbour almost equal, so the fraction is -32
        ('frac_half', 'noise', 2048, -20.497, g2, norm2, 0),
    ]
    if args.long:
        plan.append(('long', 'noise', 16384, 200.6, g2, norm2, 0))
    run(args.out, rng, plan, False)


def refine_plan(g1, g2, norm1, norm2):
    """Two 100 MHz carriers at 16/64 and a flat 400 MHz band at eight fractions."""
    plan = [('carriers', 'carriers', 16384, 23.25, g1, norm1, 1)]
    lags = [-211, -97, -40, -3, 5, 66, 140, 233]
    for index, lag in enumerate(lags):
        # halfway between two 1/64 steps, the hardest point for a 1/64 estimate
        delay = lag + index / 8 + 2.5 / 64
        plan.append((f'flat400_{index}', 'flat400', 16384, delay, g2 if index % 2 else g1,
                     norm2 if index % 2 else norm1, 1))
    return plan


def hold_plan(g1, g2, norm1, norm2):
    """Correlations on one unit with the delay hold at shifts 0, 4 and 15."""
    plan = [
        # name, kind, length, delay, gain, norm, apply, shift, event (1 stop in the
        # correlation, 2 stop and 3 apply in the cycle in which the checks end, 4 apply
        # early in the correlation, 5 apply after the delay hold is read and 6 after
        # the phase hold is read)
        ('s0_first', 'noise', 2048, 10.30, g1, norm1, 1, 0, 0),
        ('s0_follow', 'noise', 2048, 10.62, g1, norm1, 0, 0, 0),
        ('s4_first', 'noise', 2048, 10.62, g2, norm1, 1, 4, 0),
        ('s4_up', 'noise', 2048, 10.95, g1, norm1, 0, 4, 0),
        ('s4_down', 'noise', 2048, 10.30, g1, norm1, 0, 4, 0),
        ('s4_jump', 'noise', 2048, 14.40, g1, norm1, 0, 4, 0),
        ('s4_dead', 'dead', 2048, 14.40, g1, norm1, 0, 4, 0),
        ('s4_released', 'noise', 2048, 14.70, g2, norm1, 0, 4, 0),
        ('s4_small', 'noise', 2048, 14.90, g2, norm1, 0, 4, 0),
        ('s15_first', 'noise', 2048, 15.00, g1, norm2, 1, 15, 0),
        ('s15_up', 'noise', 2048, 15.60, g2, norm2, 0, 15, 0),
        ('s15_down', 'noise', 2048, 14.25, g2, norm2, 0, 15, 0),
        ('s15_stop', 'noise', 2048, 14.25, g2, norm2, 0, 15, 1),
        # a stop in the cycle in which the checks end, with the phase hold released
        ('s15_stop_acquire', 'noise', 2048, 14.40, g1, norm2, 0, 15, 2),
        ('s15_released', 'noise', 2048, 14.25, g2, norm2, 0, 15, 0),
        # a stop, then an apply, in the cycle in which the checks end
        ('s15_stop_end', 'noise', 2048, 14.40, g1, norm2, 0, 15, 2),
        ('s15_after_stop', 'noise', 2048, 14.40, g1, norm2, 0, 15, 0),
        ('s15_apply_end', 'noise', 2048, 14.60, g2, norm2, 0, 15, 3),
        ('s15_after_apply', 'noise', 2048, 14.60, g2, norm2, 0, 15, 0),
        # stream lags -257 and +256 need an applied delay past the last whole lag
        ('s0_low_limit', 'noise', 2048, -256.30, g1, norm1, 1, 0, 0),
        ('s4_low_first', 'noise', 2048, -255.80, g1, norm1, 1, 4, 0),
        ('s4_low_edge', 'noise', 2048, -256.30, g1, norm1, 0, 4, 0),
        ('s4_high_jump', 'noise', 2048, 255.80, g2, norm1, 0, 4, 0),
        ('s4_high_edge', 'noise', 2048, 256.30, g2, norm1, 0, 4, 0),
        ('s0_high_limit', 'noise', 2048, 256.40, g1, norm1, 1, 0, 0),
        # applies inside a correlation, each followed by one that acquires afresh
        ('s4_base', 'noise', 2048, 20.00, g1, norm1, 1, 4, 0),
        ('s4_apply_early', 'noise', 2048, 20.30, g2, norm1, 0, 4, 4),
        ('s4_after_early', 'noise', 2048, 20.55, g1, norm1, 0, 4, 0),
        ('s4_apply_middle', 'noise', 2048, 20.90, g2, norm1, 0, 4, 5),
        ('s4_after_middle', 'noise', 2048, 20.35, g1, norm1, 0, 4, 0),
        ('s4_held', 'noise', 2048, 20.75, g2, norm1, 0, 4, 0),
        ('s4_apply_late', 'noise', 2048, 21.00, g1, norm1, 0, 4, 6),
        ('s4_after_late', 'noise', 2048, 20.40, g2, norm1, 0, 4, 0),
        ('s4_held_again', 'noise', 2048, 20.80, g1, norm1, 0, 4, 0),
        ('s4_apply_end', 'noise', 2048, 20.10, g2, norm1, 0, 4, 3),
        ('s4_after_end', 'noise', 2048, 20.65, g1, norm1, 0, 4, 0),
    ]
    return plan


def decimated_plan(g1, g2, norm1, norm2):
    """Lags at the limits, fractions, n_0 values, a dead observation and both block bounds."""
    plan = []
    for r in (1, 2, 3):
        rate = 1 << r
        deepest = 1 - 4 * rate
        plan += [
            # name, kind, length, delay, gain, norm, apply, shift, event, r, n_0
            (f'r{r}_whole', 'noise', 2048, 12.0, g1, norm1, 1, 0, 0, r, 0),
            (f'r{r}_deep', 'noise', 2048, -37.3, g2, norm2, 0, 0, 0, r, deepest),
            (f'r{r}_ofdm', 'ofdm', 2048, 100.55, g1, norm1, 0, 0, 0, r, -1),
            (f'r{r}_low_edge', 'noise', 2048, -255.8, g1, norm1, 0, 0, 0, r, -2),
            (f'r{r}_high_edge', 'noise', 2048, 255.7, g2, norm2, 0, 0, 0, r, 1 - 2 * rate),
            (f'r{r}_over_high', 'noise', 2048, 257.0, g1, norm1, 0, 0, 0, r, -3),
            (f'r{r}_over_low', 'noise', 2048, -257.0, g1, norm1, 0, 0, 0, r, 0),
            (f'r{r}_dead', 'dead', 2048, 0.0, g1, norm1, 0, 0, 0, r, -1),
            (f'r{r}_short', 'noise', 1024, 5.6, g2, norm2, 0, 0, 0, r, -3),
            (f'r{r}_plus', 'noise', 2048, 3.25, g2, norm2, 0, 0, 0, r, -(rate - 1)),
            (f'r{r}_minus', 'noise', 2048, -3.4, g1, norm2, 0, 0, 0, r, -rate),
            (f'r{r}_held', 'noise', 2048, 10.62, g1, norm1, 1, 4, 0, r, -2),
            (f'r{r}_held_up', 'noise', 2048, 10.95, g2, norm1, 0, 4, 0, r, -5 % rate - rate),
        ]
    # the longest capture at the largest window, and full rate after decimation
    plan += [
        ('r1_long', 'noise', 16384, -200.6, g2, norm2, 1, 0, 0, 1, -7),
        ('r3_long', 'noise', 16384, 200.6, g2, norm2, 1, 0, 0, 3, -31),
        ('r0_after', 'noise', 2048, 37.3, g1, norm1, 1, 0, 0, 0, 0),
        ('r0_dead', 'dead', 2048, 0.0, g1, norm1, 0, 0, 0, 0, 0),
    ]
    return plan


def whole_delay(start, kind, length, gain, decimation, obs_first):
    """A capture near start whose refined delay is a whole sample, so m = 0.

    At R > 1 the reference interpolators then work at l_r = 0. The capture is
    taken with the holds released, so the applied delay is the refined one.
    """
    settings = align.AlignConfig(window=CFG['window'], quality=CFG['quality'],
                                 unique_ratio=CFG['unique_ratio'],
                                 min_curvature=CFG['min_curvature'], norm_re=0, norm_im=0,
                                 delay_shift=0)
    for trial in range(256):
        delay = start + trial / 256
        u, y, o = make_case(np.random.default_rng(100 + trial), kind, length, delay, gain,
                            decimation=decimation, obs_first=obs_first)
        corr = align.correlate(u, o, length, settings, decimation, obs_first)
        if corr.ok and corr.refined % align.FRAC_ONE == 0:
            return delay, u, y, o
    raise RuntimeError(f'no whole-sample delay found near {start}')


def run(out, rng, plan, accuracy):
    model = align.AlignUnit()
    lines = []
    # registers of the last pass that reached its checks, which a stopped pass keeps
    last = {'lag': 0, 'fraction': 0, 'quality': 0, 'curvature': 0, 'phase': 0, 'parabola': 0}
    for index, entry in enumerate(plan):
        name, kind, length, delay, gain, norm, apply = entry[:7]
        shift, stop = entry[7:9] if len(entry) > 7 else (0, 0)
        decimation, obs_first = entry[9:11] if len(entry) > 9 else (0, 0)
        if name.endswith('_whole'):
            delay, u, y, o = whole_delay(delay, kind, length, gain, decimation, obs_first)
        else:
            u, y, o = make_case(rng, kind, length, delay, gain, decimation=decimation,
                                obs_first=obs_first)
        cfg = dict(CFG, norm=norm, delay_shift=shift)
        if length == 16384:
            cfg['window'] = 4096
        if kind == 'carriers':
            # carriers 300 MHz apart put side lobes at 0.7 of the peak power
            cfg['unique_ratio'] = 20
        if apply:
            model.apply()
        if stop in (1, 2):
            model.stop()
            res = dict(last, fail=1, reason=align.ALIGN_STOPPED)
        else:
            apply_at = {3: 'late', 4: 'early', 5: 'middle', 6: 'late'}.get(stop)
            res = evaluate(model, u, o, length, cfg, apply_at, decimation, obs_first)
            last = {key: res[key] for key in last}
        base = os.path.join(out, f'case{index}')
        write_hex(base + '_u.hex', u)
        write_hex(base + '_y.hex', y)
        write_hex(base + '_o.hex', o)
        fields = [index, length, cfg['window'], cfg['quality'], cfg['unique_ratio'],
                  cfg['min_curvature'], norm[0], norm[1], apply, res['fail'], res['reason']]
        if not res['fail']:
            write_hex(base + '_z.hex', res['z_re'] + 1j * res['z_im'])
            if decimation:
                tuples = model.stream(u, y, o)
                write_hex(base + '_su.hex', tuples.u)
                write_hex(base + '_sy.hex', tuples.y)
                with open(base + '_ob.hex', 'w') as handle:
                    handle.write(''.join(f'{int(flag)}\n' for flag in tuples.observed))
            fields += [res['lag'], res['fraction'], res['quality'], res['curvature'],
                       res['phase'], res['factor'][0], res['factor'][1], res['block'],
                       res['err'], res['ref'], res['obs'], res['gain'][0], res['gain'][1],
                       res['parabola']]
            estimate = res['lag'] + res['fraction'] / 64
            parabola = res['lag'] + res['parabola'] / 64
            nmse = 10 * np.log10(res['err'] / res['ref'])
            print(f'{name:11s} delay {delay:8.3f} estimate {estimate:8.3f} '
                  f'error {64 * (estimate - delay):+6.2f}/64 parabola {64 * (parabola - delay):+6.2f}/64 '
                  f'steps {res["steps"]:2d} nmse {nmse:6.1f} dB '
                  f'gain {res["gain"]} q {res["quality"]} kappa {res["curvature"]}')
        else:
            # a failed or stopped pass keeps the applied factor N
            fields += [res['lag'], res['fraction'], res['quality'], res['curvature'],
                       res['phase'], model.norm[0], model.norm[1]] + [0] * 6 + [res['parabola']]
            print(f'{name:11s} delay {delay:8.3f} fails with reason {res["reason"]}')
        if not res['fail'] and (shift or res['jump'] or model.delay != 64 * res['lag'] + res['fraction']):
            print(f'{"":11s} applied delay {model.delay} refined {64 * res["lag"] + res["fraction"]} '
                  f'stream lag {res["tap_lag"]}{" jump" if res["jump"] else ""}')
        # true delay in 1/4096 sample, and whether the testbench holds the estimate to it
        fields += [int(round(4096 * delay)), int(accuracy)]
        # delay hold: shift and stop, then the applied delay and both holds afterwards
        fields += [shift, stop, model.delay, int(model.delay_hold), int(model.hold)]
        fields += [decimation, obs_first]
        lines.append(' '.join(str(int(v)) for v in fields))
    with open(os.path.join(out, 'cases.txt'), 'w') as handle:
        handle.write(f'{len(lines)}\n')
        handle.write('\n'.join(lines) + '\n')


def evaluate(model, u, o, length, cfg, apply_at, decimation=0, obs_first=0):
    """One pass of the model as the fields of a case line."""
    settings = align.AlignConfig(window=cfg['window'], quality=cfg['quality'],
                                 unique_ratio=cfg['unique_ratio'],
                                 min_curvature=cfg['min_curvature'], norm_re=cfg['norm'][0],
                                 norm_im=cfg['norm'][1], delay_shift=cfg['delay_shift'])
    result = model.evaluate(u, o, length, settings, apply_at=apply_at, decimation=decimation,
                            obs_first=obs_first)
    res = dict(align.register_figures(result), fail=int(result.fail), reason=result.reason)
    if result.fail:
        return res
    corr = result.correlation
    res.update(factor=(result.norm_re, result.norm_im), block=corr.block,
               err=result.err_energy, ref=result.ref_energy, obs=result.obs_energy,
               gain=(result.gain_re, result.gain_im), steps=corr.steps,
               z_re=result.z.real.astype(np.int64), z_im=result.z.imag.astype(np.int64),
               tap_lag=result.delay // align.FRAC_ONE, jump=result.jump)
    return res


if __name__ == '__main__':
    main()
