#!/usr/bin/env python3
# =============================================================================
# gen_act_dbc.py : actuator error cases against the float GMP
# =============================================================================
"""Write one actuator case with a fixed set and structure and an OFDM
stream, in the format of gen_act_case.py, and dbc.npz with what the error
check needs (input samples, set and structure).

twin_m3, twin_m7  sets that the float twin learned on the Wiener-Hammerstein
                  PA at order 13 and memory 3 or 7, at the loop's drive and
                  clip level
high_order        orders 10 to 13 at the largest magnitudes the 18-bit format
                  holds on taps 0 to 3, with input peaks at full scale
"""

import argparse
import pathlib
import sys

import numpy as np

import gen_act_case as cases

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from tdpd_model import actuator, cfr, stimulus  # noqa: E402

SETS = ROOT / "dv" / "tests" / "cases" / "act_sets"

# drive and clip level of the closed loop that learned the twin sets
LOOP_RMS_DBFS = -12.0
LOOP_CLIP = 23198

# the high-order case drives OFDM peaks to full scale, clipped to |x| <= 1
# as the CFR clip leaves them
FULL_RMS_DBFS = -9.0

# binomial weights of r^9 (1 - r)^3 on orders 10 to 13 (k = 9 to 12)
HIGH_ORDERS = (9, 10, 11, 12)
HIGH_WEIGHTS = (1, -3, 3, -1)
HIGH_TAPS = 4
HIGH_LINEAR = 24576

CASES = ("twin_m3", "twin_m7", "high_order")


def read_set(path):
    coef = np.zeros((actuator.SLOTS, 2), dtype=np.int64)
    for line in path.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        slot, re, im = (int(v) for v in line.split())
        coef[slot] = (re, im)
    return coef


def high_order_set():
    """a_00 = 0.75 plus A r^9 (1 - r)^3 on each of taps 0 to 3.

    A is the largest value for which every slot of the polynomial stays in
    the 18-bit range, so the slots of orders 11 and 12 (k = 10, 11) sit at
    full scale. The polynomial peaks near 0.05 at r = 0.75, so the output
    stays in range at full-scale input. Taps 1 to 3 carry a rotated copy.
    """
    top = (1 << 17) - 1
    unit = [2.0 ** (actuator.order_shift(k) - 15) for k in range(actuator.MAX_ORDER)]
    scale = min(top * unit[k] / abs(w) for k, w in zip(HIGH_ORDERS, HIGH_WEIGHTS))
    coef = np.zeros((actuator.SLOTS, 2), dtype=np.int64)
    coef[actuator.main_slot(0, 0)] = (HIGH_LINEAR, 0)
    for q in range(HIGH_TAPS):
        rotation = np.exp(1j * np.pi * q / 4)
        for k, w in zip(HIGH_ORDERS, HIGH_WEIGHTS):
            value = w * scale / unit[k] * rotation
            coef[actuator.main_slot(k, q)] = (int(np.clip(round(value.real), -top - 1, top)),
                                           int(np.clip(round(value.imag), -top - 1, top)))
    return coef


def build(case, seed, lines):
    rng = np.random.default_rng(seed)
    if case == "high_order":
        coef = high_order_set()
        cfg = {"order": 13, "memory": HIGH_TAPS - 1, "lag": 0, "lead": 0, "cross_order": 1}
        flat, _ = cfr.hard_clip(stimulus.ofdm_lines(rng, lines, FULL_RMS_DBFS).ravel(),
                                cfr.LEVEL_MAX)
    else:
        memory = 3 if case == "twin_m3" else 7
        coef = read_set(SETS / ("wh_order13_memory%d.txt" % memory))
        cfg = {"order": 13, "memory": memory, "lag": 0, "lead": 0, "cross_order": 1}
        flat, _ = cfr.hard_clip(stimulus.ofdm_lines(rng, lines, LOOP_RMS_DBFS).ravel(), LOOP_CLIP)

    cfg = dict(cfg, gain_floor=actuator.UNITY_GAIN, gain_step=0)
    tail = 40
    cycles = lines + tail
    stim = actuator.UnitStimulus(cycles)
    stim.valid[:lines] = True
    stim.data[:lines, :, 0] = np.real(flat).astype(np.int64).reshape(lines, actuator.LANES)
    stim.data[:lines, :, 1] = np.imag(flat).astype(np.int64).reshape(lines, actuator.LANES)
    stim.bank[:] = 1
    stim.tag[:] = 1
    stim.cfg = [cfg] * cycles
    rst_n = np.ones(cycles, dtype=bool)
    return stim, rst_n, [cases.identity_set(), coef], cfg


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", choices=CASES)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lines", type=int, default=4096)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    args = parser.parse_args()
    stim, rst_n, sets, cfg = build(args.case, args.seed, args.lines)
    exp, saturated, _ = cases.expect(stim, rst_n, sets, {})
    cases.write(args.out, stim, rst_n, sets, {}, exp)
    x = stim.data[stim.valid].reshape(-1, 2)
    np.savez(args.out / "dbc.npz", x=x, coef=sets[1],
             structure=np.array([cfg[name] for name in cases.STRUCTURE]))
    print(f"{args.case}: {stim.valid.size} cycles, {int(stim.valid.sum())} valid groups, "
          f"{saturated} saturated samples")


if __name__ == "__main__":
    main()
