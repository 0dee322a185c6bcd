# =============================================================================
# selftest_env.py : checks of the envelope model against itself
# =============================================================================

import json
import os
import subprocess
import sys
import tempfile
from decimal import Decimal, getcontext

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

from tdpd_model import envcheck, envelope, ofdm, regmap, stimulus  # noqa: E402
from tdpd_model.cfr import CfrConfig, cfr_front  # noqa: E402
from tdpd_model.envelope import (CODE_MAX, FIR_ONE, EnvConfig, EnvRegime, EnvSchedule,  # noqa: E402
                                 Reset)
from tdpd_model.stream import LANES  # noqa: E402

LOWPASS = (0x3D7A, 0x3552, 0x21CB, 0x0DA6, 0x0129, -0x298, -0x1B5, -0x5C)
ROOT_BOUND = 2.0
ACCURACY_LIMIT = 3.0


def single(regime, v, first_line=0, exact=False):
    return envelope.run(v, EnvSchedule(regimes=[regime]), first_line=first_line, exact=exact)


def random_v(rng, lines, bits=16):
    return ofdm.uniform(lines * LANES, rng, bits=bits).reshape(lines, LANES)


def detrough(low=6000, knee=0.2):
    u = np.arange(envelope.SEGMENTS + 1) / envelope.SEGMENTS
    curve = (np.sqrt(knee * knee + u * u) - knee) / (np.sqrt(knee * knee + 1) - knee)
    return envelope.table_from_points(low + (CODE_MAX - low) * curve)


# -----------------------------------------------------------------------------
# Constant tables
# -----------------------------------------------------------------------------
def tables(check):
    print("envelope tables")
    getcontext().prec = 60
    root = [int((Decimal(2) ** 20 * (Decimal(j) / 512).sqrt() + Decimal("0.5")).to_integral_value(
        rounding="ROUND_FLOOR")) for j in range(envelope.ROOT_FIRST, envelope.ROOT_LAST + 1)]
    check(envelope.ROOT_TABLE.tolist() == root, "square-root table equals round(2^20 sqrt(j / 512)) half up")
    check(envelope.ROOT_TABLE[0] == 1 << 19 and envelope.ROOT_TABLE[-1] == 1 << 20,
          "square-root table ends at 2^19 and 2^20")

    weights = envelope.WEIGHT_TABLE
    check(np.all(weights.sum(axis=1) == envelope.WEIGHT_ONE), "the four weights of every phase sum to 2^16")
    check(weights[0].tolist() == [0, 1 << 16, 0, 0], "phase 0 is a whole-sample delay")
    mu = np.arange(64) / 64.0
    exact = np.stack([-mu * (mu - 1) * (mu - 2) / 6, (mu + 1) * (mu - 1) * (mu - 2) / 2,
                      -(mu + 1) * mu * (mu - 2) / 2, (mu + 1) * mu * (mu - 1) / 6], axis=1) * 65536
    outer = np.abs(weights[:, [0, 2, 3]] - exact[:, [0, 2, 3]]).max()
    centre = np.abs(weights[:, 1] - exact[:, 1]).max()
    check(outer <= 0.5 and centre <= 1.5,
          "weights within %.3f LSB of the Lagrange weights, w_0 within %.3f" % (outer, centre))
    check(np.all(np.abs(weights) < 1 << 17), "weights fit 18 signed bits")

    reset = envelope.table_arrays(envelope.RESET_TABLE)
    check(reset[0].tolist() == [1024 * i for i in range(64)] and set(reset[1].tolist()) == {1024},
          "reset table is V_i = 1024 i, D_i = 1024")
    words = detrough()
    value, slope = envelope.table_arrays(words)
    check(np.all(value[1:] == value[:-1] + slope[:-1]), "a table from points is continuous")
    check(envelope.word_parts(envelope.table_word(0x1234, -5)) == (0x1234, -5), "table word packs V and D")


