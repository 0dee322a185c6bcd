#!/usr/bin/env python3
# =============================================================================
# gen_act_case.py : actuator unit test stimulus and expected output
# =============================================================================
"""Write one actuator unit test case as $readmemh files.

Stimulus word per cycle, from the top bit: rst_n, valid, ramp_down, ramp_up,
set index (4), tag, order (4), memory (3), lag (3), lead (3), cross order (3),
gain floor (17), gain step (16), window request, write, address (16), write
data bit 0, strobe bit 0, then the four samples (128). Expected word per
cycle: check, valid, at_unity, at_floor, ack, err, read data (32), window
events (8), then the four output samples. Every value is the one present at that rising edge.
"""

import argparse
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
from tdpd_model import actuator  # noqa: E402

CASES = ("identity", "random", "realistic", "reset", "fullscale", "ties")

STRUCTURE = ("order", "memory", "lag", "lead", "cross_order")

# A set and a window of samples n - 7 to n + 4 whose exact Y(n) has an
# imaginary part 6 units of 2^-35 below a rounding tie. Slots not listed are
# zero. The structure is order 5, memory 4, lag 3, lead 2, cross order 4.
TIE_STRUCTURE = {"order": 5, "memory": 4, "lag": 3, "lead": 2, "cross_order": 4}
TIE_SLOTS = {
    0: (31076, -421), 1: (-316, -45), 2: (1, 6599), 3: (-5, -2223), 4: (-2688, -1438),
    13: (58, 1630), 14: (2, 577), 15: (115, 504), 16: (-1, 153), 17: (-101, 1),
    26: (-23, -1), 27: (9, 0), 28: (5, 5), 29: (2798, -83), 30: (-51, 387),
    39: (263, -59), 40: (-17, -10), 41: (-156, -6125), 42: (-406, 364), 43: (-71, 6146),
    52: (-1, 1178), 53: (495, -3593), 54: (3, -7763), 55: (48, 893), 56: (-30, 51),
    104: (-5, -15), 105: (17, -4710), 106: (-7, -44), 107: (5, 7517),
    111: (351, 3646), 112: (-2, 515), 113: (760, 76), 114: (0, 107),
    118: (-10, -646), 119: (-6620, 445), 120: (-5, 0), 121: (-100, -5),
    132: (-351, 395), 133: (3, -15), 134: (204, -344), 135: (-3, -8),
    139: (0, 435), 140: (1382, 1045), 141: (-1, -333), 142: (-43, 124),
}
TIE_WINDOW = [(830, 2173), (825, 1299), (827, 402), (831, -502), (832, -1393), (828, -2253),
              (815, -3068), (790, -3824), (752, -4509), (698, -5115), (628, -5637), (540, -6072)]

# sample n of a window, and the window length
TIE_CENTER = 7
TIE_SPAN = 12

# searched structures besides TIE_STRUCTURE, and hits wanted per structure
TIE_SEARCH = ({"order": 13, "memory": 7, "lag": 4, "lead": 4, "cross_order": 7},
              {"order": 2, "memory": 0, "lag": 0, "lead": 1, "cross_order": 1},
              {"order": 8, "memory": 2, "lag": 1, "lead": 3, "cross_order": 5})
TIE_HITS = 8
TIE_CANDIDATES = 1 << 17
TIE_ATTEMPTS = 40

# near-tie samples that each case must reach
TIE_MINIMUM = {"random": 24, "reset": 24, "ties": 24}


def random_set(rng, magnitude_bits):
    coef = np.zeros((actuator.SLOTS, 2), dtype=np.int64)
    for slot in range(actuator.SLOTS):
        bits = rng.integers(1, magnitude_bits + 1)
        coef[slot] = rng.integers(-(1 << (bits - 1)), 1 << (bits - 1), 2)
    coef[actuator.main_slot(0, 0)] = (rng.integers(16384, 40000), rng.integers(-4000, 4000))
    return np.clip(coef, -(1 << 17), (1 << 17) - 1)


