#!/usr/bin/env python3
# =============================================================================
# make_stage_case.py : CFR stage outputs across resets, from the model
# =============================================================================
"""Write stim.txt and exp.txt for the CFR stage testbench.

Line k of stim.txt holds the inputs sampled at rising edge k. Line k of
exp.txt holds the stage A, stage B and unit outputs that follow edge k, as
the transaction-level model gives them, with a flag word naming the ones to
compare.
"""

import argparse
import math
import random
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from tdpd_model import cfr  # noqa: E402

LANES = 4
PULSE_BASE = (0x1000, 0x2000)
THRESHOLD = (0x3000, 0x3800)
GENERATORS = (8, 5)
CLIP_LEVEL = 0x5000
TRAFFIC_RMS = 7000.0

# Stage outputs follow the input register edge of their beat by the latency of
# the sections up to their last register (Section "Pipeline and latency").
STAGE_OUT_DELAY = (1 + 32, 34 + 32)
UNIT_OUT_DELAY = 71

# Every beat in the pipeline is cleared by a reset, so a segment of the model
# starts this many lines before the reset ends with zero samples.
HISTORY = 96

CHECK_A = 1
CHECK_B = 2
CHECK_OUT = 4


# -----------------------------------------------------------------------------
# Stimulus lines
# -----------------------------------------------------------------------------
def line(**fields):
    base = dict(rst_n=1, valid=0, data=((0, 0),) * LANES, enable=(0, 0), drain_req=0,
                req=0, write=0, addr=0, wdata=0, wstrb=0)
    base.update(fields)
    return base


def tap_word(i, q):
    return (int(i) & 0xFFFF) | ((int(q) & 0xFFFF) << 16)


def pulse(width, rotate):
    """Windowed sinc at the interpolated rate, tap 128 at 0x7FFF."""
    window = np.kaiser(257, 6.0)
    taps = []
    for t in range(cfr.PULSE_TAPS):
        u = t - cfr.PULSE_CENTRE
        core = 1.0 if u == 0 else math.sin(math.pi * width * u) / (math.pi * width * u)
        value = core * window[t] * 32767.0
        taps.append(tap_word(round(value * math.cos(rotate * u)),
                             round(value * math.sin(rotate * u))))
    return tuple(taps)


def random_group(rng, rms):
    values = np.clip(np.round(rng.normal(0.0, rms, size=(LANES, 2))), -32768, 32767)
    return tuple((int(i), int(q)) for i, q in values)


def pack(group):
    word = 0
    for lane, (i, q) in enumerate(group):
        word |= ((i & 0xFFFF) | ((q & 0xFFFF) << 16)) << (32 * lane)
    return word


def pack_parts(re, im):
    return pack(tuple((int(i), int(q)) for i, q in zip(re, im)))


# -----------------------------------------------------------------------------
# Scenario
# -----------------------------------------------------------------------------
def scenario(seed):
    """Traffic with pulses playing, cut by resets of one to three cycles.

    A reset clears the pulse tables, so after some resets the tables are
    written again with both stages disabled, and after others the stages run
    on at once with zero tables.
    """
    rng = np.random.default_rng(seed)
    pyrng = random.Random(seed)
    tables = (pulse(0.40, 0.0), pulse(0.30, 0.2))
    lines = []

    def reset(cycles):
        lines.extend(line(rst_n=0) for _ in range(cycles))
        lines.append(line())

    def write_tables():
        for stage, taps in enumerate(tables):
            for t, word in enumerate(taps):
                if word == 0:
                    continue
                lines.append(line(req=1, write=1, addr=PULSE_BASE[stage] + 4 * t, wdata=word,
                                  wstrb=0xF))
                lines.append(line())

    def traffic(beats, enable):
        for _ in range(beats):
            valid = int(pyrng.random() < 0.9)
            data = random_group(rng, TRAFFIC_RMS) if valid else ((0, 0),) * LANES
            lines.append(line(valid=valid, data=data, enable=enable))

    reset(3)
    for cycles, rewrite in ((1, True), (1, False), (2, True), (3, False), (1, True)):
        if rewrite:
            write_tables()
        traffic(160 + pyrng.randrange(40), (1, 1))
        reset(cycles)
    traffic(150, (1, 1))
    traffic(80, (0, 0))
    return lines


# -----------------------------------------------------------------------------
# Expected outputs
# -----------------------------------------------------------------------------
def tables_after(lines, end):
    """Pulse tables as written since the last reset before line `end`."""
    written = [[0] * cfr.PULSE_TAPS for _ in range(2)]
    for entry in lines[:end]:
        if entry["rst_n"] == 0:
            written = [[0] * cfr.PULSE_TAPS for _ in range(2)]
        elif entry["req"] and entry["write"]:
            stage = 0 if entry["addr"] < PULSE_BASE[1] else 1
            written[stage][(entry["addr"] - PULSE_BASE[stage]) >> 2] = entry["wdata"]
    return tuple(tuple(table) for table in written)