# -----------------------------------------------------------------------------
# Square root and magnitude
# -----------------------------------------------------------------------------
def square_root(check, rng):
    print("envelope square root")
    small = np.arange(1 << 16)
    large = np.concatenate([rng.integers(1 << 16, (1 << 31) + 1, 2000000),
                            [(1 << 30) - 1, 1 << 30, 1 << 31, 32767 * 32767 * 2, 1094930419]])
    worst = 0.0
    for s in (small, large):
        error = envelope.root(s) - 8 * np.sqrt(s.astype(np.float64))
        worst = max(worst, np.abs(error).max())
    check(envelope.root(np.array([0]))[0] == 0, "R(0) = 0")
    check(worst <= ROOT_BOUND,
          "R(S) within %.3f units of 8 sqrt(S) over every S below 2^16 and 2e6 random S (bound %g)"
          % (worst, ROOT_BOUND))
    check(envelope.root(np.array([1 << 30]))[0] == 1 << 18, "R(2^30) = 2^18")

    level = np.full(4, 12000)
    v = np.array([30000 + 0j, 1000 + 1000j, 12000 + 0j, -8486 - 8486j])
    clipped = envelope.magnitude(v, np.ones(4, bool), level)
    free = envelope.magnitude(v, np.zeros(4, bool), level)
    at_level = envelope.root(np.array([12000 ** 2]))[0]
    check(clipped.tolist() == [at_level, free[1], at_level, at_level],
          "the clip limits |u| to the level and passes smaller samples: %s" % clipped.tolist())
    check(free[0] == envelope.root(np.array([30000 ** 2]))[0] and clipped[0] < free[0], "clip off keeps |v|")
    check(envelope.magnitude(np.array([-32768 - 32768j]), np.zeros(1, bool), level[:1])[0] == 1 << 18,
          "a magnitude above one is held at 2^18")


# -----------------------------------------------------------------------------
# Path
# -----------------------------------------------------------------------------
def identity(check, rng):
    print("envelope identity settings")
    lines = 4000
    v = np.concatenate([random_v(rng, 1000), ofdm.corners(4000, rng).reshape(-1, LANES),
                        stimulus.ofdm_lines(rng, 2000, -10.0), random_v(rng, 1000, bits=6)])
    result = single(EnvRegime(env=EnvConfig(enable=True)), v)
    s = (np.real(v) ** 2 + np.imag(v) ** 2).astype(np.int64)
    a = np.minimum(envelope.root(s), 1 << 18)
    want = np.minimum((a + 2) >> 2, CODE_MAX)
    check(np.array_equal(result.codes, want),
          "code = min(65535, a / 4 rounded half up) on %d lines, full scale included" % lines)
    over = s >= 1 << 30
    check(over.any() and np.all(result.codes[over] == CODE_MAX), "|u| at and above one gives 0xFFFF")
    check(np.array_equal(result.clamped, np.any(a >= (1 << 18) - 1, axis=1)),
          "a code is clamped where 65536 |u| rounds above 65535")
    exact = single(EnvRegime(env=EnvConfig(enable=True)), v, exact=True).codes
    want_exact = np.minimum(np.minimum(8 * np.sqrt(s), 1 << 18) / 4, CODE_MAX)
    check(np.abs(exact - want_exact).max() < 1e-6, "the float path gives min(65535, 65536 |u|)")
    disabled = single(EnvRegime(), v)
    check(np.all(disabled.codes == CODE_MAX) and not disabled.clamped.any(),
          "reset settings give 0xFFFF everywhere and clamp nothing")


