#!/usr/bin/env python3
# =============================================================================
# make_cfr_case.py : stimulus and expected output for the CFR unit
# =============================================================================
"""Write stim.txt and exp.txt for the CFR unit testbench.

Line k of stim.txt holds the inputs sampled at rising edge k, and line k of
exp.txt the outputs that follow that edge.
"""

import argparse
import random
from pathlib import Path

import numpy as np

from cfr_model import LANES, ZERO_GROUP, CfrModel, Inputs

UNMAPPED = (0x000C, 0x0010, 0x0FFC, 0x1000, 0x13FC, 0x2000, 0x23FC, 0x8000, 0xFFFC)
COUNTERS = (0x0000, 0x0004, 0x0008)


def pack(group):
    word = 0
    for lane, (i, q) in enumerate(group):
        word |= ((i & 0xFFFF) | ((q & 0xFFFF) << 16)) << (32 * lane)
    return word


def random_group(rng, rms):
    values = np.clip(np.round(rng.normal(0.0, rms, size=(LANES, 2))), -32768, 32767)
    return tuple((int(i), int(q)) for i, q in values)


def corner_groups(level):
    edge = min(level, 32767)
    return [
        ((-32768, -32768), (32767, 32767), (-32768, 0), (0, -32768)),
        ((32767, 0), (0, 32767), (-32767, -1), (1, 1)),
        ((edge, 0), (0, -edge), (edge, 1), (-edge, -1)),
        ((23170, 23170), (-23170, 23171), (1, 0), (0, 0)),
        ((0, 0), (0, 0), (0, 0), (0, 0)),
        ((32767, -32768), (-1, -1), (3, -4), (min(edge + 1, 32767), 0)),
    ]


def random_settings(rng):
    thresholds = [0, 1, 0x2000, 0x4000, 0x5A82, 0x7FFF, 0xFFFF]
    levels = [0, 1, 100, 0x3000, 0x4000, 0x5A82, 0x7FFE, 0x7FFF, 0x8000, 0xFFFF]
    pick = lambda options: int(rng.choice(options)) if rng.random() < 0.4 else \
        int(rng.integers(0, 1 << 16))
    return dict(stage_enable=(int(rng.random() < 0.7), int(rng.random() < 0.7)),
                stage_threshold=(pick(thresholds) & 0xFFFF, pick(thresholds) & 0xFFFF),
                clip_enable=int(rng.random() < 0.75),
                clip_level=pick(levels) & 0xFFFF)


def build(seed, cycles):
    rng = np.random.default_rng(seed)
    pyrng = random.Random(seed)
    settings = random_settings(rng)
    lines = []
    reset_left = 4
    next_request = 12
    corner = []
    for k in range(cycles):
        if k in (cycles // 3, 2 * cycles // 3):
            reset_left = pyrng.randint(1, 3)
        rst_n = 0 if reset_left > 0 else 1
        reset_left -= 1
        if rng.random() < 0.004:
            settings = random_settings(rng)
        if not corner and rng.random() < 0.02:
            corner = corner_groups(settings["clip_level"])
        if corner:
            valid, data = 1, corner.pop(0)
        else:
            valid = int(rng.random() < 0.85)
            rms = float(rng.choice([300.0, 6000.0, 12000.0, 20000.0]))
            data = random_group(rng, rms) if valid else ZERO_GROUP
            if not valid and rng.random() < 0.5:
                data = random_group(rng, 12000.0)
        req = write = addr = 0
        first_after_reset = k > 0 and lines[-1].rst_n == 0 and rst_n == 1
        if k >= next_request or first_after_reset:
            req = 1
            roll = rng.random()
            if roll < 0.6:
                addr = int(rng.choice(COUNTERS))
            elif roll < 0.8:
                addr, write = int(rng.choice(COUNTERS)), 1
            else:
                addr, write = int(rng.choice(UNMAPPED)), int(rng.random() < 0.5)
            next_request = k + int(rng.integers(2, 40))
        lines.append(Inputs(rst_n=rst_n, valid=valid, data=data, req=req, write=write,
                            addr=addr, **settings))
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int, default=8000)
    args = parser.parse_args()
    out = Path(args.outdir)
    out.mkdir(parents=True, exist_ok=True)
    model = CfrModel()
    with open(out / "stim.txt", "w") as stim, open(out / "exp.txt", "w") as exp:
        for x in build(args.seed, args.cycles):
            y = model.edge(x)
            stim.write(f"{x.rst_n:x} {x.valid:x} {pack(x.data):032x} "
                       f"{x.stage_enable[0]:x} {x.stage_threshold[0]:04x} "
                       f"{x.stage_enable[1]:x} {x.stage_threshold[1]:04x} "
                       f"{x.clip_enable:x} {x.clip_level:04x} "
                       f"{x.req:x} {x.write:x} {x.addr:04x}\n")
            exp.write(f"{y.tx_ready:x} {y.out_valid:x} {pack(y.out_data):032x} "
                      f"{y.ack:x} {y.err:x} {y.rdata:08x} {y.events:02x}\n")


if __name__ == "__main__":
    main()
