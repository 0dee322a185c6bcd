#!/usr/bin/env python3
# =============================================================================
# run_twin.py : float twin of the loop from a cold start
# =============================================================================

import argparse
import copy
import os
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "tests"))

from tdpd_model import envelope, etplant, obs, plant, twin  # noqa: E402

# order and memory of predistorter and PA model, as in the thesis, Section 3.2
DEFAULT_STRUCTURE = {"wh": (13, 3), "drift": (13, 3), "arctan": (13, 0), "et": (13, 3)}

DRIVE_DBFS = -12.0
ALPHA_PA = 2.0 ** -2
ALPHA_LEARN = 2.0 ** -4
PA_STEP_FLOOR = 3
LEARN_STEP_FLOOR = 4
STEP_SEED = 7
FINAL_BLOCKS = 4
# at least the 2^18 samples of the measurement window of a closed-loop case
FITTED_BLOCKS = 17
CLIP_LEVEL = 23198
# step exponents of the loop cases at R = 1 and of the learning engine at R = 4
LOOP_STEPS = (4,) + (3,) * 12
DECIMATED_LEARN_STEPS = (2,) + (1,) * 12


def parse():
    p = argparse.ArgumentParser(description=__doc__)
    p.add_argument("--pa", choices=["wh", "arctan", "drift", "et"], default="wh",
                   help="et is the Wiener-Hammerstein PA on a tracked supply")
    p.add_argument("--order", type=int)
    p.add_argument("--memory", type=int)
    p.add_argument("--rms", type=float, default=DRIVE_DBFS, help="drive in dBFS RMS")
    p.add_argument("--clip", type=int, default=CLIP_LEVEL, help="CFR hard clip level in 16-bit units, 0 for none")
    p.add_argument("--peak-cancellation", action="store_true",
                   help="both CFR stages and the clip of the 100 MHz PAPR case instead of the clip alone")
    p.add_argument("--snr", type=float, default=60.0, help="observation SNR in dB, 0 for none")
    p.add_argument("--adc-bits", type=int, default=plant.ADC_BITS, help="0 for no ADC")
    p.add_argument("--block", type=int, default=twin.BLOCK_MAX)
    p.add_argument("--updates", type=int, default=1 << 19)
    p.add_argument("--seed", type=int, default=1)
    p.add_argument("--alpha-pa", type=float, default=ALPHA_PA)
    p.add_argument("--alpha-learn", type=float, default=ALPHA_LEARN)
    p.add_argument("--pa-steps", help="comma-separated exponents, one per order")
    p.add_argument("--learn-steps", help="comma-separated exponents, one per order")
    p.add_argument("--form", choices=["regrouped", "direct"], default="regrouped")
    p.add_argument("--delay", type=int, default=4)
    p.add_argument("--tail", choices=["flush", "drop"], default="flush")
    p.add_argument("--pa-limit", type=float, default=-25.0)
    p.add_argument("--margin", type=float, default=1.0, help="divergence margin in dB")
    p.add_argument("--recheck", type=float, default=6.0,
                   help="recheck margin in dB over the verdict level, 0 for none")
    p.add_argument("--accept-level", type=float, default=-128.0,
                   help="NMSE in dB at or below which a set is always accepted")
    p.add_argument("--decimation", type=int, choices=plant.DECIMATIONS, default=1,
                   help="observation ADC at 1474.56/R Msps, the error formed at one tuple in R")
    p.add_argument("--sample-phase", type=int, default=0,
                   help="block position of the first observed tuple, 0 to R - 1")
    p.add_argument("--lag", type=int, default=16,
                   help="fraction of the observation delay in 1/64 sample, taken up by the "
                   "Farrow on u and y_c when R > 1")
    p.add_argument("--farrow", action="store_true",
                   help="Farrow error on u and y_c and the learning difference term it leaves "
                   "at the start of a block, with the final set")
    p.add_argument("--aligned-path", action="store_true",
                   help="observe through the testbench path model and the bit-exact alignment")
    p.add_argument("--obs-seed", type=int, help="seed of the observation noise, the seed plus 1000 if not given")
    p.add_argument("--rollback-limit", type=int, default=0, help="0 disables the limit")
    p.add_argument("--round-bank", action="store_true",
                   help="the actuator uses the 18-bit rounded set")
    p.add_argument("--round-working", action="store_true",
                   help="every learning block starts from the 18-bit rounded set")
    p.add_argument("--verdict", choices=["level", "best"], default="level",
                   help="reference of the verdict: the supervisor's level and best, or best alone")
    p.add_argument("--fraction-errors",
                   help="comma-separated alignment errors in 1/64 sample, one drawn per capture")
    p.add_argument("--spread", type=int, default=0,
                   help="system NMSE of the final set over this many further captures")
    p.add_argument("--drift-at", type=int, default=12, help="capture at which the drifting PA steps")
    p.add_argument("--drift-gain", type=float, default=-1.0, help="gain step of the drifting PA in dB")
    p.add_argument("--drift-phase", type=float, default=20.0, help="phase step in degrees")
    p.add_argument("--drift-ampm", type=float, default=10.0,
                   help="AM/PM step in degrees at full scale, in proportion to |y|^2")
    design = etplant.Design()
    p.add_argument("--et-floor", type=float, default=design.floor,
                   help="lowest supply of the shaping table in volts")
    p.add_argument("--et-knee", type=float, default=design.knee,
                   help="magnitude at which the supply reaches its highest voltage, "
                   "over the clip level")
    p.add_argument("--et-nominal", type=float, default=design.pa.nominal,
                   help="supply in volts at which the PA is the thesis's")
    p.add_argument("--et-delay", type=int,
                   help="ENV_DELAY in 1/64 sample, compensating if not given")
    p.add_argument("--et-bandwidth", type=float, default=design.modulator.bandwidth / 1e6,
                   help="modulator bandwidth in MHz")
    p.add_argument("--et-lag", type=float, default=design.modulator.delay,
                   help="modulator delay in samples after its filter")
    p.add_argument("--et-phase", type=float, default=design.pa.phase_deg,
                   help="PA phase turn in degrees per unit of supply below nominal")
    p.add_argument("--acpr", action="store_true",
                   help="adjacent-channel power at the PA output of the identity and the final set")
    p.add_argument("--max-cycles", type=int, default=200)
    p.add_argument("--expect", type=float, help="exit 1 unless the final NMSE is at or below this")
    p.add_argument("--check", action="store_true", help="run the self-checks of the twin and exit")
    return p.parse_args()