def delays(check, rng):
    print("envelope delays")
    v = stimulus.ofdm_lines(rng, 600, -9.0)
    table = detrough()
    base = EnvConfig(enable=True, fir=LOWPASS)
    zero = single(EnvRegime(env=base, table=table), v)
    flat = zero.codes.ravel()
    for samples in (-16, -5, -1, 1, 7, 33, 48):
        delayed = single(EnvRegime(env=EnvConfig(**{**base.__dict__, "delay": 64 * samples}), table=table), v)
        inner = slice(100, 500)
        shifted = np.roll(flat, samples).reshape(-1, LANES)
        check(np.array_equal(delayed.codes[inner], shifted[inner]),
              "a delay of %d whole samples shifts the codes by %d samples" % (64 * samples, samples))
    n = np.arange(600 * LANES)
    smooth = (16000 + 8000 * np.sin(2 * np.pi * n / 400.0)).round().reshape(-1, LANES) + 0j
    plain = EnvConfig(enable=True)
    whole = single(EnvRegime(env=plain), smooth).x.ravel().astype(np.float64)
    half = single(EnvRegime(env=EnvConfig(enable=True, delay=32)), smooth).x.ravel()
    between = (whole + np.roll(whole, 1)) / 2
    check(np.abs(half[400:2000] - between[400:2000]).max() <= 1.0,
          "half a sample of delay lies between the neighbouring codes of a smooth envelope")
    one = single(EnvRegime(env=EnvConfig(**{**base.__dict__, "delay": 1}), table=table), v)
    sixty_three = single(EnvRegime(env=EnvConfig(**{**base.__dict__, "delay": 63}), table=table), v)
    lag_one = single(EnvRegime(env=EnvConfig(**{**base.__dict__, "delay": 64}), table=table), v)
    check(np.abs(one.x - zero.x).max() < np.abs(lag_one.x - zero.x).max() and
          np.abs(sixty_three.x - lag_one.x).max() < np.abs(lag_one.x - zero.x).max(),
          "1/64 stays next to the undelayed codes and 63/64 next to one sample")


def filters(check, rng):
    print("envelope filter")
    lines = 200
    for level in (1000, 9000, 23170, 32767):
        v = np.full((lines, LANES), complex(level, 0))
        a = int(min(envelope.root(np.array([level * level]))[0], 1 << 18))
        value, slope = envelope.table_arrays(detrough())
        segment = min(a >> 12, 63)
        fraction = 4096 if a >= 1 << 18 else a & 4095
        h = 16 * int(value[segment]) + ((int(slope[segment]) * fraction) >> 8)
        for fir in (LOWPASS, (FIR_ONE, 0, 0, 0, 0, 0, 0, 0), (0x14000, -0x3000, 0x1800, -0xC00, 0x400, -0x200,
                                                             0x100, 0)):
            total = fir[0] + 2 * sum(fir[1:])
            f = min(max((h * total) >> envelope.FILTER_SHIFT, envelope.FILTER_MIN), envelope.FILTER_MAX)
            want = min(max((f * 65536 + (1 << 21)) >> 22, 0), CODE_MAX)
            result = single(EnvRegime(env=EnvConfig(enable=True, fir=fir, delay=int(rng.integers(-1024, 3073))),
                                      table=detrough()), v)
            check(np.all(result.codes[60:140] == want) and abs(want - min(h / 16 * total / 65536, CODE_MAX)) <= 1,
                  "constant |u| %d with coefficient sum %d gives %d" % (level, total, want))
    v = stimulus.ofdm_lines(rng, 300, -6.0)
    high = single(EnvRegime(env=EnvConfig(enable=True, fir=(0x1FFFF,) * 8)), v)
    low = single(EnvRegime(env=EnvConfig(enable=True, fir=(-0x20000,) * 8)), v)
    check(np.all(high.x[50:250] <= envelope.FILTER_MAX / 64 + 1) and high.x.max() >= 131071,
          "F saturates at 2^23 - 1, a code of %d" % high.x.max())
    check(low.x.min() == -(1 << 17) and np.all(low.codes[50:250] == 0), "F saturates at -2^23 and clamps to 0")


def clamps_and_modes(check, rng):
    print("envelope clamps and modes")
    v = stimulus.ofdm_lines(rng, 400, -8.0)
    table = detrough()
    free = single(EnvRegime(env=EnvConfig(enable=True, fir=LOWPASS), table=table), v)
    cfg = EnvConfig(enable=True, fir=LOWPASS, floor=15000, ceiling=40000)
    held = single(EnvRegime(env=cfg, table=table), v)
    check(np.array_equal(held.codes, np.clip(free.x, 15000, 40000)), "codes are min(max(x, floor), ceiling)")
    check(np.array_equal(held.clamped, np.any(held.codes != free.x, axis=1)) and held.clamped.any(),
          "a beat counts when a lane differs from x (%d beats)" % held.clamped.sum())
    crossed = single(EnvRegime(env=EnvConfig(enable=True, floor=40000, ceiling=30000), table=table), v)
    check(np.all(crossed.codes == 30000), "a ceiling below the floor wins")
    constant = single(EnvRegime(env=EnvConfig(enable=False, const_code=0x1234, floor=50000), table=table), v)
    check(np.all(constant.codes == 0x1234) and not constant.clamped.any(),
          "constant mode gives the code in every lane and clamps nothing")