def identity_set():
    coef = np.zeros((actuator.SLOTS, 2), dtype=np.int64)
    coef[actuator.main_slot(0, 0)] = (32768, 0)
    return coef


def realistic_set(rng):
    """A smooth compressive inverse: gains that rise with |x| and rotate."""
    coef = np.zeros((actuator.SLOTS, 2), dtype=np.int64)
    base = [(29000, 0), (3000, 1200), (4200, -900), (-1500, 700), (2600, 300)]
    for k, (re, im) in enumerate(base):
        coef[actuator.main_slot(k, 0)] = (re >> actuator.order_shift(k), im >> actuator.order_shift(k))
    for q in range(1, 4):
        for k in range(3):
            coef[actuator.main_slot(k, q)] = rng.integers(-900, 900, 2) >> q
    for m in range(1, 3):
        for k in range(1, 3):
            coef[actuator.lag_slot(k, m)] = rng.integers(-400, 400, 2)
            coef[actuator.lead_slot(k, m)] = rng.integers(-400, 400, 2)
    return coef


def tie_set():
    coef = np.zeros((actuator.SLOTS, 2), dtype=np.int64)
    for slot, value in TIE_SLOTS.items():
        coef[slot] = value
    return coef


def search_ties(rng, cfg, coef, wanted):
    """Windows whose centre sample has an exact Y near a rounding tie.

    The neighbours of each attempt are fixed and only sample n varies. With
    sample n zero the model gives the taps q >= 1 of Y(n) and G_0 + C less
    the a_00 term, and each candidate adds its own G_0 at memory 0.
    """
    structure = actuator.ActConfig(*(cfg[name] for name in STRUCTURE))
    alone = actuator.ActConfig(structure.order, 0, 0, 0, structure.cross_order)
    base = (0, 0)
    if structure.order_used > 0:
        base = int(coef[actuator.main_slot(0, 0), 0]), int(coef[actuator.main_slot(0, 0), 1])
    row_one = 1 << actuator.powtab.ACTUATOR_POW_BITS
    found = []
    for _ in range(TIE_ATTEMPTS):
        scale = rng.uniform(300, 9000)
        window = np.clip(np.round(rng.normal(0, scale, (TIE_SPAN, 2))), -32768, 32767)
        window = window.astype(np.int64)
        n = TIE_CENTER
        empty = window.copy()
        empty[n] = 0
        rest_re, rest_im, _ = actuator.exact_output(empty[:, 0], empty[:, 1], coef, structure)
        g0 = actuator.exact_gains(empty[:, 0], empty[:, 1], coef, structure)[0]
        offset = actuator.HISTORY + n
        c_re = int(g0[0][offset]) - base[0] * row_one
        c_im = int(g0[1][offset]) - base[1] * row_one

        cand = np.clip(np.round(rng.normal(0, scale, (TIE_CANDIDATES, 2))), -32768, 32767)
        cand = cand.astype(np.int64)
        own = actuator.exact_gains(cand[:, 0], cand[:, 1], coef, alone)[0]
        body = slice(actuator.HISTORY, actuator.HISTORY + TIE_CANDIDATES)
        g0_re, _ = actuator.round_gain(own[0][body] + c_re)
        g0_im, _ = actuator.round_gain(own[1][body] + c_im)
        y_re = cand[:, 0] * g0_re - cand[:, 1] * g0_im + int(rest_re[n])
        y_im = cand[:, 0] * g0_im + cand[:, 1] * g0_re + int(rest_im[n])

        limit = 32767 << actuator.OUTPUT_SHIFT
        near = actuator.near_tie(y_re) | actuator.near_tie(y_im)
        near &= (np.abs(y_re) < limit) & (np.abs(y_im) < limit)
        for index in np.flatnonzero(near):
            hit = window.copy()
            hit[n] = cand[index]
            found.append(hit)
            if len(found) == wanted:
                return found
    return found