# -----------------------------------------------------------------------------
# Self-checks of the twin
# -----------------------------------------------------------------------------
def spec_learn(w, h, structure, pa_structure, mu, u, yc, z, lag, observed=None):
    """The learning loop written out term by term, for checking twin.Learn."""
    count = u.size
    depth = pa_structure.memory
    order = pa_structure.order
    hm = h.reshape(depth + 1, order)
    phi_u = twin.basis(u, structure)
    w = w.copy()
    yw = np.zeros(count, complex)
    beta = np.zeros((count, depth + 1), complex)

    def model(x, n):
        total = 0j
        for m in range(depth + 1):
            if n - m >= 0:
                v = x[n - m]
                total += sum(hm[m, p] * v * abs(v) ** p for p in range(order))
        return total

    for i in range(count + depth + lag):
        if i < count:
            y = phi_u[i] @ w
            y = complex(min(max(y.real, -1.0), 1.0 - 2.0 ** -15),
                        min(max(y.imag, -1.0), 1.0 - 2.0 ** -15))
            yw[i] = y
            e = u[i] - z[i] - (model(yw, i) - model(yc, i))
            if observed is not None and not observed[i]:
                e = 0
            for r in range(depth + 1):
                if i - r < 0:
                    continue
                v = yw[i - r]
                a = sum(k * hm[r, k] * abs(v) ** (k - 2) * v * v for k in range(2, order))
                if order > 1 and v != 0:
                    a += hm[r, 1] * v * v / abs(v)
                b = sum((k + 2) * np.conj(hm[r, k]) * abs(v) ** k for k in range(order))
                beta[i, r] = np.conj(e) * a + e * b
        m = i - depth - lag
        if 0 <= m < count:
            eps = sum(beta[m + r, r] for r in range(depth + 1) if m + r < count)
            w += mu * eps * np.conj(phi_u[m])
    return w


