#!/usr/bin/env python3
# =============================================================================
# make_cfr_case.py : stimulus and expected output for the CFR unit
# =============================================================================
"""Write stim.txt and exp.txt for the CFR unit testbench.

Line k of stim.txt holds the inputs sampled at rising edge k, and line k of
exp.txt the outputs that follow that edge. Each scenario also checks that the
model saw the condition that the scenario is written for.
"""

import argparse
import math
import random
import sys
from dataclasses import replace
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "dv" / "model"))
from tdpd_model.cfrunit import (GENERATORS, LANES, PULSE_BASE, PULSE_TAPS, ZERO_GROUP,  # noqa: E402
                                CfrModel, Inputs)

UNMAPPED = (0x0024, 0x0028, 0x0FFC, 0x1400, 0x1FFC, 0x2400, 0x3000, 0x8000, 0xFFFC)
COUNTERS = tuple(range(0x0000, 0x0024, 4))
DRAIN_LIMIT = 32


def pack(group):
    word = 0
    for lane, (i, q) in enumerate(group):
        word |= ((i & 0xFFFF) | ((q & 0xFFFF) << 16)) << (32 * lane)
    return word


def tap_word(i, q):
    return (int(i) & 0xFFFF) | ((int(q) & 0xFFFF) << 16)


def band_pulse(width, rotate=0.0):
    """Kaiser-windowed sinc at the interpolated rate, tap 128 at 0x7FFF."""
    window = np.kaiser(257, 6.0)
    taps = []
    for t in range(PULSE_TAPS):
        u = t - 128
        core = 1.0 if u == 0 else math.sin(math.pi * width * u) / (math.pi * width * u)
        value = core * window[t] * 32767.0
        taps.append(tap_word(round(value * math.cos(rotate * u)),
                             round(value * math.sin(rotate * u))))
    return taps


def random_pulse(rng):
    values = rng.integers(-32768, 32768, size=(PULSE_TAPS, 2))
    values[0] = (-32768, -32768)
    values[1] = (32767, -32768)
    return [tap_word(i, q) for i, q in values]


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


class Case:
    """Runs the model edge by edge and keeps the lines of both files."""

    def __init__(self):
        self.model = CfrModel()
        self.lines = []
        self.last = None

    def step(self, x):
        y = self.model.edge(x)
        self.lines.append((x, y))
        self.last = y
        return y

    def write(self, out):
        with open(out / "stim.txt", "w") as stim, open(out / "exp.txt", "w") as exp:
            for x, y in self.lines:
                stim.write(f"{x.rst_n:x} {x.valid:x} {pack(x.data):032x} "
                           f"{x.stage_enable[0]:x} {x.stage_threshold[0]:04x} "
                           f"{x.stage_generators[0]:x} "
                           f"{x.stage_enable[1]:x} {x.stage_threshold[1]:04x} "
                           f"{x.stage_generators[1]:x} "
                           f"{x.clip_enable:x} {x.clip_level:04x} {x.drain_req:x} "
                           f"{x.req:x} {x.write:x} {x.addr:04x} {x.wdata:08x} {x.wstrb:x}\n")
                exp.write(f"{y.tx_ready:x} {y.out_valid:x} {pack(y.out_data):032x} "
                          f"{y.ack:x} {y.err:x} {y.rdata:08x} {y.events:02x} "
                          f"{y.drained:x}\n")


def idle(settings, **extra):
    return replace(settings, valid=0, data=ZERO_GROUP, req=0, write=0, addr=0, wdata=0,
                   wstrb=0, **extra)


def reset(case, settings, cycles):
    for _ in range(cycles):
        case.step(idle(settings, rst_n=0))


def fill_tables(case, settings, pulses, gap=3):
    """Writes every tap of both tables, the stages held disabled."""
    quiet = replace(settings, stage_enable=(0, 0))
    for s, taps in enumerate(pulses):
        for t, word in enumerate(taps):
            case.step(replace(idle(quiet), req=1, write=1, addr=PULSE_BASE[s] + 4 * t,
                              wdata=word, wstrb=0xF))
            for _ in range(gap - 1):
                case.step(idle(quiet))


def run_stream(case, settings, groups, valid=None):
    for n, group in enumerate(groups):
        v = 1 if valid is None else valid[n]
        case.step(replace(idle(settings), valid=v, data=group if v else ZERO_GROUP))


def flush(case, settings, cycles=120):
    for _ in range(cycles):
        case.step(idle(settings))


def read_counters(case, settings):
    for addr in COUNTERS:
        case.step(replace(idle(settings), req=1, addr=addr))
        case.step(idle(settings))