def tie_blocks(rng):
    """(structure, set, windows) for every block of the near-tie segment."""
    random_tie_set = random_set(rng, 12)
    blocks = [(TIE_STRUCTURE, tie_set(), [np.array(TIE_WINDOW, dtype=np.int64)]
               + search_ties(rng, TIE_STRUCTURE, tie_set(), TIE_HITS - 1))]
    for cfg in TIE_SEARCH:
        blocks.append((cfg, random_tie_set, search_ties(rng, cfg, random_tie_set, TIE_HITS)))
    return blocks


def place_ties(stim, sets, blocks, floor, step):
    """Write the near-tie blocks from row 0 and return the next free row.

    Every window takes four groups with sample n in lane 0 to 3 in turn and
    zeros around it. Each block starts with a new tag and runs on for a
    guard of gap groups, so every group of a window uses its block's set.
    """
    guard = actuator.SET_EDGE + 2
    row = 0
    tag = 0
    for cfg, coef, windows in blocks:
        index = next((i for i, s in enumerate(sets) if np.array_equal(s, coef)), None)
        if index is None:
            sets.append(coef)
            index = len(sets) - 1
        tag ^= 1
        start = row
        for number, window in enumerate(windows):
            flat = np.zeros((4 * actuator.LANES, 2), dtype=np.int64)
            first = number % actuator.LANES
            flat[first:first + TIE_SPAN] = window
            stim.data[row:row + 4] = flat.reshape(4, actuator.LANES, 2)
            stim.valid[row:row + 4] = True
            row += 4
        row += guard
        block_cfg = dict(cfg, gain_floor=floor, gain_step=step)
        stim.bank[start:row] = index
        stim.tag[start:row] = tag
        for i in range(start, row):
            stim.cfg[i] = block_cfg
    return row, tag


def lead_structure(stim):
    """Move every structure change one row ahead of its set.

    At the top level the active configuration changes one edge before the
    bank unit swaps in the identity set, and the unit sees the same order.
    """
    shifted = []
    for c in range(len(stim.cfg)):
        cfg = dict(stim.cfg[c])
        if c + 1 < len(stim.cfg):
            for name in STRUCTURE:
                cfg[name] = stim.cfg[c + 1][name]
        shifted.append(cfg)
    stim.cfg = shifted


def random_cfg(rng, floor, step):
    order = int(rng.integers(0, 16)) if rng.random() < 0.1 else int(rng.integers(1, 14))
    return {
        "order": order,
        "memory": int(rng.integers(0, 8)),
        "lag": int(rng.integers(0, 8)),
        "lead": int(rng.integers(0, 8)),
        "cross_order": int(rng.integers(0, 8)),
        "gain_floor": floor,
        "gain_step": step,
    }


def samples(rng, count, kind):
    if kind == "full":
        data = rng.integers(-32768, 32768, (count, 2))
    elif kind == "edge":
        data = rng.choice([-32768, -32767, -1, 0, 1, 32767, 23170, -23170], (count, 2))
    elif kind == "small":
        data = rng.integers(-64, 64, (count, 2))
    else:
        scale = 10 ** (rng.uniform(-40, -6) / 20) * 32768
        data = np.round(rng.normal(0, scale / np.sqrt(2), (count, 2)))
        data = np.clip(data, -32768, 32767)
    return data.astype(np.int64)