def self_check():
    failures = []
    passes = []

    def check(ok, text):
        print("  %s %s" % ("pass" if ok else "FAIL", text))
        (passes if ok else failures).append(text)

    rng = np.random.default_rng(11)

    def noise(count, rms):
        return rms * (rng.standard_normal(count) + 1j * rng.standard_normal(count)) / np.sqrt(2)

    # plant against the thesis's difference equations, across call boundaries
    x = noise(3000, 0.3)
    fast = plant.WienerHammersteinPa()
    slow = plant.WienerHammersteinPa()
    out = np.concatenate([fast.run(x[:1111]), fast.run(x[1111:])])
    error = np.max(np.abs(out - slow.run_reference(x)))
    check(error < 1e-12, "Wiener-Hammerstein PA equals equations 3.2 and 3.3 (%.1e)" % error)
    for kind, code in (("arctan", obs.PA_ARCTAN), ("wh", obs.PA_WH)):
        pa = plant.make_pa(kind)
        path = obs.PaModel(kind=code)
        re, im = path.run(x.real, x.imag)
        error = np.max(np.abs(pa.run(x) / pa.gain - (re + 1j * im)))
        check(error < 1e-12, "%s PA equals the testbench path model (%.1e)" % (kind, error))
    small = plant.ArctanPa().run(np.array([1e-6]))[0] / 1e-6
    expected = plant.GAMMA1 * plant.ZETA1 + plant.GAMMA2 * plant.ZETA2
    check(abs(small - expected) < 1e-6, "arctangent PA small-signal gain %.4f%+.4fj" % (small.real, small.imag))

    # ET plant: the supply-dependent PA at its nominal supply is the
    # Wiener-Hammerstein PA, its small-signal gain turns with the supply
    # alone, and the modulator equals its difference equations
    design = etplant.Design()
    nominal = np.full(x.size, design.pa.nominal)
    tracked = plant.SupplyWienerHammersteinPa(design.pa)
    out = np.concatenate([tracked.run(x[:1111], nominal[:1111]),
                          tracked.run(x[1111:], nominal[1111:])])
    error = np.max(np.abs(out - plant.WienerHammersteinPa().run(x)))
    check(error < 1e-12, "tracked PA at the nominal supply equals the Wiener-Hammerstein PA (%.1e)"
          % error)
    s = 0.4
    supply = np.array([s * design.pa.nominal])
    small = plant.supply_nl(np.array([1e-7]), supply, design.pa)[0] / 1e-7
    turn = np.exp(1j * np.deg2rad(design.pa.phase_deg) * (1 - s))
    error = abs(small - expected * turn)
    check(error < 1e-5, "tracked PA small-signal gain at 0.4 of the nominal supply (%.1e)" % error)
    codes = np.random.default_rng(12).integers(0, etplant.CODE_MAX + 1, 3000)
    fast = etplant.Modulator(design.modulator)
    slow = etplant.Modulator(design.modulator)
    out = np.concatenate([fast.run(codes[:777]), fast.run(codes[777:])])
    error = np.max(np.abs(out - slow.run_reference(codes)))
    check(error < 1e-9, "modulator equals its difference equations (%.1e V)" % error)
    settings = etplant.build(design, 23198)
    m = np.arange(etplant.SEGMENTS) / etplant.SEGMENTS
    knee = design.knee * 23198 / etplant.FULL_SCALE
    m_v = design.modulator
    rise = (m_v.vmax ** 2 - design.floor ** 2) * np.minimum(m / knee, 1) ** 2
    volts = np.sqrt(design.floor ** 2 + rise)
    values = np.array([envelope.word_parts(word)[0] for word in settings.regime.table])
    error = np.max(np.abs(m_v.volts(values) - volts))
    check(error < 0.5 * (m_v.vmax - m_v.vmin) / etplant.CODE_MAX,
          "shaping table holds the tracking curve at every segment start (%.1e V)" % error)

    # learning step against the gradient of the model cost by finite differences
    structure = twin.Structure(5, 2)
    pa_structure = twin.Structure(4, 2)
    u = noise(40, 0.3)
    w = twin.identity(structure) + noise(structure.size, 0.03)
    h = noise(pa_structure.size, 0.07)
    h[0] += 1.2
    phi_u = twin.basis(u, structure)

    def cost(weights):
        model = twin.basis(phi_u @ weights, pa_structure) @ h
        return np.sum(np.abs(u - model) ** 2)

    yc = phi_u @ w
    z = twin.basis(yc, pa_structure) @ h
    gradient = np.zeros(structure.size, complex)
    delta = 1e-7
    for i in range(structure.size):
        d = np.zeros(structure.size, complex)
        d[i] = delta
        gradient[i] = (cost(w + d) - cost(w - d) + 1j * (cost(w + 1j * d) - cost(w - 1j * d))) / (2 * delta)
    kappa = 28
    for form in ("regrouped", "direct"):
        engine = twin.Learn(structure, np.full(structure.size, kappa), twin.LearnSettings(form=form))
        moved = engine.run_block(w, h, pa_structure, u, yc, z)[0]
        error = np.max(np.abs((moved - w) * 2.0 ** kappa + gradient)) / np.max(np.abs(gradient))
        check(error < 1e-5, "%s update is the negative model-cost gradient (%.1e)" % (form, error))

    # schedule and tail against the loop written out term by term
    u = noise(200, 0.35)
    yc = twin.basis(u, structure) @ w
    z = twin.basis(yc, pa_structure) @ h + noise(200, 0.01)
    steps = np.full(structure.size, 3)
    engine = twin.Learn(structure, steps)
    moved, updates = engine.run_block(w, h, pa_structure, u, yc, z)[:2]
    reference = spec_learn(w, h, structure, pa_structure, 2.0 ** -3, u, yc, z, 4)
    error = np.max(np.abs(moved - reference))
    check(error < 1e-12 and updates == u.size,
          "regrouped update with a lag of 4 equals the written-out loop (%.1e, %d updates)"
          % (error, updates))

    # decimated observation: every engine sees every tuple, the error only where observed
    observed = (np.arange(u.size) - 1) % 4 == 0
    moved, updates = engine.run_block(w, h, pa_structure, u, yc, z, observed=observed)[:2]
    reference = spec_learn(w, h, structure, pa_structure, 2.0 ** -3, u, yc, z, 4, observed)
    error = np.max(np.abs(moved - reference))
    check(error < 1e-12 and updates == u.size,
          "update at R = 4, phase 1, equals the written-out loop with e zero where unobserved "
          "(%.1e, %d updates)" % (error, updates))
    every = engine.run_block(w, h, pa_structure, u, yc, z, observed=np.ones(u.size, bool))[0]
    plain = engine.run_block(w, h, pa_structure, u, yc, z)[0]
    check(np.array_equal(every, plain), "update with every tuple observed equals the plain update")

    # Farrow against the exact delay, in the band of the alignment unit's table
    n = np.arange(2048)
    worst = -np.inf
    for lag in range(64):
        for f in (0.05, 0.2):
            x = np.exp(2j * np.pi * f * n)
            moved = twin.farrow(x, lag)[64:-64]
            exact = np.exp(2j * np.pi * f * (n - lag / 64.0))[64:-64]
            worst = max(worst, twin.db(np.mean(np.abs(moved - exact) ** 2)))
    check(worst < -57, "Farrow moves a tone at 0.05 and 0.2 fs by lag / 64 for every lag, "
          "worst error %.1f dB" % worst)

    # decimated path: exact instants at one position in four, quantized there alone
    x = sum(0.2 * np.exp(2j * np.pi * (f * n + f)) for f in (0.013, -0.17, 0.41))
    path = plant.ObservationPath(gain=1.0, reference_power=0.1, bits=0, decimation=4, phase=3,
                                 lag=37)
    block = slice(64, 64 + 1024)
    z, flags, _ = path.observe_decimated(x, block)
    exact = sum(0.2 * np.exp(2j * np.pi * (f * (n - 37 / 64.0) + f)) for f in (0.013, -0.17, 0.41))
    error = np.max(np.abs(z[flags] - exact[block][flags]))
    positions = np.flatnonzero(flags)
    check(error < 1e-5 and np.all(z[~flags] == 0) and positions[0] == 3
          and np.all(np.diff(positions) == 4),
          "R = 4 observation is the signal at its instants up to 0.41 fs (%.1e), zero between"
          % error)
    path = plant.ObservationPath(gain=1.0, reference_power=0.1, decimation=2)
    loud = np.full(n.size, 1.5 + 0j)
    _, _, overrange = path.observe_decimated(loud, block)
    check(overrange == 512, "overrange counts the observed samples alone (%d of 1024)" % overrange)

    # PA characterization identifies a memory polynomial
    pa_structure = twin.Structure(3, 1)
    truth = np.array([1.2 - 0.1j, -0.2 + 0.05j, -0.3j, 0.1, 0.05j, 0.02])
    steps = twin.normalized_steps(noise(40000, 0.5), pa_structure, 0.5, (0, 34))
    engine = twin.PaChar(pa_structure, steps)
    for _ in range(12):
        y = noise(4000, 0.5)
        err, ref, _ = engine.run_block(y, twin.basis(y, pa_structure) @ truth)
    error = np.max(np.abs(engine.h - truth))
    check(twin.db(err / ref) < -60 and error < 1e-2,
          "PA model NMSE %.1f dB, largest coefficient error %.1e" % (twin.db(err / ref), error))
    engine.reset()
    # as many updates as above, from four times the tuples
    observed = np.arange(4000) % 4 == 0
    for _ in range(48):
        y = noise(4000, 0.5)
        target = twin.basis(y, pa_structure) @ truth
        err, ref, _ = engine.run_block(y, np.where(observed, target, 0), observed)
    error = np.max(np.abs(engine.h - truth))
    check(twin.db(err / ref) < -60 and error < 1e-2,
          "PA model at R = 4 NMSE %.1f dB, largest coefficient error %.1e"
          % (twin.db(err / ref), error))

    # short decimated loop from a cold start
    start = time.time()
    structure = twin.Structure(13, 3)
    stimulus = twin.Stimulus(1, DRIVE_DBFS, CLIP_LEVEL)
    pa = plant.make_pa("wh")
    path = plant.ObservationPath(gain=pa.gain, reference_power=stimulus.power, snr_db=60.0,
                                 seed=1001, decimation=4, phase=1, lag=16)
    settings = twin.LoopSettings(structure=structure, pa_structure=structure,
                                 pa_steps=np.tile(LOOP_STEPS, 4),
                                 learn_steps=np.tile(DECIMATED_LEARN_STEPS, 4),
                                 target_updates=4 * twin.BLOCK_MAX, bank_rounding=True)
    loop = twin.Twin(settings, stimulus, pa, path)
    records = loop.run()
    final = records[-1]
    check(loop.final_set is not None and final.true_nmse < -40,
          "R = 4 loop, 4 commits from a cold start: %.2f dB against G u, %.2f dB over the "
          "observed tuples (%.1f s)" % (final.true_nmse, final.system_nmse, time.time() - start))

    print("%d passed, %d failed" % (len(passes), len(failures)))
    return 1 if failures else 0