def expected(lines):
    count = len(lines)
    flags = [0] * count
    out_a = [0] * count
    out_b = [0] * count
    out_valid = [0] * count
    out_data = [0] * count
    resets = [k for k in range(count) if lines[k]["rst_n"] == 0]
    ends = [k for k in resets if k + 1 < count and lines[k + 1]["rst_n"] == 1]
    played = 0

    for index, last_reset in enumerate(ends):
        stop = next((k for k in resets if k > last_reset), count)
        start = last_reset - HISTORY
        span = np.arange(start, stop)
        accept = np.array([k > last_reset + 1 and lines[k]["valid"] == 1 for k in span])
        re = np.zeros((span.size, LANES), np.int64)
        im = np.zeros((span.size, LANES), np.int64)
        for row, k in enumerate(span):
            if accept[row]:
                re[row] = [s[0] for s in lines[k]["data"]]
                im[row] = [s[1] for s in lines[k]["data"]]

        # One configuration per change of the stage enables, applied at the
        # edge before the first line that carries it.
        table = tables_after(lines, stop)
        configs = []
        applies = []
        previous = None
        for row, k in enumerate(span):
            enable = lines[k]["enable"] if k >= 0 and lines[k]["rst_n"] else (0, 0)
            if enable != previous:
                configs.append(cfr.CfrConfig(stage_enable=tuple(bool(e) for e in enable),
                                             stage_threshold=THRESHOLD,
                                             clip_enable=True, clip_level=CLIP_LEVEL,
                                             stage_generators=GENERATORS, pulse=table))
                if previous is not None:
                    applies.append(row - 1)
                previous = enable
        schedule = cfr.Schedule(configs=configs, drain=list(applies), apply=list(applies))
        result = cfr.cfr_front((re + 1j * im).reshape(-1), accept, schedule)
        played += sum(1 for a in result.allocations if a.edge > HISTORY)

        stages = result.stages
        for edge in range(last_reset + 1, stop):
            for stage, (delay, flag, store) in enumerate(
                    ((STAGE_OUT_DELAY[0], CHECK_A, out_a), (STAGE_OUT_DELAY[1], CHECK_B, out_b))):
                row = edge - delay - start
                samples = slice(LANES * row, LANES * row + LANES)
                store[edge] = pack_parts(stages[stage].y_re[samples], stages[stage].y_im[samples])
                flags[edge] |= flag
            row = edge - UNIT_OUT_DELAY - start
            out_valid[edge] = int(accept[row])
            u = result.u[LANES * row:LANES * row + LANES]
            out_data[edge] = pack_parts(np.real(u).astype(np.int64), np.imag(u).astype(np.int64))
            flags[edge] |= CHECK_OUT
    return flags, out_a, out_b, out_valid, out_data, played


def write_case(out, lines, flags, out_a, out_b, out_valid, out_data):
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "stim.txt", "w") as stim, open(out / "exp.txt", "w") as exp:
        for k, entry in enumerate(lines):
            enable = entry["enable"]
            stim.write(f"{entry['rst_n']:x} {entry['valid']:x} {pack(entry['data']):032x} "
                       f"{enable[0]:x} {THRESHOLD[0]:04x} {GENERATORS[0]:x} "
                       f"{enable[1]:x} {THRESHOLD[1]:04x} {GENERATORS[1]:x} "
                       f"1 {CLIP_LEVEL:04x} {entry['drain_req']:x} "
                       f"{entry['req']:x} {entry['write']:x} {entry['addr']:04x} "
                       f"{entry['wdata']:08x} {entry['wstrb']:x}\n")
            exp.write(f"{flags[k]:x} {out_a[k]:032x} {out_b[k]:032x} "
                      f"{out_valid[k]:x} {out_data[k]:032x}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    lines = scenario(args.seed)
    flags, out_a, out_b, out_valid, out_data, played = expected(lines)

    # the scenario is only worth running when pulses play into the resets
    if played == 0:
        sys.exit("no pulse was allocated")
    if not any(out_a[k] for k in range(len(lines)) if lines[k]["valid"] == 0):
        sys.exit("no stage output of a beat that is not valid carries a pulse")
    write_case(args.out, lines, flags, out_a, out_b, out_valid, out_data)
    print(f"{len(lines)} lines, {played} pulses")


if __name__ == "__main__":
    main()
