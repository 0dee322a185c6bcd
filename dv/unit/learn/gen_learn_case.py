#!/usr/bin/env python3
# =============================================================================
# gen_learn_case.py : random learning blocks with expected results
# =============================================================================
"""Write one unit-test case of the learning engine as a text file."""

import argparse
import random

import learn_model as model


def rand_complex(rng, scale):
    return (int(rng.gauss(0, scale)), int(rng.gauss(0, scale)))


def make_case(seed, cfg, count, step, weight_scale, model_scale):
    rng = random.Random(seed)
    coef = [(0, 0)] * model.SLOTS
    coef[0] = (32768, 0)
    for slot in range(1, model.SLOTS):
        if model.slot_enabled(slot, cfg):
            coef[slot] = rand_complex(rng, weight_scale)
    h = [(0, 0)] * model.PA_SLOTS
    h[0] = (32768 + int(rng.gauss(0, 500)), int(rng.gauss(0, 500)))
    for slot in range(1, model.PA_SLOTS):
        h[slot] = rand_complex(rng, model_scale)
    steps = [step] * model.SLOTS
    u = [rand_complex(rng, 5000) for _ in range(count)]

    # captured output with the active set, then a perturbed PA as observation
    block = model.Block(cfg, h, steps, [(c[0] << 20, c[1] << 20) for c in coef])
    zero = (0, 0)

    def ufun(i):
        return u[i] if 0 <= i < count else zero

    def rows(i):
        return model.pow_rows(ufun(i))

    yc = [block.forward(ufun, rows, n) for n in range(count)]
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
        z.append((max(-32768, min(32767, int(acc[0]) + noise[0] + 300)),
                  max(-32768, min(32767, int(acc[1]) + noise[1]))))
    weights = [(c[0] << 20, c[1] << 20) for c in coef]
    result = model.run_block(cfg, h, steps, weights, u, yc, z)
    return coef, h, steps, u, yc, z, result


def write_case(path, cfg, coef, h, steps, u, yc, z, result):
    with open(path, "w") as out:
        out.write(" ".join(str(v) for v in (
            cfg["order"], cfg["memory"], cfg["lag"], cfg["lead"], cfg["cross_order"],
            cfg["pa_order"], cfg["pa_memory"], len(u), int(result["saturated"]),
            result["err"], result["ref"])) + "\n")
        for c in coef:
            out.write(f"{c[0]} {c[1]}\n")
        for c in h:
            out.write(f"{c[0]} {c[1]}\n")
        for s in steps:
            out.write(f"{s}\n")
        for a, b, c in zip(u, yc, z):
            out.write(f"{a[0]} {a[1]} {b[0]} {b[1]} {c[0]} {c[1]}\n")
        for c in result["rounded"]:
            out.write(f"{c[0]} {c[1]}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--order", type=int, default=5)
    parser.add_argument("--memory", type=int, default=2)
    parser.add_argument("--lag", type=int, default=0)
    parser.add_argument("--lead", type=int, default=0)
    parser.add_argument("--cross-order", type=int, default=1)
    parser.add_argument("--pa-order", type=int, default=5)
    parser.add_argument("--pa-memory", type=int, default=2)
    parser.add_argument("--count", type=int, default=24)
    parser.add_argument("--step", type=int, default=6)
    parser.add_argument("--weight-scale", type=float, default=300.0)
    parser.add_argument("--model-scale", type=float, default=300.0)
    args = parser.parse_args()
    cfg = {"order": args.order, "memory": args.memory, "lag": args.lag, "lead": args.lead,
           "cross_order": args.cross_order, "pa_order": args.pa_order,
           "pa_memory": args.pa_memory}
    case = make_case(args.seed, cfg, args.count, args.step, args.weight_scale, args.model_scale)
    write_case(args.out, cfg, *case)
    result = case[-1]
    print(f"{args.out}: saturated {result['saturated']} err {result['err']} ref {result['ref']}")


if __name__ == "__main__":
    main()