def resets(check, rng):
    print("envelope reset and fill")
    lines = 400
    v = stimulus.ofdm_lines(rng, lines, -8.0)
    regime = EnvRegime(env=EnvConfig(enable=True, delay=3072, fir=LOWPASS), table=detrough())
    reset = Reset(first=200, edge0=203)
    schedule = EnvSchedule(regimes=[regime, regime], apply=[reset.edge0 - 1])
    result = envelope.run(v, schedule, resets=[reset])
    load = np.arange(lines) + envelope.LOAD_EDGE
    in_reset = (load >= 200) & (load < 203)
    fill = (load >= 203) & (load < 203 + envelope.FILL_EDGES)
    check(np.array_equal(~result.valid, in_reset), "tvalid is low for the beats loaded in reset")
    check(np.all(result.codes[in_reset | fill] == CODE_MAX) and fill.sum() == 48,
          "0xFFFF for the beats loaded in reset and at edges 0 to 47")
    cut = v.copy()
    cut[:204] = 0
    fresh = envelope.run(cut, EnvSchedule(regimes=[regime]))
    after = load >= 203 + envelope.FILL_EDGES
    check(np.array_equal(result.codes[after], fresh.codes[after]),
          "after the fill the codes are those of zero input before the first beat taken")
    check(not result.clamped[in_reset | fill].any(), "reset and fill count nothing")


def applies(check, rng):
    print("envelope apply timing")
    lines = 400
    v = stimulus.ofdm_lines(rng, lines, -8.0)
    edge = 250
    first_v = edge + 1 - envelope.CLIP_LOAD
    first_out = first_v - envelope.LOOKAHEAD
    old = EnvRegime(env=EnvConfig(const_code=0x1111))
    new = EnvRegime(env=EnvConfig(const_code=0x2222))
    result = envelope.run(v, EnvSchedule(regimes=[old, new], apply=[edge]))
    check(np.all(result.codes[:first_out] == 0x1111) and np.all(result.codes[first_out:] == 0x2222),
          "output settings change at line %d, 7 groups before the first group of v after edge %d"
          % (first_out, edge))
    table = detrough()
    old = EnvRegime(env=EnvConfig(enable=True))
    new = EnvRegime(env=EnvConfig(enable=True), table=table)
    result = envelope.run(v, EnvSchedule(regimes=[old, new], apply=[edge]))
    plain = single(old, v).codes
    shaped = single(new, v).codes
    check(np.array_equal(result.codes[:first_v], plain[:first_v]) and
          np.array_equal(result.codes[first_v:], shaped[first_v:]),
          "with an identity filter the table changes at the first group of v after the apply edge")
    old = EnvRegime(env=EnvConfig(enable=True, fir=LOWPASS, delay=-640), table=table)
    new = EnvRegime(env=EnvConfig(enable=True, fir=(0x14000, -0x3000, 0, 0, 0, 0, 0, 0x800), delay=-640),
                    table=table)
    result = envelope.run(v, EnvSchedule(regimes=[old, new], apply=[edge]))
    before = single(old, v).codes
    after = single(new, v).codes
    mixed = np.any(result.codes != before, axis=1) & np.any(result.codes != after, axis=1)
    check(np.array_equal(result.codes[:first_out - 3], before[:first_out - 3]) and
          np.array_equal(result.codes[first_out - 2:], after[first_out - 2:]) and
          np.flatnonzero(mixed).tolist() == [first_out - 3],
          "with a lead of 10 samples the groups 3 to 1 before the new settings read new F values")