def build(case, seed, cycles):
    rng = np.random.default_rng(seed)
    stim = actuator.UnitStimulus(cycles)
    rst_n = np.ones(cycles, dtype=bool)
    sets = [identity_set()]
    unity_cfg = {"order": 1, "memory": 0, "lag": 0, "lead": 0, "cross_order": 0,
                 "gain_floor": 16384, "gain_step": 256}

    if case == "identity":
        cfg = dict(unity_cfg)
        for c in range(cycles):
            stim.cfg[c] = cfg
        stim.valid[:] = rng.random(cycles) < 0.8
        stim.data[:] = samples(rng, cycles * 4, "full").reshape(cycles, 4, 2)
        stim.valid[-40:] = False
    else:
        current_set = 0
        tag = 0
        cfg = dict(unity_cfg)
        c = 0
        if case in TIE_MINIMUM:
            c, tag = place_ties(stim, sets, tie_blocks(rng), cfg["gain_floor"], cfg["gain_step"])
            if c > cycles - 40:
                raise SystemExit(f"{case}: {cycles} cycles do not hold the near-tie segment")
            current_set = int(stim.bank[c - 1])
            cfg = dict(stim.cfg[c - 1])
        ties_end = c
        if case == "realistic":
            sets.append(realistic_set(rng))
            current_set = 1
            tag = 1
            cfg = {"order": 5, "memory": 3, "lag": 2, "lead": 2, "cross_order": 2,
                   "gain_floor": 20000, "gain_step": 700}
        kind = "normal"
        while case != "ties" and c < cycles:
            burst = int(rng.integers(8, 120))
            if case != "realistic" and rng.random() < 0.35:
                # a swap always brings another set and toggles the tag
                tag ^= 1
                if len(sets) < 16:
                    bits = 18 if case == "fullscale" else int(rng.integers(6, 19))
                    sets.append(random_set(rng, bits))
                    current_set = len(sets) - 1
                else:
                    current_set = int(rng.choice([s for s in range(16) if s != current_set]))
                cfg = random_cfg(rng, cfg["gain_floor"], cfg["gain_step"])
            if rng.random() < 0.3:
                cfg = dict(cfg)
                cfg["gain_floor"] = int(rng.integers(0, 1 << 17))
                cfg["gain_step"] = int(rng.integers(0, 1 << 16)) if rng.random() < 0.2 \
                    else int(rng.integers(1, 3000))
            if rng.random() < 0.3:
                kind = str(rng.choice(["full", "edge", "small", "normal"]))
            if case == "fullscale":
                kind = str(rng.choice(["full", "edge"]))
            end = min(cycles, c + burst)
            stim.bank[c:end] = current_set
            stim.tag[c:end] = tag
            for i in range(c, end):
                stim.cfg[i] = cfg
            stim.data[c:end] = samples(rng, (end - c) * 4, kind).reshape(end - c, 4, 2)
            gap = rng.random() < 0.25
            stim.valid[c:end] = ~gap if case != "realistic" else True
            if rng.random() < 0.5:
                stim.valid[c:end] &= rng.random(end - c) < 0.9
            c = end
        for i in range(c, cycles):
            stim.bank[i] = current_set
            stim.tag[i] = tag
            stim.cfg[i] = cfg
        stim.ramp_down[:] = rng.random(cycles) < 0.004
        stim.ramp_up[:] = rng.random(cycles) < 0.004
        # unity gain while the near-tie windows pass, so Y reaches the output as is
        stim.ramp_down[:ties_end] = False
        stim.valid[-40:] = False
        if case == "reset":
            # the first reset lands where the tag is 1, so the tag is seen to clear
            first = int(cycles * 0.4)
            tagged = np.flatnonzero(stim.tag[first:int(cycles * 0.6)])
            if tagged.size:
                first += int(tagged[0])
            for start in (first, int(cycles * 0.7)):
                rst_n[start:start + int(rng.integers(1, 4))] = False

    lead_structure(stim)
    return stim, rst_n, sets


WORDS = {0x0: "status", 0x4: "gain", 0x8: "sat_count", 0xC: "control"}


def window_ops(rng, cycles, rst_n):
    """One request at a time, with a gap of at least one cycle after each."""
    ops = {}
    c = 5
    while c < cycles - 2:
        if rst_n[c] and rst_n[c + 1]:
            write = rng.random() < 0.3
            addr = int(rng.choice([0x0, 0x4, 0x8, 0xC, 0x10, 0x100, 0xFFFC, 0x5, 0xA]))
            if write and rng.random() < 0.6:
                addr = 0xC
            ops[c] = {"write": write, "addr": addr, "wdata": int(rng.integers(0, 2)),
                      "wstrb": int(rng.random() < 0.85)}
        c += int(rng.integers(2, 30))
    return ops


