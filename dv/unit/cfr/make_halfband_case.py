#!/usr/bin/env python3
# =============================================================================
# make_halfband_case.py : stimulus and expected output for the interpolator
# =============================================================================
"""Write hb_stim.txt (one group per line) and hb_exp.txt (the eight
interpolated samples of group k - 1 once group k is known, I and Q as 17-bit
hexadecimal, phase 0 first)."""

import argparse
from pathlib import Path

import numpy as np

from cfr_model import LANES, halfband_odd


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--groups", type=int, default=4000)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    groups = []
    for g in range(args.groups):
        kind = rng.integers(0, 4)
        if kind == 0:
            values = rng.integers(-32768, 32768, size=(LANES, 2))
        elif kind == 1:
            values = rng.choice([-32768, 32767, -32767, 0, 1, -1], size=(LANES, 2))
        else:
            values = np.clip(np.round(rng.normal(0, 15000, size=(LANES, 2))), -32768, 32767)
        groups.append([(int(i), int(q)) for i, q in values])

    out = Path(args.outdir)
    out.mkdir(parents=True, exist_ok=True)
    stream = [(0, 0)] * LANES + [s for g in groups for s in g]
    with open(out / "hb_stim.txt", "w") as stim, open(out / "hb_exp.txt", "w") as exp:
        for g, group in enumerate(groups):
            word = 0
            for lane, (i, q) in enumerate(group):
                word |= ((i & 0xFFFF) | ((q & 0xFFFF) << 16)) << (32 * lane)
            stim.write(f"{word:032x}\n")
        # group g (stream offset LANES) needs group g + 1, so the last is not checked
        for g in range(len(groups) - 1):
            fields = []
            for lane in range(LANES):
                n = LANES * (g + 1) + lane
                even = stream[n]
                odd = tuple(halfband_odd([stream[m][c] for m in range(n - 3, n + 5)])
                            for c in range(2))
                for z in (even, odd):
                    fields.append(f"{z[0] & 0x1FFFF:05x} {z[1] & 0x1FFFF:05x}")
            exp.write(" ".join(fields) + "\n")


if __name__ == "__main__":
    main()
