#!/usr/bin/env python3
# =============================================================================
# gen_refine_vectors.py : delay refinement vectors from the model
# =============================================================================
"""Writes random neighbour sets for the refinement and its expected results."""

import argparse
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, 'dv', 'model'))
from tdpd_model import align  # noqa: E402

NEIGHBOURS = 11
CORR_LIMIT = (1 << 23) - 1


def peak_shape(rng):
    """A sampled main lobe of random width, centre, height and phase."""
    lags = np.arange(NEIGHBOURS) - 5
    centre = rng.uniform(-0.6, 0.6)
    width = rng.uniform(0.5, 6.0)
    height = rng.uniform(1e3, 9e6)
    lobe = height * np.sinc((lags - centre) / width) * np.exp(2j * np.pi * rng.random())
    lobe += rng.normal(scale=rng.uniform(0, 0.05) * height, size=NEIGHBOURS) * (1 + 1j)
    return lobe, centre


def neighbour_set(rng, kind):
    centre = rng.uniform(-0.5, 0.5)
    if kind == 'lobe':
        values, centre = peak_shape(rng)
    elif kind == 'random':
        scale = 10 ** rng.uniform(1, 6.9)
        values = scale * (rng.normal(size=NEIGHBOURS) + 1j * rng.normal(size=NEIGHBOURS))
    elif kind == 'full':
        # components near full scale, so the interpolated sum saturates
        values = CORR_LIMIT * np.exp(2j * np.pi * rng.random() * np.ones(NEIGHBOURS))
        values *= rng.uniform(0.8, 1.0, size=NEIGHBOURS)
    elif kind == 'flat':
        values = np.full(NEIGHBOURS, rng.integers(-1000, 1000) + 1j * rng.integers(-1000, 1000))
    else:
        values = np.zeros(NEIGHBOURS, dtype=complex)
    re = np.clip(np.round(values.real), -CORR_LIMIT - 1, CORR_LIMIT).astype(int)
    im = np.clip(np.round(values.imag), -CORR_LIMIT - 1, CORR_LIMIT).astype(int)
    return [(int(a), int(b)) for a, b in zip(re, im)], centre


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', required=True)
    parser.add_argument('--count', type=int, default=1500)
    parser.add_argument('--seed', type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    kinds = ['lobe'] * 6 + ['random'] * 3 + ['full', 'flat', 'zero']
    lines = []
    limits = 0
    for _ in range(args.count):
        kind = kinds[rng.integers(0, len(kinds))]
        values, centre = neighbour_set(rng, kind)
        # mostly near the centre of the lobe, as the parabola would start
        start = int(np.clip(np.round(64 * centre + rng.normal(scale=8)), -32, 32))
        hold = int(rng.random() < 0.05)

        lobe = align.neighbour_correlation(values, start)
        if hold:
            delay, steps = start, 0
        else:
            delay, steps = align.refine_steps(lobe)
        limits += steps == 16 and abs(delay - start) == 16
        taps = align.farrow_taps(delay % 64)
        corr = align.interpolated_corr(lobe, delay)
        other = int(rng.integers(0, 64))
        fields = [hold, start] + [v for pair in values for v in pair] + [delay] + taps + list(corr)
        fields += [other] + align.farrow_taps(other)
        lines.append(' '.join(str(v) for v in fields))
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, 'w') as handle:
        handle.write(f'{len(lines)}\n' + '\n'.join(lines) + '\n')
    print(f'{len(lines)} sets, {limits} end at the step limit')


if __name__ == '__main__':
    main()