def status_reads(ops, rst_n):
    """A status read every other cycle while the bank tag is young after a reset."""
    releases = np.flatnonzero(~rst_n[:-1] & rst_n[1:]) + 1
    for release in releases:
        end = min(len(rst_n) - 2, release + actuator.OUT_TAG_AGE + 4)
        for c in range(release - 1, end + 1):
            ops.pop(int(c), None)
        for c in range(release + 1, end, 2):
            ops[int(c)] = {"write": False, "addr": 0x0, "wdata": 0, "wstrb": 1}


def segment(stim, lo, hi):
    part = actuator.UnitStimulus(hi - lo)
    part.valid[:] = stim.valid[lo:hi]
    part.data[:] = stim.data[lo:hi]
    part.bank[:] = stim.bank[lo:hi]
    part.tag[:] = stim.tag[lo:hi]
    part.cfg = stim.cfg[lo:hi]
    part.ramp_down[:] = stim.ramp_down[lo:hi]
    part.ramp_up[:] = stim.ramp_up[lo:hi]
    return part


def expect(stim, rst_n, sets, ops):
    cycles = stim.valid.size
    exp = {
        "check": np.zeros(cycles, dtype=bool),
        "valid": np.zeros(cycles, dtype=bool),
        "data": np.zeros((cycles, 4, 2), dtype=np.int64),
        "at_unity": np.zeros(cycles, dtype=bool),
        "at_floor": np.zeros(cycles, dtype=bool),
        "ack": np.zeros(cycles, dtype=bool),
        "err": np.zeros(cycles, dtype=bool),
        "rdata": np.zeros(cycles, dtype=np.int64),
        "events": np.zeros(cycles, dtype=np.int64),
    }
    saturated_total = 0
    ties = 0
    starts = [i for i in range(cycles) if rst_n[i] and (i == 0 or not rst_n[i - 1])]
    for start in starts:
        stop = start
        while stop < cycles and rst_n[stop]:
            stop += 1
        part = segment(stim, start, stop)
        run = actuator.unit_run(part, sets)
        ties += run["ties"]
        length = stop - start
        exp["check"][start:stop] = True
        exp["valid"][start:stop] = run["out_valid"]
        exp["data"][start:stop] = run["out_data"]
        gain = run["gain"]
        count = np.zeros(length + 1, dtype=np.int64)
        for i in range(length):
            edge = start + i
            floor = min(part.cfg[i]["gain_floor"], actuator.UNITY_GAIN)
            at_unity = gain[i] == actuator.UNITY_GAIN
            at_floor = gain[i] == floor
            exp["at_unity"][edge] = at_unity
            exp["at_floor"][edge] = at_floor

            # events are registered, one cycle after the edge that sees them
            if edge + 1 < cycles:
                floor_last = False
                unity_last = True
                if i > 0:
                    floor_last = exp["at_floor"][edge - 1]
                    unity_last = exp["at_unity"][edge - 1]
                group_now = i - actuator.COUNT_EDGE
                saturating = group_now >= 0 and run["saturated"][group_now] > 0
                exp["events"][edge + 1] = int(saturating) \
                    | int(at_floor and not floor_last and run["falling"][i]) << 1 \
                    | int(at_unity and not unity_last) << 2

            # the tag register reads bank 0 until the first group of the segment
            tag = 0
            if i >= actuator.OUT_TAG_AGE:
                tag = int(run["out_tag"][i])

            group = i - actuator.COUNT_EDGE
            increment = int(run["saturated"][group]) if group >= 0 else 0
            op = ops.get(edge)
            clear = (op is not None and op["write"] and op["addr"] >> 2 == 3
                     and op["wstrb"] and op["wdata"])
            count[i + 1] = increment if clear else min(count[i] + increment, 0xFFFFFFFF)

            if op is not None and edge + 1 < cycles:
                word = WORDS.get(op["addr"] & ~3)
                exp["ack"][edge + 1] = True
                exp["err"][edge + 1] = word is None
                if not op["write"]:
                    value = 0
                    if word == "status":
                        value = int(at_unity) | int(at_floor) << 1 | int(run["falling"][i]) << 2 \
                            | tag << 3
                    elif word == "gain":
                        value = int(gain[i])
                    elif word == "sat_count":
                        value = int(count[i])
                    exp["rdata"][edge + 1] = value
        saturated_total = int(count[length])
    return exp, saturated_total, ties


