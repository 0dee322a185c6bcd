#!/usr/bin/env python3
# =============================================================================
# sup_model.py : supervisor NMSE arithmetic model and test vectors
# =============================================================================
"""Bit-exact model of the supervisor NMSE in dB with 8 fraction bits.

Written from the Supervisor section of the specification. Run as a script to
write a vector file for the NMSE unit testbench.
"""

import argparse
import math
import random
from pathlib import Path

NMSE_MAX = 0x7FFF
NMSE_MIN = -0x8000
DB_PER_OCTAVE = 197283


def table(i: int) -> int:
    return math.floor(65536 * math.log2(1 + i / 256) + 0.5)


def log2_fixed(e: int) -> int:
    """log2 of a positive 48-bit sum with 16 fraction bits."""
    p = e.bit_length() - 1
    m = (e << (47 - p)) & ((1 << 48) - 1)
    i = (m >> 39) & 0xFF
    f = (m >> 31) & 0xFF
    t0 = table(i)
    slope = table(i + 1) - t0
    return (p << 16) + t0 + ((f * slope) >> 8)


def nmse(err: int, ref: int) -> int:
    if ref == 0:
        return NMSE_MAX
    if err == 0:
        return NMSE_MIN
    d = log2_fixed(err) - log2_fixed(ref)
    db = (d * DB_PER_OCTAVE + (1 << 23)) >> 24
    return max(NMSE_MIN, min(NMSE_MAX, db))


def energies_for(db: float, ref: int) -> int:
    """err such that 10 log10(err / ref) is close to db."""
    return max(1, round(ref * 10 ** (db / 10)))


def vectors(count: int, seed: int):
    rng = random.Random(seed)
    fixed = [
        (0, 0), (0, 1), (1, 0), (1, 1), (1, (1 << 48) - 1), ((1 << 48) - 1, 1),
        ((1 << 48) - 1, (1 << 48) - 1), (1 << 47, 1 << 20), (3, 2), (255, 256),
    ]
    for err, ref in fixed:
        yield err, ref
    for _ in range(count):
        kind = rng.randrange(3)
        if kind == 0:
            err = rng.randrange(1 << rng.randrange(1, 49))
            ref = rng.randrange(1 << rng.randrange(1, 49))
        else:
            ref = rng.randrange(1 << 30, 1 << 46)
            err = min((1 << 48) - 1, energies_for(rng.uniform(-60, 10), ref))
        yield err, ref


def main() -> None:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--count", type=int, default=4000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    worst = 0.0
    lines = []
    for err, ref in vectors(args.count, args.seed):
        n = nmse(err, ref)
        lines.append(f"{err:012x} {ref:012x} {n & 0xFFFF:04x}")
        if err and ref and NMSE_MIN < n < NMSE_MAX:
            worst = max(worst, abs(n / 256 - 10 * math.log10(err / ref)))
    args.out.write_text("\n".join(lines) + "\n")
    print(f"{len(lines)} vectors, worst error against float {worst:.5f} dB")


if __name__ == "__main__":
    main()