def accuracy(check, rng):
    print("envelope accuracy against the float path")
    settings = [
        EnvConfig(enable=True),
        EnvConfig(enable=True, fir=LOWPASS, delay=-1024 + 37),
        EnvConfig(enable=True, fir=LOWPASS, delay=3072 - 5, floor=5000, ceiling=60000),
        EnvConfig(enable=True, fir=(0x14000, -0x3000, 0x1800, -0xC00, 0x400, -0x200, 0x100, 0), delay=1111),
    ]
    v = np.concatenate([stimulus.ofdm_lines(rng, 5000, rms) for rms in (-14.0, -9.0, -5.0)] +
                       [random_v(rng, 1000)])
    worst = 0.0
    for cfg in settings:
        for table in (envelope.RESET_TABLE, detrough(), detrough(12000, 0.1)):
            result = envelope.run_exact(v, EnvSchedule(regimes=[EnvRegime(env=cfg, table=table)]))
            error, _ = envelope.worst_error(result.codes, result.exact, result.computed)
            worst = max(worst, error)
    check(worst <= ACCURACY_LIMIT, "worst code error %.3f LSB against the float path (limit %g)"
          % (worst, ACCURACY_LIMIT))
    print("ENV MODEL WORST ERROR %.3f LSB" % worst)


def clip_input(check, rng):
    print("envelope clip input")
    lines = 500
    valid = stimulus.gap_pattern(rng, lines, gap_probability=0.02)
    data = stimulus.with_garbage(rng, valid, stimulus.ofdm_lines(rng, lines, -9.0))
    v = envelope.clip_input(valid, data, CfrConfig())
    u = cfr_front(np.where(valid[:, None], data, 0).ravel(), valid, CfrConfig()).u.reshape(-1, LANES)
    check(np.array_equal(v, u), "with the CFR off v equals u")
    check(np.all(v[~valid] == 0), "v is zero on lines without tvalid")
    clip = CfrConfig(clip_enable=True, clip_level=9000)
    v = envelope.clip_input(valid, data, clip)
    check(np.abs(v).max() > 9000 + 2, "v is taken before the clip")


def registers(check):
    print("envelope register map")
    names = regmap.NAMES
    present = [name for name in envelope.SHADOW if name in names]
    check(all(names[name] == envelope.SHADOW[name] for name in present),
          "shadow offsets agree with the register map (%d of %d listed there)" % (len(present), len(envelope.SHADOW)))
    if "WIN_ENV" in names:
        check(names["WIN_ENV"] == envelope.TABLE_BASE, "the table window base agrees with the register map")
    if "STAT_COUNT8" in names:
        check(names["STAT_COUNT8"] == envelope.STAT_COUNT_CLAMPED, "STAT_COUNT8 agrees with the register map")


# -----------------------------------------------------------------------------
# Post-checks on synthetic dumps
# -----------------------------------------------------------------------------
def write_env_dump(path, meta, valid, codes):
    first = meta["env"]["first_line"]
    with open(path, "w") as handle:
        for index, (v, c) in enumerate(zip(valid.tolist(), codes.tolist())):
            handle.write("%d %d %04x%04x%04x%04x\n" % (index + first, v, c[3], c[2], c[1], c[0]))


def write_reads(path, meta, offsets=None):
    with open(path, "w") as handle:
        for index, entry in enumerate(meta["env"]["applies"]):
            shift = 0 if offsets is None else offsets[index]
            base = 1000
            handle.write("w %d %d 0000c 00000020 17 %d\n" % (base + entry["complete"] - 1 + shift,
                                                              base + entry["complete"] + shift, base))


def generated_case(folder, name):
    """Case NAME written by the generator into FOLDER, and its case.json."""
    outdir = os.path.join(folder, name)
    subprocess.run([sys.executable, os.path.join(HERE, "make_case.py"), name, outdir],
                   check=True, stdout=subprocess.DEVNULL)
    with open(os.path.join(outdir, "case.json")) as handle:
        return outdir, json.load(handle)


