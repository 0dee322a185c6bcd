# =============================================================================
# figures.py : actuator error, zero input, full-scale tone and saturation
# =============================================================================

import numpy as np

from tdpd_model import actuator, coefsets, measure, ofdm, regmap, stimulus, transmit
from tdpd_model.actuator import ActConfig

from .common import Entry, install, new_case

# Structure of the realistic predistorter fitted to the mild PA
REALISTIC = ActConfig(7, 2, 1, 1, 2)


def realistic_set(rng, rms_dbfs):
    fit = stimulus.ofdm_lines(rng, 16384, rms_dbfs).ravel() / 32768
    return coefsets.pa_inverse(fit, REALISTIC)


def model_dbc(case):
    regime = case.regime()
    result = transmit.run(case.valid, case.data, regime)
    reference = actuator.gmp_float(result.actuator_in.ravel() / 32768, regime.coef, regime.act)
    use = np.repeat(case.valid, 4)
    return measure.error_dbc(result.data.ravel()[use] / 32768, reference[use])


def dbc_case(carriers, rms_dbfs, lines):
    def builder(name, seed):
        case = new_case(name, seed, "actuator error against the float GMP, %d carrier(s) at %.0f dBFS"
                        % (len(carriers), rms_dbfs))
        rng = case.rng
        install(case, REALISTIC, realistic_set(rng, rms_dbfs))
        case.checks += ["dbc"]
        valid = np.ones(lines, bool)
        data = stimulus.ofdm_lines(rng, lines, rms_dbfs, carriers)
        case.start_stream(valid, data)
        case.end_stream()
        case.figures["input RMS"] = "%.2f dBFS" % measure.rms_dbfs(data)
        case.figures["input PAPR at 1e-4"] = "%.2f dB" % measure.papr_db(data)
        case.figures["model actuator error"] = "%.2f dBc" % model_dbc(case)
        return case
    return builder


def zero_input(name, seed):
    case = new_case(name, seed, "zero input with a full-range set at the largest structure")
    rng = case.rng
    install(case, ActConfig(13, 7, 4, 4, 7), coefsets.random_full(rng))
    lines = 4000
    valid = stimulus.gap_pattern(rng, lines, gap_probability=0.005)
    data = stimulus.with_garbage(rng, valid, np.zeros((lines, 4), complex))
    case.write(regmap.IRQ_STATUS0, 0xFFFFFFFF)
    case.start_stream(valid, data)
    case.end_stream()
    case.counter_reads = [(regmap.ACT_SAT_COUNT, "saturation")]
    return case


def full_scale_tone(name, seed):
    case = new_case(name, seed, "full-scale tones through a small set at the largest structure")
    rng = case.rng
    install(case, ActConfig(13, 7, 4, 4, 7), coefsets.random_small(rng, high_bits=9, unity_spread=512))
    lines = 12000
    samples = lines * 4
    third = samples // 3
    tone = np.concatenate([
        ofdm.tone(third, 1.0e6, amplitude=1.0),
        ofdm.tone(third, -200.0e6, amplitude=1.0, phase=0.3),
        ofdm.tone(samples - 2 * third, 368.64e6, amplitude=1.0, phase=np.pi / 4),
    ]).reshape(lines, 4)
    valid = np.ones(lines, bool)
    valid[5000:5040] = False
    data = stimulus.with_garbage(rng, valid, tone)
    case.start_stream(valid, data)
    case.end_stream()
    return case


def saturation(name, seed):
    """A set with a_00 near 1.9 and lagging cross terms, which saturates on every large sample."""
    case = new_case(name, seed, "saturating set with the saturation counter read back")
    rng = case.rng
    cfg = ActConfig(3, 0, 2, 0, 2)
    coef = np.zeros((actuator.SLOTS, 2), np.int64)
    coef[actuator.main_slot(0, 0)] = [62000, 3000]
    coef[actuator.main_slot(2, 0)] = [-4000, 1500]
    coef[actuator.lag_slot(1, 1)] = [900, -700]
    coef[actuator.lag_slot(2, 2)] = [-600, 400]
    install(case, cfg, coef)
    lines = 12000
    valid = stimulus.gap_pattern(rng, lines, gap_probability=0.002)
    data = stimulus.with_garbage(rng, valid, stimulus.ofdm_lines(rng, lines, -9.0))
    case.write(regmap.ACT_CONTROL, regmap.ACT_CLEAR_SAT)
    case.read(regmap.ACT_SAT_COUNT, 0)
    case.write(regmap.IRQ_STATUS0, 0xFFFFFFFF)
    case.start_stream(valid, data)
    case.end_stream()
    case.counter_reads = [(regmap.ACT_SAT_COUNT, "saturation")]
    return case


CASES = {
    "act_dbc_100m": Entry(dbc_case(((0.0, 3276, "64qam"),), -12.0, 65536), 3001,
                          "actuator error against the float GMP, 100 MHz carrier"),
    "act_dbc_400m": Entry(dbc_case(stimulus.FOUR_CARRIERS, -12.0, 32768), 3002,
                          "actuator error against the float GMP, four carriers over 400 MHz"),
    "zero_input": Entry(zero_input, 3003, "zero input at the largest structure"),
    "full_scale_tone": Entry(full_scale_tone, 3004, "full-scale tones"),
    "act_saturation": Entry(saturation, 3005, "saturation count read back"),
}
