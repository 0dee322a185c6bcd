#!/usr/bin/env python3
# =============================================================================
# gen_pachar_case.py : PA characterization unit test cases
# =============================================================================
"""Write the command file of one PA characterization unit test case.

Commands, one a line:
  C order memory                  apply the PA model order and memory
  S slot k                        write the step exponent of a slot
  W slot re im                    write a rounded coefficient
  R                               reset_model pulse
  B n gaps toggle stop cycles     block of n tuples, then n lines "yr yi zr zi [o]"
  H                               then 104 lines "re im", the expected model
  E err ref saturated             expected block sums and saturation flag
  X                               end of case
gaps and toggle are percentages of idle cycles and of foreign tuples, stop is
the number of tuples taken before a stop pulse (-1 for none), and cycles is
the bound on cycles per sample to check (0 for none). The optional field o is
the observed flag of the tuple, 1 when it is left out.
"""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
from tdpd_model import pachar as model  # noqa: E402

CASES = ("sweep", "throughput", "stream", "stop", "saturate", "corners", "observed4",
         "observed8", "observed_random")


class Writer:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.engine = model.PaChar()

    def config(self, order, memory):
        self.engine.order = order
        self.engine.memory = memory
        self.lines.append(f"C {order} {memory}")

    def step(self, slot, k):
        self.engine.set_step(slot, k)
        self.lines.append(f"S {slot} {k}")

    def write_h(self, slot, re, im):
        self.engine.write_h(slot, 0, re)
        self.engine.write_h(slot, 1, im)
        self.lines.append(f"W {slot} {re} {im}")

    def reset(self):
        self.engine.reset_model()
        self.lines.append("R")

    def block(self, tuples, gaps=0, toggle=0, stop=-1, cycles=0, observed=None):
        self.lines.append(f"B {len(tuples)} {gaps} {toggle} {stop} {cycles}")
        for index, (y, z) in enumerate(tuples):
            flag = "" if observed is None or observed[index] else " 0"
            self.lines.append(f"{y[0]} {y[1]} {z[0]} {z[1]}{flag}")
        taken = tuples if stop < 0 else tuples[:stop]
        flags = None if observed is None else list(observed[:len(taken)])
        self.engine.run_block(taken, complete=stop < 0, observed=flags)
        self.lines.append("H")
        for re, im in self.engine.exported():
            self.lines.append(f"{re} {im}")
        self.lines.append(f"E {self.engine.err_energy} {self.engine.ref_energy} "
                          f"{int(self.engine.saturated)}")

    def text(self):
        return "\n".join(self.lines + ["X"]) + "\n"


def pa_coefficients(rng, order, memory):
    """A weakly nonlinear memory polynomial PA around unity gain."""
    coef = {}
    for m in range(memory + 1):
        for p in range(order):
            scale = 0.9 if (p, m) == (0, 0) else 0.15 / (1 + p + 2 * m)
            coef[(p, m)] = scale * np.exp(2j * np.pi * rng.random()) if (p, m) != (0, 0) \
                else complex(0.9, 0.1)
    return coef


def pa_block(rng, length, order, memory, level=0.25, noise=2.0):
    y = (rng.normal(size=length) + 1j * rng.normal(size=length)) * level / np.sqrt(2)
    y = np.clip(np.round(y.real * 32768), -32768, 32767) \
        + 1j * np.clip(np.round(y.imag * 32768), -32768, 32767)
    coef = pa_coefficients(rng, min(order, 5), min(memory, 3))
    yf = y / 32768
    z = np.zeros(length, dtype=complex)
    for (p, m), c in coef.items():
        shifted = np.concatenate([np.zeros(m), yf[:length - m]])
        z += c * shifted * np.abs(shifted) ** p
    z = z * 32768 + noise * (rng.normal(size=length) + 1j * rng.normal(size=length))
    zr = np.clip(np.round(z.real), -32768, 32767)
    zi = np.clip(np.round(z.imag), -32768, 32767)
    return [((int(a.real), int(a.imag)), (int(b), int(c))) for a, b, c in zip(y, zr, zi)]


def random_steps(writer, rng, low, high):
    for slot in range(model.SLOTS):
        writer.step(slot, int(rng.integers(low, high + 1)))


def case_sweep(writer, rng):
    for order in range(1, 14):
        for memory in range(8):
            writer.config(order, memory)
            writer.reset()
            if rng.random() < 0.3:
                random_steps(writer, rng, 3, 34)
            else:
                random_steps(writer, rng, 6, 12)
            writer.block(pa_block(rng, int(rng.integers(3, 14)), order, memory),
                         gaps=int(rng.integers(0, 40)), toggle=int(rng.integers(0, 40)))


def case_throughput(writer, rng):
    for order, memory in ((13, 7), (13, 3), (5, 2), (1, 0)):
        writer.config(order, memory)
        writer.reset()
        random_steps(writer, rng, 8, 12)
        for _ in range(2):
            writer.block(pa_block(rng, 160, order, memory), cycles=48 if memory == 7 else 24)


