#!/usr/bin/env python3
# =============================================================================
# gen_obs_path.py : observation path vectors from the model
# =============================================================================
"""Write the path settings, then per line the PA input beat and the expected beat."""

import argparse
import sys
from dataclasses import replace
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from tdpd_model import obs, ofdm  # noqa: E402
from tdpd_model.stream import LANES, beat_hex  # noqa: E402

LINES = 3000
QUIET = 40
BASE = obs.ObsSettings(delay_samples=262)

# R = 1 keeps the path of the earlier releases, the others sample one in R
CASES = {
    "r1_noise":  dict(pa=obs.PA_ARCTAN, fraction=0.375, gain=0.8, phase=20.0, noise_dbfs=-60.0, seed=5),
    "r2_frac":   dict(decimation=2, beat_phase=1, fraction=0.625, noise_dbfs=-55.0, seed=9),
    "r4_arctan": dict(decimation=4, beat_phase=3, pa=obs.PA_ARCTAN, pa_drive=1.4, gain=0.9,
                      phase=-35.0, noise_dbfs=-50.0, seed=17),
    "r8_wh":     dict(decimation=8, beat_phase=5, pa=obs.PA_WH, fraction=0.125, delay_samples=47,
                      noise_dbfs=-65.0, seed=33),
    "r8_short":  dict(decimation=8, beat_phase=0, delay_samples=32),
    "links":     dict(decimation=4, beat_phase=2, start_line=700, miss_line=1402, extra_line=1805,
                      noise_dbfs=-60.0, seed=3),
    "r1_links":  dict(start_line=301, miss_line=900, extra_line=-1, noise_dbfs=-60.0),
    "dead_adc":  dict(decimation=2, dead=1, noise_dbfs=-40.0),
    "silent":    dict(decimation=4, beat_phase=1, silent=1, noise_dbfs=-45.0, seed=21),
    "dead_link": dict(decimation=8, beat_phase=7, dead=2),
    "overrange": dict(decimation=4, gain=6.0, adc_bits=14),
}


def settings_of(name):
    return replace(BASE, **CASES[name])


def stimulus(seed):
    rng = np.random.default_rng(seed)
    count = (LINES - QUIET) * LANES
    data = np.zeros(LINES * LANES, complex)
    data[QUIET * LANES:] = ofdm.to_fixed(ofdm.nr_ofdm(count, rng), -12.0)
    return data


def vector_lines(settings, data):
    valid, beats = obs.path_beats(data, settings, LINES)
    # the lines that a case file gives the top-level testbench
    lines = ["set " + command.split(None, 1)[1] for command in settings.commands()]
    inputs = beat_hex(data.reshape(-1, LANES))
    outputs = beat_hex(beats)
    for n in range(LINES):
        lines.append("line 1 %s %d %s" % (inputs[n], int(valid[n]), outputs[n]))
    return lines, valid, beats


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", choices=sorted(CASES))
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    settings = settings_of(args.case)
    lines, valid, beats = vector_lines(settings, stimulus(args.seed))
    Path(args.out).write_text("\n".join(lines) + "\n")
    print("%s: R = %d, %d lines, %d valid beats, %d nonzero samples"
          % (args.case, settings.decimation, LINES, int(valid.sum()), int(np.count_nonzero(beats))))
    return 0


if __name__ == "__main__":
    sys.exit(main())
