#!/usr/bin/env python3
# =============================================================================
# run_scatter.py : capture scatter of a converged loop set
# =============================================================================

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "tests"))

from tdpd_model import align, obs, ofdm, plant, twin  # noqa: E402

STEPS = (4,) + (3,) * 12
CLIP_LEVEL = 23198
RMS_DBFS = -12.0
SNR_DB = 60.0
CAPTURE = 16384
# lag of the observation in the capture, 3 whole samples and 16/64
PATH_LAG = 3.25


def parse():
    p = argparse.ArgumentParser(description="System NMSE and alignment fraction of one set "
                                "over fresh captures, through the bit-exact alignment model.")
    p.add_argument("--peak-cancellation", action="store_true")
    p.add_argument("--seed", type=int, default=14)
    p.add_argument("--captures", type=int, default=40)
    p.add_argument("--window", type=int, default=4096)
    p.add_argument("--updates", type=int, default=1 << 19)
    p.add_argument("--identity", action="store_true", help="measure the identity set instead")
    return p.parse_args()


def stimulus_of(args, seed):
    if args.peak_cancellation:
        from cases.cfr_cases import papr_settings
        return twin.Stimulus(seed, RMS_DBFS, cfr=papr_settings(((0.0, 3276, "64qam"),)))
    return twin.Stimulus(seed, RMS_DBFS, clip_level=CLIP_LEVEL)


def converged_set(args, structure):
    steps = np.tile(np.array(STEPS), structure.memory + 1)
    settings = twin.LoopSettings(structure=structure, pa_structure=structure, pa_steps=steps,
                                 learn_steps=steps, target_updates=args.updates,
                                 rollback_limit=4, bank_rounding=True)
    stimulus = stimulus_of(args, args.seed)
    pa = plant.make_pa("wh")
    path = plant.ObservationPath(gain=pa.gain, reference_power=stimulus.power, snr_db=SNR_DB,
                                 seed=args.seed)
    loop = twin.Twin(settings, stimulus, pa, path)
    loop.run()
    if loop.final_set is None:
        raise SystemExit("the twin did not reach %d updates" % args.updates)
    rollbacks = sum(r.verdict == "rolled back" for r in loop.records)
    print("twin: %d rollbacks, final %.2f dB against G u" % (rollbacks, loop.records[-1].true_nmse))
    return loop.final_set


def main():
    args = parse()
    structure = twin.Structure(13, 3)
    w = twin.identity(structure) if args.identity else converged_set(args, structure)
    stimulus = stimulus_of(args, args.seed + 500)
    cfg = align.AlignConfig(window=args.window)
    path = obs.ObsSettings(pa=obs.PA_WH, delay_samples=int(PATH_LAG) + align.LEAD_IN,
                           fraction=PATH_LAG % 1, snr=SNR_DB, signal_dbfs=RMS_DBFS)
    expected = int(round(PATH_LAG * align.FRAC_ONE))

    # captures through the path and one alignment unit, whose phase hold
    # keeps the phase of the first capture as in the block
    unit = align.AlignUnit()
    figures = []
    offsets = []
    powers = []
    peaks = []
    for index in range(args.captures):
        u = stimulus.take(CAPTURE)
        y, _ = twin.actuate(u, w, structure)
        u_int = np.round(u * ofdm.FULL_SCALE)
        y_int = np.round(y * ofdm.FULL_SCALE)
        o = obs.observe(y_int, path, rng_seed=1000 + index)
        result = unit.evaluate(u_int, o, CAPTURE, cfg)
        if result.fail:
            print("capture %d: alignment failed, reason %d" % (index, result.reason))
            continue
        nmse = twin.db(result.err_energy / result.ref_energy)
        offset = result.correlation.refined - expected
        block = u[:result.correlation.block]
        power = np.mean(np.abs(block) ** 2)
        figures.append(nmse)
        offsets.append(offset)
        powers.append(10 * np.log10(power))
        peaks.append(10 * np.log10(np.max(np.abs(block) ** 2) / power))
        print("capture %2d: fraction error %+d/64, system NMSE %.2f dB, block power %.2f dB, "
              "peak %.2f dB" % (index, offset, nmse, powers[-1], peaks[-1]), flush=True)

    figures = np.array(figures)
    offsets = np.array(offsets)
    print("system NMSE: mean %.2f dB, standard deviation %.2f dB, range %.2f to %.2f dB"
          % (figures.mean(), figures.std(ddof=1), figures.min(), figures.max()))
    for value in sorted(set(offsets)):
        chosen = figures[offsets == value]
        print("fraction error %+d/64: %d captures, mean NMSE %.2f dB" % (value, chosen.size,
                                                                      chosen.mean()))
    exact = figures[offsets == 0]
    if exact.size > 1:
        print("captures with no fraction error: standard deviation %.2f dB" % exact.std(ddof=1))
    print("block power: standard deviation %.3f dB; block peak: %.2f to %.2f dB"
          % (np.std(powers, ddof=1), np.min(peaks), np.max(peaks)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
