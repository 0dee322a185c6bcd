#!/usr/bin/env python3
# =============================================================================
# make_halfband_case.py : stimulus and expected output for the interpolator
# =============================================================================
"""Write hb_stim.txt (one group per line) and hb_exp.txt (the eight
interpolated samples of group k - 1 once group k is known, I and Q as 17-bit
hexadecimal, phase 0 first)."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "dv" / "model"))
from tdpd_model import cfr  # noqa: E402

LANES = 4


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
    samples = np.array([complex(i, q) for g in groups for i, q in g])
    z_re, z_im = cfr.interpolate(samples)
    with open(out / "hb_stim.txt", "w") as stim, open(out / "hb_exp.txt", "w") as exp:
        for g, group in enumerate(groups):
            word = 0
            for lane, (i, q) in enumerate(group):
                word |= ((i & 0xFFFF) | ((q & 0xFFFF) << 16)) << (32 * lane)
            stim.write(f"{word:032x}\n")
        # group g (stream offset LANES) needs group g + 1, so the last is not checked
        for g in range(len(groups) - 1):
            fields = []
            for position in range(2 * LANES * g, 2 * LANES * (g + 1)):
                re, im = int(z_re[position]), int(z_im[position])
                fields.append(f"{re & 0x1FFFF:05x} {im & 0x1FFFF:05x}")
            exp.write(" ".join(fields) + "\n")


if __name__ == "__main__":
    main()
