#!/usr/bin/env python3
# =============================================================================
# gen_learn_case.py : learning engine test cases with expected results
# =============================================================================
"""Write one unit-test case of the learning engine as a text file.

The case names one scenario. Every block of the case carries its active set,
its tuples and the results expected from the model.
"""

import argparse
import pathlib
import random
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
from tdpd_model import learn as model  # noqa: E402

CASES = ("small", "basic", "cross", "order13", "full", "saturate", "keep", "reset_model",
         "steps", "refuse", "stop", "stop_writeback", "random", "clamps", "observed4",
         "observed8", "observed_random")

# stop modes of the header
STOP_NONE, STOP_TUPLES, STOP_BEAT = 0, 1, 2
# reset_model modes of a block
RESET_NONE, RESET_BEFORE, RESET_WITH_START = 0, 1, 2


def config(order, memory, lag, lead, cross_order, pa_order, pa_memory):
    return {"order": order, "memory": memory, "lag": lag, "lead": lead,
            "cross_order": cross_order, "pa_order": pa_order, "pa_memory": pa_memory}


def rand_complex(rng, scale):
    return (int(rng.gauss(0, scale)), int(rng.gauss(0, scale)))


def clamp16(value):
    return max(-32768, min(32767, value))


def initial_coef(rng, cfg, weight_scale):
    coef = [(0, 0)] * model.SLOTS
    coef[0] = (32768, 0)
    for slot in range(1, model.SLOTS):
        if model.slot_enabled(slot, cfg):
            coef[slot] = rand_complex(rng, weight_scale)
    return coef


def pa_model(rng, model_scale):
    h = [(0, 0)] * model.PA_SLOTS
    h[0] = (32768 + int(rng.gauss(0, 500)), int(rng.gauss(0, 500)))
    for slot in range(1, model.PA_SLOTS):
        h[slot] = rand_complex(rng, model_scale)
    return h