def base_settings(**values):
    fields = dict(stage_threshold=(0x7FFF, 0x7FFF), clip_level=0x7FFF)
    fields.update(values)
    return replace(Inputs(rst_n=1), **fields)


def impulses(length, placements, background=0):
    """Groups with an even peak (one sample) or an odd peak (two equal samples)."""
    samples = [(background, 0)] * (4 * length)
    for start, kind, amplitude in placements:
        samples[start] = (amplitude, amplitude // 3)
        if kind == "odd":
            samples[start + 1] = (amplitude, amplitude // 3)
    return [tuple(samples[4 * g:4 * g + 4]) for g in range(length)]


# -----------------------------------------------------------------------------
# Scenarios
# -----------------------------------------------------------------------------
def scenario_random(case, seed, cycles):
    rng = np.random.default_rng(seed)
    pyrng = random.Random(seed)
    pulses = [band_pulse(0.12), random_pulse(rng) if seed % 2 else band_pulse(0.2, 0.3)]

    def random_settings():
        thresholds = [0, 1, 0x2000, 0x4000, 0x5A82, 0x7FFF, 0xFFFF]
        levels = [0, 1, 100, 0x3000, 0x4000, 0x5A82, 0x7FFE, 0x7FFF, 0x8000, 0xFFFF]
        pick = lambda options: int(rng.choice(options)) if rng.random() < 0.4 else \
            int(rng.integers(0, 1 << 16))
        return base_settings(
            stage_enable=(int(rng.random() < 0.7), int(rng.random() < 0.7)),
            stage_threshold=(pick(thresholds) & 0xFFFF, pick(thresholds) & 0xFFFF),
            stage_generators=(int(rng.integers(1, 9)), int(rng.integers(1, 9))),
            clip_enable=int(rng.random() < 0.75), clip_level=pick(levels) & 0xFFFF)

    settings = random_settings()
    reset(case, settings, 4)
    fill_tables(case, settings, pulses)
    next_request = 0
    reset_at = (cycles // 3, 2 * cycles // 3)
    reset_left = 0
    corner = []
    drain_left = 0
    for k in range(cycles):
        if k in reset_at:
            reset_left = pyrng.randint(1, 3)
        rst_n = 0 if reset_left > 0 else 1
        reset_left -= 1
        if rng.random() < 0.004:
            settings = random_settings()
        if drain_left == 0 and rng.random() < 0.01:
            drain_left = int(rng.integers(1, 45))
        drain = int(drain_left > 0)
        drain_left = max(0, drain_left - 1)
        if not corner and rng.random() < 0.02:
            corner = corner_groups(settings.clip_level)
        if corner:
            valid, data = 1, corner.pop(0)
        else:
            valid = int(rng.random() < 0.85)
            rms = float(rng.choice([300.0, 6000.0, 12000.0, 20000.0]))
            data = random_group(rng, rms) if valid else ZERO_GROUP
            if not valid and rng.random() < 0.5:
                data = random_group(rng, 12000.0)
        x = replace(settings, rst_n=rst_n, valid=valid, data=data, drain_req=drain)
        first_after_reset = bool(case.lines) and case.lines[-1][0].rst_n == 0 and rst_n == 1
        if (k >= next_request or first_after_reset) and not case.model.table_reply \
                and rst_n:
            roll = rng.random()
            if roll < 0.45:
                x = replace(x, req=1, addr=int(rng.choice(COUNTERS)))
            elif roll < 0.6:
                x = replace(x, req=1, write=1, addr=int(rng.choice(COUNTERS)))
            elif roll < 0.9:
                s = int(rng.integers(0, 2))
                t = int(rng.integers(0, PULSE_TAPS))
                write = int(rng.random() < 0.5)
                word = pulses[s][t] if rng.random() < 0.7 else int(rng.integers(0, 1 << 32))
                x = replace(x, req=1, write=write, addr=PULSE_BASE[s] + 4 * t, wdata=word,
                            wstrb=int(rng.integers(0, 16)))
            else:
                x = replace(x, req=1, write=int(rng.random() < 0.5),
                            addr=int(rng.choice(UNMAPPED)), wdata=int(rng.integers(0, 1 << 32)))
            next_request = k + int(rng.integers(3, 40))
        case.step(x)
    stats = case.model.stats
    assert min(stats["cancelled"]) > 0, stats
    assert stats["refused"] > 0 and stats["table_reads"] > 0, stats


def scenario_close(case):
    """Two and three peaks within 16 input samples, across a beat edge."""
    settings = base_settings(stage_enable=(1, 0), stage_threshold=(0x3000, 0x7FFF),
                             stage_generators=(8, 8))
    reset(case, settings, 3)
    fill_tables(case, settings, [band_pulse(0.15), band_pulse(0.15)])
    run_stream(case, settings, [ZERO_GROUP] * 8)
    layouts = [
        [(30, "even", 0x5000), (33, "odd", 0x4800)],
        [(31, "odd", 0x5000), (36, "even", 0x4C00)],
        [(27, "even", 0x4000), (32, "even", 0x6000), (38, "odd", 0x5000)],
        [(26, "odd", 0x5800), (31, "even", 0x4000), (33, "odd", 0x4400)],
        [(29, "even", 0x4800), (34, "odd", 0x5800), (40, "even", 0x4400)],
    ]
    expected = 0
    for placements in layouts:
        run_stream(case, settings, impulses(24, placements))
        expected += len(placements)
    flush(case, settings)
    read_counters(case, settings)
    stats = case.model.stats
    assert stats["cancelled"][0] == expected and stats["dropped"][0] == 0, stats


def scenario_overload(case):
    """More peaks than generators, with eight and with three generators."""
    for generators in (8, 3):
        settings = base_settings(stage_enable=(1, 1), stage_threshold=(0x2000, 0x2800),
                                 stage_generators=(generators, generators))
        if generators == 8:
            reset(case, settings, 3)
            fill_tables(case, settings, [band_pulse(0.1), band_pulse(0.2)])
        placements = [(8 * g + (g % 4), "odd" if g % 3 else "even", 0x4000 + 0x300 * (g % 5))
                      for g in range(30)]
        # two peaks of one beat, the larger one taken
        placements += [(248, "even", 0x6000), (250, "even", 0x7000)]
        run_stream(case, settings, impulses(80, placements))
        flush(case, settings)
        read_counters(case, settings)
    stats = case.model.stats
    assert stats["max_busy"][0] == GENERATORS and stats["dropped"][0] > 0, stats


def scenario_threshold(case):
    """Peaks exactly at the threshold and one step above it."""
    threshold = 5 * 3277
    settings = base_settings(stage_enable=(1, 1), stage_threshold=(threshold, threshold),
                             stage_generators=(8, 8))
    reset(case, settings, 3)
    fill_tables(case, settings, [band_pulse(0.1), band_pulse(0.1)])
    groups = []
    for value in ((threshold, 0), (0, -threshold), (threshold + 1, 0), (3 * 3277, -4 * 3277)):
        group = [(0, 0)] * 4
        group[1] = value
        groups += [ZERO_GROUP] * 20 + [tuple(group)] + [ZERO_GROUP] * 20
    run_stream(case, settings, groups)
    flush(case, settings)
    read_counters(case, settings)
    stats = case.model.stats
    assert stats["cancelled"][0] == 1, stats


def scenario_tone(case):
    """Full-scale tone, then zero input, with both stages and the clip on."""
    settings = base_settings(stage_enable=(1, 1), stage_threshold=(0x6000, 0x6800),
                             stage_generators=(8, 5), clip_enable=1, clip_level=0x7000)
    reset(case, settings, 3)
    fill_tables(case, settings, [band_pulse(0.08), band_pulse(0.16)])
    tone = []
    for g in range(600):
        group = []
        for lane in range(LANES):
            phase = 2 * math.pi * 0.0371 * (4 * g + lane)
            group.append((max(-32768, min(32767, round(32767.5 * math.cos(phase)))),
                          max(-32768, min(32767, round(32767.5 * math.sin(phase))))))
        tone.append(tuple(group))
    run_stream(case, settings, tone)
    run_stream(case, settings, [ZERO_GROUP] * 80)
    stats = case.model.stats
    before = list(stats["cancelled"]) + list(stats["dropped"])
    run_stream(case, settings, [ZERO_GROUP] * 300)
    flush(case, settings)
    read_counters(case, settings)
    assert min(stats["cancelled"]) > 0, stats
    # zero input finds no peak once the tone has left the stages
    assert list(stats["cancelled"]) + list(stats["dropped"]) == before, stats


def scenario_drain(case):
    """An apply that disables stage A with eight pulses in flight."""
    settings = base_settings(stage_enable=(1, 0), stage_threshold=(0x2000, 0x7FFF),
                             stage_generators=(8, 8))
    reset(case, settings, 3)
    fill_tables(case, settings, [band_pulse(0.12), band_pulse(0.12)])
    placements = [(12 * g + 2, "even" if g % 2 else "odd", 0x5000) for g in range(12)]
    groups = impulses(120, placements)
    for n, group in enumerate(groups):
        case.step(replace(idle(settings), valid=1, data=group))
        if sum(case.model.stages[0].busy(case.model.edge_count + 1)) == GENERATORS:
            rest = groups[n + 1:]
            break
    else:
        raise AssertionError("eight generators never busy")
    # drain request as the register file raises it, the apply taken once drained
    waited = 0
    applied = replace(settings, stage_enable=(0, 0))
    current = settings
    for group in rest:
        if current is settings and case.last.drained and waited > 0:
            case.step(replace(idle(settings), valid=1, data=group, drain_req=1))
            current = applied
            continue
        drain = int(current is settings)
        case.step(replace(idle(current), valid=1, data=group, drain_req=drain))
        waited += drain
    # the drain request is high at every edge from its rise to the apply edge
    assert current is applied and waited + 1 <= DRAIN_LIMIT, waited
    # the table is free at once after the apply
    case.step(replace(idle(applied), req=1, write=1, addr=PULSE_BASE[0] + 4 * 128,
                      wdata=0x00007000, wstrb=0xF))
    case.step(idle(applied))
    case.step(idle(applied))
    case.step(replace(idle(applied), req=1, addr=PULSE_BASE[0] + 4 * 128))
    flush(case, applied)
    read_counters(case, applied)
    stats = case.model.stats
    assert stats["refused"] == 0 and stats["dropped"][0] > 0, stats


def scenario_reset(case):
    """Reset with pulses in flight, and table accesses at the first edge after it."""
    settings = base_settings(stage_enable=(1, 1), stage_threshold=(0x2800, 0x3000),
                             stage_generators=(8, 8), clip_enable=1, clip_level=0x6000)
    rng = np.random.default_rng(7)
    reset(case, settings, 3)
    quiet = replace(settings, stage_enable=(0, 0))
    pulses = [band_pulse(0.1), band_pulse(0.14)]
    fill_tables(case, settings, pulses)
    for burst in range(4):
        if burst % 2:
            run_stream(case, settings, [random_group(rng, 9000.0) for _ in range(60)])
        else:
            # a peak in every beat, so the reset meets an allocation
            run_stream(case, settings, impulses(60, [(4 * g + g % 4, "even", 0x5000)
                                                     for g in range(60)]))
        reset(case, settings, 1 + burst % 3)
        # the stages come out of reset disabled, as the configuration does,
        # and the reset has cleared both tables
        stage = burst % 2
        case.step(replace(idle(quiet), req=1, write=1, addr=PULSE_BASE[stage] + 4 * 5,
                          wdata=0x12345678, wstrb=0x5))
        case.step(idle(quiet))
        case.step(idle(quiet))
        case.step(replace(idle(quiet), req=1, addr=PULSE_BASE[stage] + 4 * 5))
        case.step(idle(quiet))
        case.step(idle(quiet))
        case.step(replace(idle(quiet), req=1, addr=PULSE_BASE[1 - stage] + 4 * 128))
        case.step(idle(quiet))
        case.step(idle(quiet))
        for s in range(2):
            for t in range(112, 145):
                case.step(replace(idle(quiet), req=1, write=1, addr=PULSE_BASE[s] + 4 * t,
                                  wdata=pulses[s][t], wstrb=0xF))
                case.step(idle(quiet))
                case.step(idle(quiet))
    run_stream(case, settings, [random_group(rng, 9000.0) for _ in range(60)])
    flush(case, settings)
    read_counters(case, settings)
    stats = case.model.stats
    assert stats["playing_at_reset"] >= 4 and stats["table_reads"] >= 8, stats


def scenario_blank(case):
    """Stages on with the tables as reset leaves them, so nothing is subtracted."""
    settings = base_settings(stage_enable=(1, 1), stage_threshold=(0x2000, 0x2000),
                             stage_generators=(8, 8))
    rng = np.random.default_rng(11)
    reset(case, settings, 3)
    flush(case, settings, 2)
    groups = [random_group(rng, 9000.0) for _ in range(400)]
    run_stream(case, settings, groups)
    flush(case, settings)
    read_counters(case, settings)
    stats = case.model.stats
    assert min(stats["cancelled"]) > 0, stats
    seen = [y.out_data for x, y in case.lines if y.out_valid]
    assert seen == groups, "a zero table changed the samples"


SCENARIOS = {
    "blank": scenario_blank,
    "close": scenario_close,
    "overload": scenario_overload,
    "threshold": scenario_threshold,
    "tone": scenario_tone,
    "drain": scenario_drain,
    "reset": scenario_reset,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir")
    parser.add_argument("--scenario", default="random", choices=["random", *SCENARIOS])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int, default=8000)
    args = parser.parse_args()
    out = Path(args.outdir)
    out.mkdir(parents=True, exist_ok=True)
    case = Case()
    if args.scenario == "random":
        scenario_random(case, args.seed, args.cycles)
    else:
        SCENARIOS[args.scenario](case)
    case.write(out)
    print(f"{args.scenario}: {len(case.lines)} cycles, {case.model.stats}")


if __name__ == "__main__":
    main()