def envelope_top(table):
    from tdpd_model import envelope

    return max(sum(envelope.word_parts(word)) for word in table)


def block_acpr(loop, weights, blocks):
    """Worse adjacent channel against the carrier, Welch PSDs of each block averaged.

    Blocks that hold the join of two chunks of the stimulus are skipped.
    Returns the figure at the PA output and at the actuator input, in dBc.
    """
    from scipy.signal import welch

    from tdpd_model import loopcheck

    totals = [0.0, 0.0]
    taken = 0
    while taken < blocks:
        first = loop.stimulus.taken
        cap = twin.capture(loop.stimulus, weights, loop.settings.structure, loop.pa, loop.path,
                           loop.settings.block)
        # the step between two chunks of the stimulus spreads the input's own spectrum
        if loop.stimulus.joins(first, loop.stimulus.taken - 1):
            continue
        taken += 1
        for index, signal in enumerate((cap.d, cap.u)):
            freq, psd = welch(signal, fs=loopcheck.SAMPLE_RATE, window="hann",
                              nperseg=loopcheck.WELCH_SEGMENT, return_onesided=False,
                              detrend=False)
            totals[index] = totals[index] + psd
    half = loopcheck.CARRIER_WIDTH / 2
    spacing = loopcheck.CHANNEL_SPACING
    figures = []
    for total in totals:
        main = total[np.abs(freq) < half].sum()
        upper = total[(freq > spacing - half) & (freq < spacing + half)].sum()
        lower = total[(freq > -spacing - half) & (freq < -spacing + half)].sum()
        figures.append(twin.db(max(upper, lower) / main))
    return figures