def pack_samples(group):
    word = 0
    for lane in range(3, -1, -1):
        word = (word << 16) | (int(group[lane, 1]) & 0xFFFF)
        word = (word << 16) | (int(group[lane, 0]) & 0xFFFF)
    return word


def write(out, stim, rst_n, sets, ops, exp):
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "stim.hex", "w") as f:
        for c in range(stim.valid.size):
            cfg = stim.cfg[c]
            op = ops.get(c, {"write": 0, "addr": 0, "wdata": 0, "wstrb": 0})
            word = int(rst_n[c])
            for value, width in ((stim.valid[c], 1), (stim.ramp_down[c], 1), (stim.ramp_up[c], 1),
                                 (stim.bank[c], 4), (stim.tag[c], 1), (cfg["order"], 4),
                                 (cfg["memory"], 3), (cfg["lag"], 3), (cfg["lead"], 3),
                                 (cfg["cross_order"], 3), (cfg["gain_floor"], 17),
                                 (cfg["gain_step"], 16), (c in ops, 1), (op["write"], 1),
                                 (op["addr"], 16), (op["wdata"], 1), (op["wstrb"], 1)):
                word = (word << width) | int(value)
            word = (word << 128) | pack_samples(stim.data[c])
            f.write(f"{word:054x}\n")
    with open(out / "sets.hex", "w") as f:
        for coef in sets + [identity_set()] * (16 - len(sets)):
            word = 0
            for slot in range(actuator.SLOTS - 1, -1, -1):
                word = (word << 18) | (int(coef[slot, 1]) & 0x3FFFF)
                word = (word << 18) | (int(coef[slot, 0]) & 0x3FFFF)
            f.write(f"{word:01440x}\n")
    with open(out / "expect.hex", "w") as f:
        for c in range(stim.valid.size):
            word = 0
            for key in ("check", "valid", "at_unity", "at_floor", "ack", "err"):
                word = (word << 1) | int(exp[key][c])
            word = (word << 32) | int(exp["rdata"][c])
            word = (word << 8) | int(exp["events"][c])
            word = (word << 128) | pack_samples(exp["data"][c])
            f.write(f"{word:044x}\n")
    with open(out / "length.hex", "w") as f:
        f.write(f"{stim.valid.size:08x}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", choices=CASES)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int, default=3000)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    args = parser.parse_args()
    stim, rst_n, sets = build(args.case, args.seed, args.cycles)
    ops = window_ops(np.random.default_rng(args.seed + 1000), args.cycles, rst_n)
    if args.case == "reset":
        status_reads(ops, rst_n)
    exp, saturated, ties = expect(stim, rst_n, sets, ops)
    minimum = TIE_MINIMUM.get(args.case, 0)
    if ties < minimum:
        raise SystemExit(f"{args.case}: {ties} near-tie samples, {minimum} needed")
    write(args.out, stim, rst_n, sets, ops, exp)
    print(f"{args.case}: {args.cycles} cycles, {int(exp['valid'].sum())} valid groups, "
          f"{saturated} saturated samples, {ties} near-tie samples, {len(ops)} window accesses")


if __name__ == "__main__":
    main()