def tuples(rng, cfg, h, coef, count, level):
    """Input u, actuator output y_c with the active set and observation z."""
    u = [rand_complex(rng, level) for _ in range(count)]
    yc = model.actuator_output(cfg, coef, u)
    z = []
    for n in range(count):
        acc = (0.0, 0.0)
        for m in range(cfg["pa_memory"] + 1):
            if n - m < 0:
                continue
            y = yc[n - m]
            mag = (y[0] ** 2 + y[1] ** 2) ** 0.5 / 32768.0
            for p in range(cfg["pa_order"]):
                hp = h[13 * m + p]
                gain = (hp[0] * 2.0 ** (p // 2), hp[1] * 2.0 ** (p // 2))
                term = (y[0] * gain[0] - y[1] * gain[1], y[0] * gain[1] + y[1] * gain[0])
                scale = mag ** p / 32768.0
                acc = (acc[0] + term[0] * scale, acc[1] + term[1] * scale)
        noise = rand_complex(rng, 40)
        z.append((clamp16(int(acc[0]) + noise[0] + 300), clamp16(int(acc[1]) + noise[1])))
    return u, yc, z


class Case:
    """Header fields and a list of blocks, each run through the model."""

    def __init__(self, cfg, h, steps):
        self.cfg = cfg
        self.h = h
        self.steps = steps
        self.gaps = 0
        self.stop_mode = STOP_NONE
        self.stop_at = -1
        self.step_check = 0
        self.blocks = []

    def add_block(self, rng, coef, count, level=5000, learned=0, reset=RESET_NONE,
                  refuse_slot=-1, start_weights=None, stopped=False, observed=None,
                  keep_z=False):
        """start_weights are the working weights the engine must start from.
        observed holds the flag of each tuple. The z of an unobserved tuple is
        zero as the aligned stream gives it, unless keep_z is set."""
        u, yc, z = tuples(rng, self.cfg, self.h, coef, count, level)
        if observed is not None and not keep_z:
            z = [value if flag else (0, 0) for value, flag in zip(z, observed)]
        if start_weights is None:
            start_weights = [(c[0] << 20, c[1] << 20) for c in coef]
        result = model.run_block(self.cfg, self.h, self.steps, start_weights, u, yc, z,
                                 observed=observed)
        block = {"coef": coef, "learned": learned, "reset": reset, "refuse": refuse_slot,
                 "u": u, "yc": yc, "z": z, "result": result, "stopped": stopped,
                 "observed": observed}
        # a set is kept after a close with no saturation and no refused beat
        block["kept"] = int(not stopped and not result["saturated"] and refuse_slot < 0)
        self.blocks.append(block)
        return block

    def add_raw_block(self, coef, u, yc, z, learned=0, start_weights=None, stats=None):
        """A block of given tuples, with the clamped intermediates counted in stats."""
        if start_weights is None:
            start_weights = [(c[0] << 20, c[1] << 20) for c in coef]
        result = model.run_block(self.cfg, self.h, self.steps, start_weights, u, yc, z, stats)
        block = {"coef": coef, "learned": learned, "reset": RESET_NONE, "refuse": -1,
                 "u": u, "yc": yc, "z": z, "result": result, "stopped": False,
                 "kept": int(not result["saturated"])}
        self.blocks.append(block)
        return block

    def fresh_result(self, block):
        """The result the block would give after a fresh load of its set."""
        weights = [(c[0] << 20, c[1] << 20) for c in block["coef"]]
        return model.run_block(self.cfg, self.h, self.steps, weights, block["u"], block["yc"],
                               block["z"], observed=block.get("observed"))

    def write(self, path):
        cfg = self.cfg
        with open(path, "w") as out:
            out.write(" ".join(str(v) for v in (
                cfg["order"], cfg["memory"], cfg["lag"], cfg["lead"], cfg["cross_order"],
                cfg["pa_order"], cfg["pa_memory"], len(self.blocks), self.gaps,
                self.stop_mode, self.stop_at, self.step_check)) + "\n")
            for c in self.h:
                out.write(f"{c[0]} {c[1]}\n")
            for s in self.steps:
                out.write(f"{s}\n")
            for block in self.blocks:
                result = block["result"]
                out.write(" ".join(str(v) for v in (
                    len(block["u"]), block["learned"], block["reset"], block["refuse"],
                    int(result["saturated"]), result["err"], result["ref"],
                    block["kept"])) + "\n")
                for c in block["coef"]:
                    out.write(f"{c[0]} {c[1]}\n")
                flags = block.get("observed") or [True] * len(block["u"])
                for a, b, c, flag in zip(block["u"], block["yc"], block["z"], flags):
                    tail = "" if flag else " 0"
                    out.write(f"{a[0]} {a[1]} {b[0]} {b[1]} {c[0]} {c[1]}{tail}\n")
                for c in result["rounded"]:
                    out.write(f"{c[0]} {c[1]}\n")


def require(condition, message):
    if not condition:
        sys.exit(f"gen_learn_case: {message}")


def plain(rng, cfg, count, step=6, weight_scale=300.0, model_scale=300.0):
    case = Case(cfg, pa_model(rng, model_scale), [step] * model.SLOTS)
    case.add_block(rng, initial_coef(rng, cfg, weight_scale), count)
    return case


def make_saturate(rng):
    # The PA model has a gain of 1/4, so the linear weight grows toward 4, the
    # top of its range. It starts next to the clamp with the largest step.
    cfg = config(5, 1, 0, 0, 1, 5, 1)
    for _ in range(20):
        h = pa_model(rng, 100.0)
        h[0] = (8192, 0)
        case = Case(cfg, h, [1] * model.SLOTS)
        coef = initial_coef(rng, cfg, 100.0)
        coef[0] = (131060, 0)
        block = case.add_block(rng, coef, 24)
        if block["result"]["saturated"]:
            return case
    sys.exit("gen_learn_case: no saturating block found")


def make_keep(rng):
    # Block 1 keeps the working weights of block 0, block 2 loads afresh
    # because learned is low, and block 3 because one slot differs.
    cfg = config(7, 2, 1, 1, 3, 5, 2)
    case = Case(cfg, pa_model(rng, 300.0), [4] * model.SLOTS)
    first = case.add_block(rng, initial_coef(rng, cfg, 300.0), 20)
    second = case.add_block(rng, first["result"]["rounded"], 20, learned=1,
                            start_weights=first["result"]["weights"])
    require(case.fresh_result(second)["rounded"] != second["result"]["rounded"],
            "keep and fresh load give the same weights")
    third = case.add_block(rng, second["result"]["rounded"], 16, learned=0)
    altered = list(third["result"]["rounded"])
    altered[5] = (altered[5][0] + 1, altered[5][1])
    case.add_block(rng, altered, 16, learned=1)
    return case


def make_reset_model(rng):
    # The kept set is cleared by a reset_model pulse before the start and by
    # one in the cycle of the start, so both later blocks load afresh.
    cfg = config(7, 2, 1, 1, 3, 5, 2)
    case = Case(cfg, pa_model(rng, 300.0), [4] * model.SLOTS)
    first = case.add_block(rng, initial_coef(rng, cfg, 300.0), 20)
    second = case.add_block(rng, first["result"]["rounded"], 16, learned=1,
                            reset=RESET_BEFORE)
    kept_result = model.run_block(cfg, case.h, case.steps, first["result"]["weights"],
                                  second["u"], second["yc"], second["z"])
    require(kept_result["rounded"] != second["result"]["rounded"],
            "keep and fresh load give the same weights")
    case.add_block(rng, second["result"]["rounded"], 16, learned=1, reset=RESET_WITH_START)
    return case


def make_refuse(rng):
    # A refused beat leaves no kept set, so the next block loads afresh.
    cfg = config(5, 2, 0, 2, 2, 5, 2)
    case = Case(cfg, pa_model(rng, 300.0), [4] * model.SLOTS)
    first = case.add_block(rng, initial_coef(rng, cfg, 300.0), 20, refuse_slot=37)
    second = case.add_block(rng, first["result"]["rounded"], 16, learned=1)
    kept_result = model.run_block(cfg, case.h, case.steps, first["result"]["weights"],
                                  second["u"], second["yc"], second["z"])
    require(kept_result["rounded"] != second["result"]["rounded"],
            "keep and fresh load give the same weights")
    return case


def make_stop(rng, mode):
    cfg = config(5, 2, 1, 1, 2, 5, 2)
    case = Case(cfg, pa_model(rng, 300.0), [6] * model.SLOTS)
    coef = initial_coef(rng, cfg, 300.0)
    case.stop_mode = mode
    case.stop_at = 9 if mode == STOP_TUPLES else 70
    case.add_block(rng, coef, 24, stopped=True)
    # the stop clears the kept set, so the next block loads afresh
    case.add_block(rng, coef, 16, learned=1)
    return case


def clamp18(value):
    return max(-131072, min(131071, value))


def loud_samples(rng, count, level):
    """Clamped Gaussian samples with full-scale corners and zeros mixed in."""
    corners = ((-32768, -32768), (32767, -32768), (0, 0), (-32768, 0), (0, 0))
    samples = []
    for _ in range(count):
        if rng.random() < 0.15:
            samples.append(rng.choice(corners))
        else:
            a, b = rand_complex(rng, level)
            samples.append((clamp16(a), clamp16(b)))
    return samples


# every clamp of an intermediate result that a sample can reach; rho and R
# cannot clamp, because |y rho| stays below 46342
CLAMPS = ("forward gain", "forward output", "model gain", "error", "S", "B", "A", "eps", "E")


def make_clamps(rng):
    # Large weights, a large PA model and loud samples drive every rounded
    # intermediate into its clamp. Small steps keep the weights in range, so
    # the written-back weights are checked. Disabled slots carry values that
    # must come back unchanged.
    cfg = config(9, 3, 2, 4, 5, 7, 3)
    h = [(clamp18(a), clamp18(b)) for a, b in pa_model(rng, 40000.0)]
    case = Case(cfg, h, [rng.randint(14, 30) for _ in range(model.SLOTS)])
    stats = {}

    def coefficients(scale):
        coef = initial_coef(rng, cfg, scale)
        for slot in range(model.SLOTS):
            if not model.slot_enabled(slot, cfg):
                coef[slot] = rand_complex(rng, 40000.0)
        return [(clamp18(a), clamp18(b)) for a, b in coef]

    for scale, level, random_yc in ((3000.0, 15000, False), (30000.0, 15000, False),
                                    (300.0, 15000, True)):
        coef = coefficients(scale)
        u = loud_samples(rng, 30, level)
        yc = loud_samples(rng, 30, level) if random_yc else model.actuator_output(cfg, coef, u)
        z = loud_samples(rng, 30, level)
        case.add_raw_block(coef, u, yc, z, stats=stats)
    last = case.blocks[-1]
    u = loud_samples(rng, 30, 5000)
    yc = model.actuator_output(cfg, last["result"]["rounded"], u)
    case.add_raw_block(last["result"]["rounded"], u, yc, loud_samples(rng, 30, 5000),
                       learned=1, start_weights=last["result"]["weights"], stats=stats)
    missing = [name for name in CLAMPS if not stats.get(name)]
    require(not missing, f"clamps not reached: {missing}")
    require(not any(block["result"]["saturated"] for block in case.blocks),
            "a weight saturated, so its write-back goes unchecked")
    return case


def make_random(rng):
    order = rng.randint(1, 13)
    cfg = config(order, rng.randint(0, 7), rng.randint(0, 4), rng.randint(0, 4),
                 rng.randint(1, 7), rng.randint(1, 13), rng.randint(0, 7))
    case = plain(rng, cfg, rng.randint(6, 48), step=rng.randint(4, 14),
                 weight_scale=rng.choice((50.0, 300.0, 1000.0)),
                 model_scale=rng.choice((50.0, 300.0)))
    case.steps = [rng.randint(3, 16) for _ in range(model.SLOTS)]
    block = case.blocks[0]
    block["result"] = case.fresh_result(block)
    block["kept"] = int(not block["result"]["saturated"])
    case.gaps = 1
    return case


def make_observed(rng, ratio):
    # One tuple in ratio observed, from three offsets, then a block with no
    # tuple observed, whose set must come back unchanged.
    cfg = config(13, 3, 0, 0, 1, 13, 3)
    case = Case(cfg, pa_model(rng, 300.0), [4] * model.SLOTS)
    coef = initial_coef(rng, cfg, 300.0)
    for first in range(3):
        flags = [(n - first) % ratio == 0 for n in range(48)]
        block = case.add_block(rng, coef, 48, observed=flags)
        require(block["result"]["rounded"] != coef, "observed tuples moved no weight")
    block = case.add_block(rng, coef, 24, observed=[False] * 24)
    require(block["result"]["rounded"] == coef, "a block with no observed tuple moved a weight")
    return case


def make_observed_random(rng):
    # z is kept on the unobserved tuples, so that the engine must ignore it
    cfg = config(7, 2, 1, 1, 3, 5, 2)
    case = Case(cfg, pa_model(rng, 300.0), [4] * model.SLOTS)
    first = case.add_block(rng, initial_coef(rng, cfg, 300.0), 40,
                           observed=[rng.random() < 0.5 for _ in range(40)], keep_z=True)
    case.add_block(rng, first["result"]["rounded"], 32, learned=1,
                   start_weights=first["result"]["weights"],
                   observed=[rng.random() < 0.3 for _ in range(32)], keep_z=True)
    case.gaps = 1
    return case


def make_case(name, seed):
    rng = random.Random(seed)
    if name == "small":
        return plain(rng, config(1, 0, 0, 0, 1, 1, 0), 12)
    if name == "basic":
        return plain(rng, config(5, 2, 0, 0, 1, 5, 2), 24)
    if name == "cross":
        return plain(rng, config(7, 1, 2, 3, 3, 4, 1), 24)
    if name == "order13":
        return plain(rng, config(13, 3, 0, 0, 1, 13, 3), 40)
    if name == "full":
        return plain(rng, config(13, 7, 4, 4, 7, 13, 7), 40)
    if name == "saturate":
        return make_saturate(rng)
    if name == "keep":
        return make_keep(rng)
    if name == "reset_model":
        return make_reset_model(rng)
    if name == "steps":
        case = plain(rng, config(5, 2, 1, 0, 2, 5, 2), 32)
        case.step_check = 1
        return case
    if name == "refuse":
        return make_refuse(rng)
    if name == "clamps":
        return make_clamps(rng)
    if name == "stop":
        return make_stop(rng, STOP_TUPLES)
    if name == "stop_writeback":
        return make_stop(rng, STOP_BEAT)
    if name == "observed4":
        return make_observed(rng, 4)
    if name == "observed8":
        return make_observed(rng, 8)
    if name == "observed_random":
        return make_observed_random(rng)
    return make_random(rng)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("case", choices=CASES)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    case = make_case(args.case, args.seed)
    case.write(args.out)
    for index, block in enumerate(case.blocks):
        result = block["result"]
        print(f"{args.out}: block {index} samples {len(block['u'])} saturated "
              f"{result['saturated']} err {result['err']} ref {result['ref']} "
              f"kept {block['kept']}")


if __name__ == "__main__":
    main()