def farrow_report(loop, decimation, phase):
    """Farrow error on u and y_c, and the difference term it leaves at the start of a block.

    The figures are taken on one fresh block with the final set, against
    the exact delay of plant.fractional_delay, over every tuple and over
    the observed ones. The difference term is the PA model (the engine's
    last h) on the recomputed actuator output of the moved u less the model
    on the moved y_c, which the learning engine's error carries while the
    weights are still those of y_c.
    """
    st = loop.settings
    margin = plant.INSTANT_TAPS
    raw = loop.stimulus.take(twin.WARM_UP + st.block + margin)
    yc, _ = twin.actuate(raw, loop.active, st.structure)
    block = slice(twin.WARM_UP, twin.WARM_UP + st.block)
    observed = (np.arange(st.block) - phase) % decimation == 0
    h = loop.pachar.h
    print("Farrow error against the exact delay, dB of the signal power; difference term "
          "against |u|^2 at the start of a block")
    print("%8s %10s %10s %10s %10s %10s" % ("fraction", "u", "u obs", "y_c", "y_c obs",
                                            "difference"))
    worst = [-np.inf] * 5
    for lag in range(0, 64, 4):
        row = []
        moved = {}
        for name, x in (("u", raw), ("yc", yc)):
            exact = plant.fractional_delay(x, lag / 64.0)[block]
            moved[name] = twin.farrow(x, lag)[block]
            error = np.abs(moved[name] - exact) ** 2
            power = np.abs(exact) ** 2
            row += [twin.db(error.sum() / power.sum()),
                    twin.db(error[observed].sum() / power[observed].sum())]
        # y_w from the moved u with the weights of y_c, against the moved y_c
        yw, _ = twin.actuate(moved["u"], loop.active, st.structure)
        difference = twin.basis(yw, st.pa_structure) @ h - twin.basis(moved["yc"],
                                                                      st.pa_structure) @ h
        # the first tuples also see the zero history of the block
        kept = observed.copy()
        kept[:st.pa_structure.memory + 8] = False
        row.append(twin.db(np.sum(np.abs(difference[kept]) ** 2)
                           / np.sum(np.abs(moved["u"][kept]) ** 2)))
        worst = [max(a, b) for a, b in zip(worst, row)]
        print("%8d %10.2f %10.2f %10.2f %10.2f %10.2f" % ((lag,) + tuple(row)))
    print("%8s %10.2f %10.2f %10.2f %10.2f %10.2f" % (("worst",) + tuple(worst)))


