#!/usr/bin/env python3
# =============================================================================
# gen_twin_set.py : learned coefficient set from the float twin
# =============================================================================
"""Run the float twin of the loop on the Wiener-Hammerstein PA and write the
set on air at the end, rounded to the 18-bit slot format, one slot a line."""

import argparse
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import run_twin  # noqa: E402
from tdpd_model import actuator, plant, twin  # noqa: E402


def learned_set(order, memory, updates, seed):
    structure = twin.Structure(order, memory)
    clip = run_twin.CLIP_LEVEL
    probe = twin.Stimulus(run_twin.STEP_SEED, run_twin.DRIVE_DBFS, clip).take(1 << 17)
    pa_steps = twin.normalized_steps(probe, structure, run_twin.ALPHA_PA,
                                     (run_twin.PA_STEP_FLOOR, twin.PA_STEP_RANGE[1]))
    learn_steps = twin.normalized_steps(probe, structure, run_twin.ALPHA_LEARN,
                                        (run_twin.LEARN_STEP_FLOOR, twin.LEARN_STEP_RANGE[1]))
    stimulus = twin.Stimulus(seed, run_twin.DRIVE_DBFS, clip)
    pa = plant.make_pa("wh")
    path = plant.ObservationPath(gain=pa.gain, reference_power=stimulus.power, snr_db=60.0,
                                 bits=plant.ADC_BITS, seed=seed + 1000)
    settings = twin.LoopSettings(
        structure=structure, pa_structure=structure, pa_steps=pa_steps, learn_steps=learn_steps,
        block=twin.BLOCK_MAX, target_updates=updates, pa_limit_db=-25.0, margin_db=1.0,
        rollback_limit=0, max_cycles=200, bank_rounding=False, recheck_db=0.0,
        learn=twin.LearnSettings())
    loop = twin.Twin(settings, stimulus, pa, path)
    records = loop.run()
    final = loop.final_set if loop.final_set is not None else loop.active
    return structure.to_slots(final), records[-1].true_nmse


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--memory", type=int, required=True)
    parser.add_argument("--order", type=int, default=13)
    parser.add_argument("--updates", type=int, default=1 << 19)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    values, nmse = learned_set(args.order, args.memory, args.updates, args.seed)
    coef = actuator.quantize_values(values)
    with open(args.out, "w") as handle:
        handle.write("# float twin, Wiener-Hammerstein PA, order %d, memory %d, %d updates, "
                     "seed %d, NMSE %.2f dB\n" % (args.order, args.memory, args.updates,
                                                  args.seed, nmse))
        for slot, (re, im) in enumerate(coef):
            handle.write("%3d %7d %7d\n" % (slot, re, im))
    return 0


if __name__ == "__main__":
    sys.exit(main())
