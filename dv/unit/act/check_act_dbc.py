#!/usr/bin/env python3
# =============================================================================
# check_act_dbc.py : actuator output error against the float GMP
# =============================================================================
"""Read the output groups that the testbench dumped for a case of
gen_act_dbc.py and measure their error against the float GMP with the same
coefficients. Exits 1 when the error is above the limit or the dump does not
hold one output group per input group."""

import argparse
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from tdpd_model import actuator, measure  # noqa: E402

LIMIT_DBC = -70.0


def read_dump(path):
    samples = []
    for line in path.read_text().split():
        word = int(line, 16)
        for lane in range(4):
            re = (word >> (32 * lane)) & 0xFFFF
            im = (word >> (32 * lane + 16)) & 0xFFFF
            samples.append(complex(re - ((re & 0x8000) << 1), im - ((im & 0x8000) << 1)))
    return np.array(samples)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", type=pathlib.Path)
    parser.add_argument("dump", type=pathlib.Path)
    parser.add_argument("--limit", type=float, default=LIMIT_DBC)
    args = parser.parse_args()

    data = np.load(args.case / "dbc.npz")
    x = data["x"][:, 0] + 1j * data["x"][:, 1]
    cfg = actuator.ActConfig(*(int(v) for v in data["structure"]))
    seen = read_dump(args.dump)
    if seen.size != x.size:
        print("FAIL: %d output samples for %d input samples" % (seen.size, x.size))
        return 1

    reference = actuator.gmp_float(x / 32768, data["coef"], cfg)
    error = measure.error_dbc(seen / 32768, reference)
    peak = np.max(np.abs(reference))
    verdict = "PASS" if error <= args.limit else "FAIL"
    print("%s: actuator error %.2f dBc against the float GMP (limit %.1f dBc), %s, "
          "float output peak %.3f of full scale" % (verdict, error, args.limit, cfg, peak))
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