def post_checks(check):
    print("envelope post-checks on synthetic dumps")
    with tempfile.TemporaryDirectory() as folder:
        outdir, meta = generated_case(folder, "env_fir_sets")
        arrays = np.load(os.path.join(outdir, "model.npz"))
        valid, codes, _ = envcheck._expect(outdir)
        dump = os.path.join(outdir, "env_dump.txt")
        reads = os.path.join(outdir, "reads.txt")
        write_env_dump(dump, meta, valid, codes)
        write_reads(reads, meta)
        for name in ("env_expect", "env_edges", "env_accuracy"):
            ok, text = envcheck.run(name, meta, arrays, outdir)
            check(ok, "%s passes an ideal dump: %s" % (name, text))

        bad = codes.copy()
        bad[1000, 2] ^= 1
        write_env_dump(dump, meta, valid, bad)
        check(not envcheck.run("env_expect", meta, arrays, outdir)[0], "env_expect fails one code off by one")
        late = np.roll(codes, 1, axis=0)
        write_env_dump(dump, meta, valid, late)
        check(not envcheck.run("env_expect", meta, arrays, outdir)[0], "env_expect fails a stream one beat late")
        off = codes.copy()
        off[2000] = np.minimum(off[2000] + 4, CODE_MAX)
        write_env_dump(dump, meta, valid, off)
        check(not envcheck.run("env_accuracy", meta, arrays, outdir)[0], "env_accuracy fails codes 4 LSB off")
        write_env_dump(dump, meta, valid, codes[:-10])
        check(not envcheck.run("env_expect", meta, arrays, outdir)[0], "env_expect fails a short dump")
        offsets = [0] * len(meta["env"]["applies"])
        offsets[2] = 1
        write_reads(reads, meta, offsets)
        check(not envcheck.run("env_edges", meta, arrays, outdir)[0], "env_edges fails an apply one edge late")


def write_tries(outdir, meta, end=20, offset=1, changed=None):
    """Logged apply commands, table writes and read-backs of a protection sweep.

    A write is refused when it is taken at or before D + end, taken `offset`
    edges after the edge that samples its setup phase. The read-back of trial
    `changed` returns the written word whatever the outcome.
    """
    with open(os.path.join(outdir, "tries.txt"), "w") as tries, \
            open(os.path.join(outdir, "reads.txt"), "w") as reads:
        for number, trial in enumerate(meta["env_protection"]):
            done = 1000 + 100 * number
            setup = done + trial["wait"] + 1
            refused = setup + offset <= done + envcheck.APPLY_EDGE + end
            addr = envelope.table_address(trial["bank"], trial["index"])
            word = trial["before"] if refused and number != changed else trial["word"]
            reads.write("w %d %d 0000c 00000020 0 -1\n" % (done - 1, done))
            tries.write("%d %d %05x %08x %d 0\n" % (setup, setup + 3, addr, trial["word"], refused))
            reads.write("r %d %d %05x %08x 0 -1\n" % (setup + 4, setup + 7, addr, word))


def protection_check(check):
    print("envelope protection post-check on synthetic outcomes")
    with tempfile.TemporaryDirectory() as folder:
        outdir, meta = generated_case(folder, "env_protect_end")
        write_tries(outdir, meta)
        ok, text = envcheck.run("env_protection", meta, None, outdir)
        check(ok, "env_protection passes the outcomes of D + 20: %s" % text)
        for end in (19, 21, 23):
            write_tries(outdir, meta, end=end)
            check(not envcheck.run("env_protection", meta, None, outdir)[0],
                  "env_protection fails a protection to D + %d" % end)
        write_tries(outdir, meta, changed=0)
        check(not envcheck.run("env_protection", meta, None, outdir)[0],
              "env_protection fails a refused write that changed its word")


def run(check):
    rng = np.random.default_rng(11)
    tables(check)
    square_root(check, rng)
    identity(check, rng)
    delays(check, rng)
    filters(check, rng)
    clamps_and_modes(check, rng)
    resets(check, rng)
    applies(check, rng)
    accuracy(check, rng)
    clip_input(check, rng)
    registers(check)
    post_checks(check)
    protection_check(check)
