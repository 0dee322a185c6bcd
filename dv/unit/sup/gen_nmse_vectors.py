#!/usr/bin/env python3
# =============================================================================
# gen_nmse_vectors.py : NMSE unit test vectors from the reference model
# =============================================================================
"""Write err, ref and the expected NMSE word, one vector a line."""

import argparse
import math
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "dv" / "model"))
from tdpd_model import supervisor  # noqa: E402

SUM_MAX = (1 << supervisor.SUM_BITS) - 1


def energies_for(db, ref):
    """err such that 10 log10(err / ref) is close to db."""
    return max(1, round(ref * 10 ** (db / 10)))


def vectors(count, seed):
    rng = random.Random(seed)
    fixed = [
        (0, 0), (0, 1), (1, 0), (1, 1), (1, SUM_MAX), (SUM_MAX, 1),
        (SUM_MAX, SUM_MAX), (1 << 47, 1 << 20), (3, 2), (255, 256),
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
            err = min(SUM_MAX, energies_for(rng.uniform(-60, 10), ref))
        yield err, ref


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--count", type=int, default=4000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    worst = 0.0
    lines = []
    for err, ref in vectors(args.count, args.seed):
        n = supervisor.nmse_word(err, ref)
        lines.append(f"{err:012x} {ref:012x} {n & 0xFFFF:04x}")
        if err and ref and supervisor.NMSE_MIN < n < supervisor.NMSE_MAX:
            worst = max(worst, abs(n / 256 - 10 * math.log10(err / ref)))
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text("\n".join(lines) + "\n")
    print(f"{len(lines)} vectors, worst error against float {worst:.5f} dB")


if __name__ == "__main__":
    main()