def case_stream(writer, rng):
    writer.config(7, 3)
    writer.reset()
    random_steps(writer, rng, 7, 11)
    for index in range(6):
        writer.block(pa_block(rng, 120, 7, 3), gaps=int(rng.integers(0, 60)),
                     toggle=int(rng.integers(0, 60)))
        if index == 2:
            writer.reset()
    writer.config(9, 5)
    writer.write_h(0, 29000, -1200)
    writer.write_h(14, -700, 300)
    writer.write_h(103, 5, 7)
    writer.block(pa_block(rng, 60, 9, 5), gaps=20, toggle=30)
    writer.config(3, 1)
    writer.block(pa_block(rng, 40, 3, 1), gaps=10, toggle=10)
    writer.config(13, 7)
    writer.block(pa_block(rng, 40, 13, 7), gaps=10, toggle=10)


def case_stop(writer, rng):
    writer.config(8, 4)
    writer.reset()
    random_steps(writer, rng, 7, 11)
    writer.block(pa_block(rng, 50, 8, 4))
    writer.block(pa_block(rng, 80, 8, 4), gaps=20, toggle=20, stop=33)
    writer.block(pa_block(rng, 30, 8, 4), stop=0)
    writer.block(pa_block(rng, 30, 8, 4), stop=1)
    writer.block(pa_block(rng, 50, 8, 4), gaps=30)


def case_saturate(writer, rng):
    writer.config(1, 0)
    writer.reset()
    writer.step(0, 3)
    writer.write_h(0, 131071, -131072)
    writer.block([((256, 256), (32767, -32768))] * 6)
    writer.block([((256, 0), (-32768, 0))] * 4)
    writer.config(13, 2)
    writer.reset()
    random_steps(writer, rng, 3, 4)
    writer.block(pa_block(rng, 80, 13, 2, level=0.9, noise=3000.0))
    writer.block(pa_block(rng, 40, 13, 2, level=0.9, noise=3000.0))
    writer.reset()
    random_steps(writer, rng, 10, 12)
    writer.block(pa_block(rng, 40, 13, 2))


def case_corners(writer, rng):
    # Full-scale samples (|y| of 1 or more) and zeros, an error that clamps
    # at 17 bits, a working coefficient driven into the negative clamp, a
    # stopped block that saturates, and blocks of one sample.
    full = [((-32768, -32768), (32767, 32767)), ((32767, -32768), (-32768, 32767)),
            ((0, 0), (1200, -800)), ((-32768, 0), (0, -32768)), ((23170, 23170), (-500, 900))]
    writer.config(3, 1)
    writer.reset()
    random_steps(writer, rng, 10, 14)
    writer.block([full[int(rng.integers(len(full)))] for _ in range(24)], gaps=20, toggle=20)

    writer.config(1, 0)
    writer.reset()
    writer.step(0, 3)
    writer.write_h(0, -131072, 0)
    writer.block([((32767, 0), (32767, 0))] * 3)
    writer.write_h(0, -131000, 5)
    writer.block([((256, 0), (-32768, 0))] * 3)

    writer.block([((256, 0), (-32768, 0))] * 8, stop=2)
    writer.block([((100, -50), (90, -40))])
    writer.config(13, 7)
    writer.block([((-20000, 31000), (-19000, 29000))])
    writer.block(pa_block(rng, 9, 13, 7, level=0.8))


def decimated(tuples, ratio, first):
    """Flags of one tuple in ratio from index first, with z zero elsewhere as
    the aligned stream gives it."""
    flags = [(index - first) % ratio == 0 for index in range(len(tuples))]
    zeroed = [(y, z if flag else (0, 0)) for (y, z), flag in zip(tuples, flags)]
    return zeroed, flags


def observed_case(writer, rng, ratio):
    writer.config(13, 3)
    writer.reset()
    random_steps(writer, rng, 7, 10)
    for first in range(3):
        tuples, flags = decimated(pa_block(rng, 160, 13, 3), ratio, first)
        writer.block(tuples, cycles=24, observed=flags)
    tuples, flags = decimated(pa_block(rng, 120, 13, 3), ratio, ratio - 1)
    writer.block(tuples, gaps=30, toggle=30, observed=flags)
    tuples, flags = decimated(pa_block(rng, 80, 13, 3), ratio, 1)
    writer.block(tuples, gaps=20, toggle=20, stop=41, observed=flags)
    writer.config(7, 7)
    tuples, flags = decimated(pa_block(rng, 90, 7, 7), ratio, 2)
    writer.block(tuples, gaps=10, toggle=10, observed=flags)
    # no tuple observed: the model stays as it is
    tuples = pa_block(rng, 30, 7, 7)
    writer.block([(y, (0, 0)) for y, _ in tuples], observed=[False] * len(tuples))


def case_observed4(writer, rng):
    observed_case(writer, rng, 4)


def case_observed8(writer, rng):
    observed_case(writer, rng, 8)


def case_observed_random(writer, rng):
    # z is kept on the unobserved tuples, so that the engine must ignore it
    for order, memory in ((13, 3), (5, 2), (1, 0), (13, 7)):
        writer.config(order, memory)
        writer.reset()
        random_steps(writer, rng, 7, 11)
        for _ in range(2):
            tuples = pa_block(rng, 100, order, memory)
            flags = list(rng.random(len(tuples)) < rng.uniform(0.1, 0.9))
            writer.block(tuples, gaps=int(rng.integers(0, 40)), toggle=int(rng.integers(0, 40)),
                         observed=flags)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("case", choices=CASES)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    writer = Writer(rng)
    globals()[f"case_{args.case}"](writer, rng)
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text(writer.text())


if __name__ == "__main__":
    main()