def step_vector(text, structure):
    per_order = [int(v) for v in text.split(",")]
    if len(per_order) != structure.order:
        raise SystemExit("need %d step exponents" % structure.order)
    return np.tile(per_order, structure.memory + 1)


def main():
    args = parse()
    if args.check:
        return self_check()
    order, memory = DEFAULT_STRUCTURE[args.pa]
    structure = twin.Structure(args.order or order,
                               memory if args.memory is None else args.memory)
    pa_structure = structure

    # steps from the statistics of a separate stretch of the same stimulus
    clip = args.clip or None
    cfr_config = None
    if args.peak_cancellation:
        from cases.cfr_cases import papr_settings
        cfr_config = papr_settings(((0.0, 3276, "64qam"),))
        clip = None
    probe = twin.Stimulus(STEP_SEED, args.rms, clip, cfr=cfr_config).take(1 << 17)
    if args.pa_steps:
        pa_steps = step_vector(args.pa_steps, pa_structure)
    else:
        pa_steps = twin.normalized_steps(probe, pa_structure, args.alpha_pa,
                                         (PA_STEP_FLOOR, twin.PA_STEP_RANGE[1]))
    if args.learn_steps:
        learn_steps = step_vector(args.learn_steps, structure)
    else:
        learn_steps = twin.normalized_steps(probe, structure, args.alpha_learn,
                                            (LEARN_STEP_FLOOR, twin.LEARN_STEP_RANGE[1]))

    cycles = args.max_cycles
    errors = tuple(int(v) / 64 for v in args.fraction_errors.split(",")) \
        if args.fraction_errors else ()
    stimulus = twin.Stimulus(args.seed, args.rms, clip, cfr=cfr_config)
    if args.pa == "et":
        design = etplant.Design(
            floor=args.et_floor, knee=args.et_knee, delay=args.et_delay,
            modulator=etplant.ModulatorSettings(bandwidth=args.et_bandwidth * 1e6,
                                                delay=args.et_lag),
            pa=plant.SupplyPaSettings(nominal=args.et_nominal, phase_deg=args.et_phase))
        et_settings = etplant.build(design, stimulus.envelope_level)
        pa = etplant.EtPlant(et_settings)
        if args.aligned_path:
            raise SystemExit("the aligned path has no supply-tracked PA")
    else:
        pa = plant.make_pa(args.pa, step_at=args.drift_at * (args.block + twin.WARM_UP),
                           gain_db=args.drift_gain, phase_deg=args.drift_phase,
                           ampm_deg=args.drift_ampm)
    path = plant.ObservationPath(gain=pa.gain, reference_power=stimulus.power,
                                 snr_db=args.snr if args.snr > 0 else None,
                                 bits=args.adc_bits,
                                 seed=args.seed + 1000 if args.obs_seed is None else args.obs_seed,
                                 delay_errors=errors, decimation=args.decimation,
                                 phase=args.sample_phase, lag=args.lag)
    if args.aligned_path:
        if args.decimation > 1:
            raise SystemExit("the aligned path has no decimated observation")
        path = twin.AlignedPath(args.pa, args.rms, args.snr, path.seed)
    settings = twin.LoopSettings(
        structure=structure, pa_structure=pa_structure, pa_steps=pa_steps,
        learn_steps=learn_steps, block=args.block, target_updates=args.updates,
        pa_limit_db=args.pa_limit, margin_db=args.margin, rollback_limit=args.rollback_limit,
        max_cycles=cycles, bank_rounding=args.round_bank, working_rounding=args.round_working,
        verdict=args.verdict, recheck_db=args.recheck, accept_db=args.accept_level,
        learn=twin.LearnSettings(form=args.form, delay=args.delay, tail=args.tail))

    print("PA %s, order %d, memory %d, drive %.1f dBFS RMS, SNR %s, ADC %s bits, block %d"
          % (args.pa, structure.order, structure.memory, args.rms,
             "%g dB" % args.snr if args.snr > 0 else "none", args.adc_bits or "no", args.block))
    print("PA step exponents    %s" % " ".join(str(v) for v in pa_steps[:structure.order]))
    print("learn step exponents %s" % " ".join(str(v) for v in learn_steps[:structure.order]))
    print("update form %s, delay %d, tail %s" % (args.form, args.delay, args.tail))
    if args.decimation > 1:
        print("observation at one tuple in %d, phase %d, fraction %d/64 sample on u and y_c"
              % (args.decimation, args.sample_phase, args.lag))
    if args.pa == "et":
        env = et_settings.regime.env
        print("ET: table codes %d at zero to %d, ENV_DELAY %d, modulator %.0f MHz and %.3f "
              "samples (%.3f in all)"
              % (env.floor, envelope_top(et_settings.regime.table), env.delay,
                 et_settings.modulator.bandwidth / 1e6, et_settings.modulator.delay,
                 et_settings.modulator.group_delay))
    print("NMSE in dB of the set on air against the observation (system) and against G u")
    print("(true), PA model NMSE of the pass, learning updates committed before the capture")
    print("%5s  %-16s %9s %9s %9s %8s  %s" % ("cycle", "pass", "system", "true", "PA", "updates",
                                            "verdict"))

    def show(r):
        pa_text = "%9.2f" % r.pa_nmse if np.isfinite(r.pa_nmse) else "%9s" % "-"
        extra = ""
        if r.act_saturations:
            extra += " sat %d" % r.act_saturations
        if r.overrange:
            extra += " over %d" % r.overrange
        print("%5d  %-16s %9.2f %9.2f %s %8d  %s%s" % (r.cycle, r.kind, r.system_nmse,
                                                     r.true_nmse, pa_text, r.updates,
                                                     r.verdict, extra), flush=True)

    start = time.time()
    loop = twin.Twin(settings, stimulus, pa, path)
    records = loop.run(show)
    elapsed = time.time() - start

    final = records[-1]
    learned = [r for r in records if r.kind == "learn"]
    print("learn passes %d, rollbacks %d, rechecks %d, characterize passes %d"
          % (len(learned), sum(r.verdict == "rolled back" for r in records),
             sum(r.verdict == "recheck" for r in records),
             sum(r.kind == "char" for r in records)))
    if loop.final_set is None:
        print("FAIL: the loop ended after %d updates without reaching %d%s"
              % (final.updates, args.updates, " (rollback limit)" if loop.stopped else ""))
        return 1
    fresh, worst = loop.evaluate(loop.active, FINAL_BLOCKS)
    print("final: %d updates, system NMSE %.2f dB, NMSE against G times the input %.2f dB"
          % (final.updates, final.system_nmse, final.true_nmse))
    print("set on air after the verdict, %d further blocks: %.2f dB, worst block %.2f dB"
          % (FINAL_BLOCKS, fresh, worst))
    if args.spread:
        figures = loop.spread(loop.final_set, args.spread)
        print("system NMSE of the final set over %d captures: mean %.2f dB, standard deviation "
              "%.2f dB, range %.2f to %.2f dB" % (args.spread, np.mean(figures),
                                                  np.std(figures, ddof=1), np.min(figures),
                                                  np.max(figures)))
    if args.aligned_path:
        from tdpd_model.loopcheck import aligned_nmse
        segments = []
        for _ in range(FITTED_BLOCKS):
            cap = twin.capture(loop.stimulus, loop.active, structure, loop.pa, path, args.block)
            segments.append((cap.u, cap.d))
        fitted, delay = aligned_nmse(segments)
        print("set on air after the verdict, %d further blocks, phase and delay fitted: %.2f dB "
              "at %+.4f sample" % (FITTED_BLOCKS, fitted, delay))
        values, counts = np.unique(path.refined, return_counts=True)
        print("refined delays in 1/64 sample: %s" % ", ".join("%d (%d)" % pair
                                                         for pair in zip(values, counts)))
    if args.farrow:
        farrow_report(loop, args.decimation, args.sample_phase)
    if args.acpr:
        # both sets on the same fresh blocks, so that the input's own ACPR cancels
        stimulus = copy.deepcopy(loop.stimulus)
        before, carrier = block_acpr(loop, twin.identity(structure), FITTED_BLOCKS)
        loop.stimulus = stimulus
        after, _ = block_acpr(loop, loop.active, FITTED_BLOCKS)
        print("ACPR at the PA output over %d fresh blocks: %.2f dBc with the identity set, "
              "%.2f dBc with the final set, improvement %.2f dB; %.2f dBc at the actuator input"
              % (FITTED_BLOCKS, before, after, before - after, carrier))
    print("run time %.1f s" % elapsed)
    if args.expect is not None:
        reached = final.true_nmse <= args.expect
        print("%s: final NMSE %.2f dB against the limit %.2f dB"
              % ("PASS" if reached else "FAIL", final.true_nmse, args.expect))
        return 0 if reached else 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
