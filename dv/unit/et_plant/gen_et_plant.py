#!/usr/bin/env python3
# =============================================================================
# gen_et_plant.py : supply modulator and tracked PA vectors
# =============================================================================
"""Write one sample a line: tvalid, code, PA input and the expected PA output."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "dv" / "model"))
from tdpd_model import etplant, plant  # noqa: E402


def stimulus(count, seed):
    """Codes that hold, jump and ramp, with stretches of tvalid low, and PA input to full scale."""
    rng = np.random.default_rng(seed)
    codes = np.zeros(count, np.int64)
    valid = np.ones(count, bool)
    position = 0
    while position < count:
        length = int(rng.integers(8, 400))
        kind = int(rng.integers(0, 4))
        if kind == 0:
            codes[position:position + length] = rng.integers(0, etplant.CODE_MAX + 1)
        elif kind == 1:
            jumps = rng.integers(0, etplant.CODE_MAX + 1, length)
            codes[position:position + length] = jumps[:count - position]
        elif kind == 2:
            ramp = np.linspace(rng.integers(0, 65536), rng.integers(0, 65536), length)
            codes[position:position + length] = np.round(ramp).astype(np.int64)[:count - position]
        else:
            valid[position:position + min(length, 40)] = False
            codes[position:position + length] = rng.integers(0, etplant.CODE_MAX + 1)
        position += length
    magnitude = np.minimum(np.abs(rng.standard_normal(count) * 0.3), 1.0)
    y = magnitude * np.exp(2j * np.pi * rng.random(count))
    y = np.round(y * 32768) / 32768
    return valid, codes, y


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--count", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    design = etplant.Design()
    valid, codes, y = stimulus(args.count, args.seed)
    supply = etplant.Modulator(design.modulator).run(codes, valid)
    pa = plant.SupplyWienerHammersteinPa(design.pa)
    out = pa.run(y, supply) / pa.gain

    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    with open(args.out, "w") as handle:
        handle.write("%r %r %r %r %r %r\n" % (design.modulator.vmin, design.modulator.vmax,
                                            design.modulator.bandwidth, design.modulator.delay,
                                            design.pa.nominal, design.pa.phase_deg))
        for n in range(args.count):
            handle.write("%d %d %.17e %.17e %.17e %.17e\n"
                         % (valid[n], codes[n], y[n].real, y[n].imag, out[n].real, out[n].imag))
    print("%d samples, %d with tvalid low" % (args.count, np.count_nonzero(~valid)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
