# =============================================================================
# env_cases.py : supply code stream of the envelope path
# =============================================================================

import numpy as np

from tdpd_model import envelope, ofdm, regmap, stimulus
from tdpd_model.case import env_regime_dict
from tdpd_model.cfr import CfrConfig
from tdpd_model.cfrcheck import Apply
from tdpd_model.envelope import CODE_MAX, FIR_ONE, EnvConfig, EnvRegime
from tdpd_model.stream import LANES

from .cfr_cases import PULSE_BASE, CfrCase, papr_settings
from .common import Entry, new_case
from .stat_cases import supervisor_setup

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
ET_ON = EnvConfig(enable=True)
CAP_POWER_LOW = 0x148
CMD_START = 0x1
CMD_STOP = 0x2
TRAFFIC_SPACING = 600


def detrough(low=8000, knee=0.25):
    """Detrough shape from a floor at zero envelope to full supply at |u| = 1."""
    u = np.arange(envelope.SEGMENTS + 1) / envelope.SEGMENTS
    curve = (np.sqrt(knee * knee + u * u) - knee) / (np.sqrt(knee * knee + 1) - knee)
    return envelope.table_from_points(low + (CODE_MAX - low) * curve)


def dipped(idle=20000, low=2000, high=CODE_MAX):
    """Shape that falls from the idle code to a dip and then rises, for the floor clamp."""
    u = np.arange(envelope.SEGMENTS + 1) / envelope.SEGMENTS
    dip = idle + (low - idle) * np.minimum(u / 0.08, 1.0)
    rise = low + (high - low) * np.clip((u - 0.08) / 0.6, 0.0, 1.0) ** 1.5
    return envelope.table_from_points(np.where(u <= 0.08, dip, rise))


def steps(rng, low=0, high=CODE_MAX):
    """Continuous table with random segment slopes, the code rising and falling."""
    points = [int(rng.integers(low, high))]
    for _ in range(envelope.SEGMENTS):
        points.append(int(np.clip(points[-1] + rng.integers(-6000, 6000), low, high)))
    return envelope.table_from_points(points)


def symmetric(taps):
    """Eight coefficient words of a symmetric filter from its centre and right half."""
    return tuple(int(c) for c in taps)


def lowpass(cutoff=0.12, beta=5.0):
    """Windowed-sinc low-pass with a gain of one at DC."""
    t = np.arange(-7, 8)
    h = np.sinc(2 * cutoff * t) * np.kaiser(15, beta)
    h = h / h.sum()
    words = np.round(h[7:] * FIR_ONE).astype(np.int64)
    words[0] += FIR_ONE - (words[0] + 2 * words[1:].sum())
    return symmetric(words)


FIR_SETS = {
    "low-pass": lowpass(),
    "narrow low-pass": lowpass(0.05, 3.0),
    "negative taps": symmetric((0x14000, -0x3000, 0x1800, -0x0C00, 0x0400, -0x0200, 0x0100, 0)),
    "positive saturation": symmetric((0x1FFFF,) * 8),
    "negative saturation": symmetric((-0x20000,) * 8),
    "sparse": symmetric((0x8000, 0, 0, 0, 0, 0, 0, 0x4000)),
}


def ofdm_stream(rng, lines, rms_dbfs=-12.0, gap_probability=0.002, longest=40, lead_in=0):
    valid = stimulus.gap_pattern(rng, lines, gap_probability=gap_probability, longest=longest,
                                 lead_in=lead_in)
    data = stimulus.with_garbage(rng, valid, stimulus.ofdm_lines(rng, lines, rms_dbfs))
    return valid, data


def install_table(case, words):
    """Load a shape into the free bank and select it in the shadow; returns the bank."""
    bank = next(b for b in (0, 1) if case.env_writable(b))
    case.load_env_table(bank, words)
    case.read_env_table(bank, [0, 17, 63])
    return bank


def configure(case, env, table=None):
    """Settings applied before the stream, the table through the free bank."""
    if table is not None:
        env = EnvConfig(**{**env.__dict__, "bank": install_table(case, table)})
    case.set_env(env)
    case.apply()
    case.read_env(active=True)


def close(case, count=True):
    case.end_stream()
    if count:
        case.read_clamped_count()
    case.read_env(active=True)


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def env_reset_values(name, seed):
    case = new_case(name, seed, "reset settings: ET disabled, every code 0xFFFF, fill and tvalid")
    rng = case.rng
    case.env_check()
    case.read_env(active=False)
    case.read_env(active=True)
    case.comment("both shaping banks hold the linear shape after reset")
    case.read_env_table(0, range(envelope.SEGMENTS))
    case.read_env_table(1, range(envelope.SEGMENTS))
    valid, data = ofdm_stream(rng, 3000, rms_dbfs=-6.0, gap_probability=0.004)
    case.start_stream(valid, data)
    close(case)
    return case


def env_identity(name, seed):
    case = new_case(name, seed, "ET on with the reset table and filter: code = min(65535, 65536 |u|)")
    rng = case.rng
    configure(case, ET_ON)
    lines = 6000
    valid = stimulus.gap_pattern(rng, lines, gap_probability=0.001)
    data = stimulus.mixed(rng, lines)
    data[:1500] = stimulus.ofdm_lines(rng, 1500, -10.0)
    data[1500:2000] = ofdm.corners(2000, rng).reshape(-1, LANES)
    data[2000:2500] = ofdm.uniform(2000, rng).reshape(-1, LANES)
    case.start_stream(valid, stimulus.with_garbage(rng, valid, data))
    close(case)
    case.checks.append("env_accuracy")
    return case


def delay_case(delay, description):
    def build(name, seed):
        case = new_case(name, seed, description)
        rng = case.rng
        configure(case, EnvConfig(enable=True, delay=delay, fir=FIR_SETS["low-pass"]), detrough())
        valid, data = ofdm_stream(rng, 4000, gap_probability=0.003, lead_in=20)
        case.start_stream(valid, data)
        close(case)
        case.checks.append("env_accuracy")
        return case
    return build


def env_fractions(name, seed):
    case = new_case(name, seed, "fractions 0, 1/64 and 63/64 at several integer parts, applied under traffic")
    rng = case.rng
    table = detrough(6000, 0.2)
    configure(case, EnvConfig(enable=True, fir=FIR_SETS["low-pass"]), table)
    delays = [1, 63, 64 * 5, 64 * 5 + 1, 64 * 5 + 63, -1, -63, -64 * 7 + 1, -1024 + 63,
              3072 - 1, 64 * 47 + 1, 0]
    lines = TRAFFIC_SPACING * (len(delays) + 1) + 400
    valid, data = ofdm_stream(rng, lines, rms_dbfs=-9.0, gap_probability=0.001)
    case.start_stream(valid, data)
    env = case.active_env
    for index, delay in enumerate(delays):
        env = EnvConfig(**{**env.__dict__, "delay": delay})
        case.env_apply_at(TRAFFIC_SPACING * (index + 1), env=env)
    close(case)
    case.checks += ["env_edges", "env_accuracy"]
    return case


def env_fir_sets(name, seed):
    case = new_case(name, seed, "filter sets under traffic: low-pass, negative taps, saturation of F")
    rng = case.rng
    configure(case, EnvConfig(enable=True, delay=-200), detrough(4000, 0.3))
    lines = TRAFFIC_SPACING * (len(FIR_SETS) + 2) + 400
    valid, data = ofdm_stream(rng, lines, rms_dbfs=-8.0, gap_probability=0.002)
    case.start_stream(valid, data)
    env = case.active_env
    sets = list(FIR_SETS.values()) + [(FIR_ONE, 0, 0, 0, 0, 0, 0, 0)]
    for index, fir in enumerate(sets):
        env = EnvConfig(**{**env.__dict__, "fir": fir})
        case.env_apply_at(TRAFFIC_SPACING * (index + 1), env=env)
    close(case)
    case.checks.append("env_edges")
    return case


def env_banks(name, seed):
    case = new_case(name, seed, "shapes in both banks, switched by applies under traffic, byte writes")
    rng = case.rng
    configure(case, EnvConfig(enable=True, fir=FIR_SETS["low-pass"], delay=130))
    case.comment("bank 1 through byte strobes: value bytes first, then the slope bytes")
    shape_one = detrough(10000, 0.15)
    for index, word in enumerate(shape_one):
        value, slope = envelope.word_parts(word)
        case.write_env_table(1, index, value, slope, strb=0x3)
        case.write_env_table(1, index, value, slope, strb=0xC)
    case.read_env_table(1, range(envelope.SEGMENTS))
    lines = 4200
    valid, data = ofdm_stream(rng, lines, rms_dbfs=-10.0)
    case.start_stream(valid, data)
    env = case.active_env
    case.env_apply_at(600, env=EnvConfig(**{**env.__dict__, "bank": 1}))
    case.comment("bank 0 is free once the apply is 20 edges behind")
    case.at(900)
    shape_zero = steps(rng, 0, 50000)
    case.load_env_table(0, shape_zero)
    case.read_env_table(0, range(0, envelope.SEGMENTS, 5))
    case.env_apply_at(2400, env=EnvConfig(**{**env.__dict__, "bank": 0}), prepare=100)
    case.at(2800)
    case.load_env_table(1, steps(rng, 3000, CODE_MAX))
    case.env_apply_at(3700, env=EnvConfig(**{**env.__dict__, "bank": 1}), prepare=100)
    close(case)
    case.checks.append("env_edges")
    return case


def env_const(name, seed):
    case = new_case(name, seed, "constant mode: several codes, switched with ET under traffic")
    rng = case.rng
    configure(case, EnvConfig(const_code=0x1234), detrough())
    codes = [0x0000, 0x8000, 0xFFFF, 0x00FF]
    lines = TRAFFIC_SPACING * (len(codes) + 4) + 400
    valid, data = ofdm_stream(rng, lines, rms_dbfs=-8.0)
    case.start_stream(valid, data)
    env = case.active_env
    line = TRAFFIC_SPACING
    for code in codes:
        env = EnvConfig(**{**env.__dict__, "const_code": code})
        case.env_apply_at(line, env=env)
        line += TRAFFIC_SPACING
    case.env_apply_at(line, env=EnvConfig(**{**env.__dict__, "enable": True}))
    line += TRAFFIC_SPACING
    case.env_apply_at(line, env=EnvConfig(**{**env.__dict__, "enable": False, "const_code": 0x4321}))
    line += TRAFFIC_SPACING
    case.env_apply_at(line, env=EnvConfig(**{**env.__dict__, "enable": True, "floor": 0xFFFF}))
    line += TRAFFIC_SPACING
    case.env_apply_at(line, env=EnvConfig(**{**env.__dict__, "enable": True, "floor": 0}))
    close(case)
    case.checks.append("env_edges")
    return case


def env_clamps(name, seed):
    case = new_case(name, seed, "floor and ceiling clamps, the clamped-code counter against the model")
    rng = case.rng
    configure(case, EnvConfig(enable=True, floor=5000, ceiling=50000), dipped())
    base = case.active_env
    case.comment("beats clamped while the new settings replaced the old ones on zero input")
    case.wait(100)
    case.read(envelope.STAT_COUNT_CLAMPED, case.env_idle_clamped)
    lines = 4 * TRAFFIC_SPACING + 800
    valid, data = ofdm_stream(rng, lines, rms_dbfs=-7.0, gap_probability=0.002)
    case.start_stream(valid, data)
    case.comment("a ceiling below the floor wins, then a filter that overshoots")
    case.env_apply_at(TRAFFIC_SPACING, env=EnvConfig(**{**base.__dict__, "floor": 40000, "ceiling": 30000}))
    case.env_apply_at(2 * TRAFFIC_SPACING, env=EnvConfig(**{**base.__dict__, "fir": FIR_SETS["negative taps"]}))
    case.env_apply_at(3 * TRAFFIC_SPACING, env=EnvConfig(**{**base.__dict__, "floor": 0, "ceiling": 0xFFFF}))
    case.env_apply_at(4 * TRAFFIC_SPACING, env=base)
    close(case)
    case.checks.append("env_edges")
    return case


def env_gaps(name, seed):
    case = new_case(name, seed, "gaps and burst edges with the supply leading, peak cancellation on")
    rng = case.rng
    cfr = papr_settings(((0.0, 3276, "64qam"),))
    case.comment("pulse tables of both stages")
    for stage in (0, 1):
        for tap, word in enumerate(cfr.pulse[stage]):
            case.write(PULSE_BASE[stage] + 4 * tap, word)
    case.set_cfr(cfr)
    case.shadow_cfr = cfr
    configure(case, EnvConfig(enable=True, delay=-1024, fir=FIR_SETS["low-pass"]), detrough(7000, 0.2))
    lines = 5000
    valid = np.ones(lines, bool)
    position = 50
    while position < lines - 100:
        burst = int(rng.integers(20, 400))
        gap = int(rng.integers(1, 60))
        valid[position + burst:position + burst + gap] = False
        position += burst + gap
    valid[:50] = False
    data = stimulus.with_garbage(rng, valid, stimulus.ofdm_lines(rng, lines, -12.0))
    case.start_stream(valid, data)
    close(case)
    case.checks.append("env_accuracy")
    return case


def env_zero_tone(name, seed):
    case = new_case(name, seed, "zero input, a full-scale tone and tones at lower levels")
    rng = case.rng
    configure(case, EnvConfig(enable=True, delay=-300, fir=FIR_SETS["narrow low-pass"]), detrough(5000, 0.2))
    lines = 4000
    valid = np.ones(lines, bool)
    data = np.zeros((lines, LANES), complex)
    data[800:2000] = ofdm.tone(1200 * LANES, 37e6, amplitude=1.0).reshape(-1, LANES)
    data[2000:2600] = ofdm.tone(600 * LANES, -101e6, amplitude=0.5).reshape(-1, LANES)
    data[2600:3000] = ofdm.tone(400 * LANES, 5e6, amplitude=0.01).reshape(-1, LANES)
    data[3000:3400] = (32767 + 32767j)
    case.start_stream(valid, data)
    close(case)
    case.checks.append("env_accuracy")
    return case


def env_clip(name, seed):
    case = new_case(name, seed, "clip levels under traffic: |u| = min(|v|, L), clip off at full scale")
    rng = case.rng
    configure(case, EnvConfig(enable=True, fir=FIR_SETS["low-pass"], delay=64), detrough(9000, 0.25))
    levels = [(True, 32767), (True, 20000), (True, 6000), (True, 40000), (False, 12000)]
    lines = TRAFFIC_SPACING * (len(levels) + 1) + 400
    valid = stimulus.gap_pattern(rng, lines, gap_probability=0.001)
    data = stimulus.with_garbage(rng, valid, stimulus.ofdm_lines(rng, lines, -4.0))
    case.start_stream(valid, data)
    for index, (enable, level) in enumerate(levels):
        cfr = CfrConfig(clip_enable=enable, clip_level=level)
        case.env_apply_at(TRAFFIC_SPACING * (index + 1), cfr=cfr)
    close(case)
    case.checks += ["windows", "env_edges", "env_accuracy"]
    return case


def env_reset_traffic(name, seed):
    case = new_case(name, seed, "reset in traffic with the supply lagging 48 samples: fill, tvalid")
    rng = case.rng
    lagging = EnvConfig(enable=True, delay=3072, const_code=0x0101)
    configure(case, lagging)
    lines = 3000
    valid, data = ofdm_stream(rng, lines, rms_dbfs=-9.0, gap_probability=0.001)
    case.start_stream(valid, data)
    reset = case.reset_at(1200, 3)
    case.comment("the same settings again as early as the register file takes them")
    case.at(reset.edge0 + 2)
    case.set_env(lagging)
    case.env_apply_at(reset.edge0 + 12, prepare=0)
    case.read_env(active=True)
    close(case, count=False)
    case.checks.append("env_edges")
    return case


def env_applies(name, seed):
    case = new_case(name, seed, "an apply of every field under traffic: one group boundary each")
    rng = case.rng
    base = EnvConfig(enable=True, delay=100, floor=1000, ceiling=60000, fir=FIR_SETS["low-pass"])
    configure(case, base, detrough())
    steps_list = [
        {"delay": -700},
        {"fir": FIR_SETS["negative taps"]},
        {"floor": 9000},
        {"ceiling": 30000},
        {"enable": False, "const_code": 0x5A5A},
        {"const_code": 0xA5A5},
        {"enable": True},
        {"bank": None},
        {"delay": 2000, "fir": FIR_SETS["narrow low-pass"], "floor": 0, "ceiling": CODE_MAX},
    ]
    lines = TRAFFIC_SPACING * (len(steps_list) + 3) + 400
    valid, data = ofdm_stream(rng, lines, rms_dbfs=-10.0)
    case.comment("the other bank holds a second shape for the bank step")
    other = install_table(case, steps(rng, 2000, 60000))
    case.start_stream(valid, data)
    env = case.active_env
    line = TRAFFIC_SPACING
    for change in steps_list:
        if "bank" in change:
            change = {"bank": other}
        env = EnvConfig(**{**env.__dict__, **change})
        case.env_apply_at(line, env=env)
        line += TRAFFIC_SPACING
    case.comment("two applies six lines apart: the second waits 20 edges after the first")
    case.env_apply_at(line, env=EnvConfig(**{**env.__dict__, "delay": -64}), poll=False)
    case.at(line + 4)
    case.set_env(EnvConfig(**{**env.__dict__, "delay": 640}))
    case.env_apply_at(line + 6, prepare=0)
    close(case)
    case.checks.append("env_edges")
    return case


def env_refusals(name, seed):
    case = new_case(name, seed, "table writes refused to banks in use, an accepted write to the free bank")
    rng = case.rng
    case.env_check()

    case.comment("the applied bank and the shadow-selected bank refuse writes")
    case.write_env_table(0, 5, 0x1111, 0x0100, expect=False)
    case.write_env_table(1, 6, 0x2222, 0x0200, expect=True)
    case.set_env(EnvConfig(bank=1))
    case.write_env_table(1, 7, 0x3333, 0x0300, expect=False)
    case.write_env_table(0, 8, 0x4444, 0x0400, expect=False)
    case.read_env_table(0, [5, 8])
    case.read_env_table(1, [6, 7])

    case.comment("the same with an apply held pending by a capture that never triggers")
    case.write(CAP_POWER_LOW, 0xFFFFFFF0)
    case.set_env(EnvConfig(bank=0))
    case.apply()
    case.write(regmap.COMMAND, CMD_START)
    case.wait(50)
    case.set_env(EnvConfig(enable=True, bank=1))
    case.write(regmap.COMMAND, regmap.CMD_APPLY)
    case.read(regmap.STATUS, regmap.STATUS_APPLY_PENDING, regmap.STATUS_APPLY_PENDING)
    case.write_env_table(1, 9, 0x5555, 0x0500, expect=False)
    case.write_env_table(0, 10, 0x6666, 0x0600, expect=False)
    case.wait(200)
    case.read(regmap.STATUS, regmap.STATUS_APPLY_PENDING, regmap.STATUS_APPLY_PENDING)
    case.write(regmap.COMMAND, CMD_STOP)
    case.poll(regmap.STATUS, 0, regmap.STATUS_APPLY_PENDING, 2000)
    case._commit_apply()
    case.wait(envelope.SETTLE_EDGES + 4)
    case.env_release()
    case.read_env(active=True)

    case.comment("the bank replaced at an apply refuses writes for 20 edges")
    case.set_env(EnvConfig(enable=True, bank=0))
    case.write(regmap.COMMAND, regmap.CMD_APPLY)
    case._commit_apply()
    case.write_env_table(1, 11, 0x7777, 0x0700, expect=False)
    case.wait(envelope.SETTLE_EDGES + 10)
    case.env_release()
    case.write_env_table(1, 11, 0x0800, 0x0010, expect=True)
    case.read_env_table(1, [9, 11])

    case.comment("delays out of range keep the shadow value")
    case.write_err(envelope.SHADOW["ENV_DELAY"], -1025 & 0xFFFFFFFF)
    case.write_err(envelope.SHADOW["ENV_DELAY"], 3073)
    case.read(envelope.SHADOW["ENV_DELAY"], 0)

    case.comment("unmapped and misaligned words of the table window")
    case.write_err(envelope.TABLE_BASE + 0x200, 1)
    case.read_err(envelope.TABLE_BASE + 0x200)
    case.write_err(envelope.table_address(1, 3) + 2, 1)

    case.comment("both banks on air: the stream shows that no refused write changed a table")
    lines = 2400
    valid, data = ofdm_stream(rng, lines, rms_dbfs=-8.0)
    case.start_stream(valid, data)
    case.env_apply_at(1200, env=EnvConfig(enable=True, bank=1))
    close(case)
    case.checks.append("env_edges")
    return case


def env_accuracy(name, seed):
    case = new_case(name, seed, "long OFDM at several settings: every code within 3 LSB of the float path")
    rng = case.rng
    configure(case, EnvConfig(enable=True, fir=FIR_SETS["low-pass"]), detrough(6000, 0.2))
    settings = [
        {"delay": -1024 + 37},
        {"delay": 3072 - 5, "fir": FIR_SETS["narrow low-pass"]},
        {"delay": 1111, "fir": FIR_SETS["negative taps"]},
        {"delay": -333, "floor": 5000, "ceiling": 58000},
    ]
    span = 4000
    lines = span * (len(settings) + 1)
    valid = stimulus.gap_pattern(rng, lines, gap_probability=0.0005)
    data = np.concatenate([stimulus.ofdm_lines(rng, span, rms) for rms in (-14.0, -10.0, -7.0, -12.0, -5.0)])
    data = stimulus.with_garbage(rng, valid, data)
    case.start_stream(valid, data)
    env = case.active_env
    for index, change in enumerate(settings):
        env = EnvConfig(**{**env.__dict__, **change})
        case.env_apply_at(span * (index + 1), env=env)
    close(case)
    case.checks += ["env_edges", "env_accuracy"]
    return case


PROTECT_WAITS = range(12, 29)
assert len(PROTECT_WAITS) % 2 == 1
PROTECT_SPACING = 40


def env_protect_end(name, seed):
    case = new_case(name, seed, "end of the protection of a replaced bank: writes swept over edge D + 20")
    case.comment("ET stays disabled, so the supply keeps the reset code through every apply")
    trials = case.meta_extra["env_protection"] = []
    bank = 0
    # an odd number of waits, so the second sweep replaces the other bank at each wait
    for sweep in (0, 1):
        for index, wait in enumerate(PROTECT_WAITS):
            case.comment("bank %d replaced, write %d edges after the apply command" % (bank, wait))
            case.write(envelope.SHADOW["ENV_BANK"], 1 - bank)
            case.logw(regmap.COMMAND, regmap.CMD_APPLY)
            case.wait(wait)
            word = envelope.table_word(0x100 * wait + sweep, 0x40 + index)
            case.commands.append("try %05x %08x" % (envelope.table_address(bank, index), word))
            case.log(envelope.table_address(bank, index))
            trials.append({"bank": bank, "wait": wait, "index": index, "word": word,
                                    "before": envelope.RESET_TABLE[index]})
            case.wait(PROTECT_SPACING)
            bank = 1 - bank
    case.read(envelope.SHADOW["ENV_BANK"] + envelope.ACTIVE_OFFSET, bank)
    case.start_stream(np.zeros(64, bool), np.zeros((64, LANES), complex))
    case.end_stream()
    case.checks.append("env_protection")
    return case


# -----------------------------------------------------------------------------
# Applies found from the block's reports, supervisor running, CFR on
# -----------------------------------------------------------------------------
# An apply that meets a capture cycle waits for its end, which took up to
# about 11,000 cycles with these loop settings, and each status read takes five.
FOUND_SPACING = 13000
FOUND_WINDOW = 12800
FOUND_READS = 2500
FOUND_RETRY = 200
FOUND_STEPS = [
    {"enable": False, "const_code": 0x1234},
    {"enable": True, "delay": 700, "fir": FIR_SETS["negative taps"]},
    {"bank": 0, "floor": 9000, "delay": -640},
    {"enable": False, "const_code": 0xC001},
    {"enable": True, "bank": 1, "fir": FIR_SETS["narrow low-pass"], "delay": 3000, "floor": 0},
]


def write_env_fields(case, old, new):
    for field, value in new.fields().items():
        if value != old.fields()[field]:
            case.write(envelope.SHADOW[field], value)


def env_found_applies(name, seed):
    case = CfrCase(name, seed, "envelope applies with the supervisor running and both CFR stages on")
    rng = case.rng
    cfr = papr_settings(((0.0, 3276, "64qam"),))
    for stage in (0, 1):
        case.write_pulse(stage, cfr.pulse[stage])
    case.configure(cfr)
    supervisor_setup(case, regmap.MODE_FROZEN, 1, (5, 2), retry=FOUND_RETRY)

    case.comment("shape in bank 1, selected with ET on before the stream, with the loop settings")
    case.commands.append("env_nocheck")
    tables = [list(envelope.RESET_TABLE), list(detrough(7000, 0.2))]
    for index, word in enumerate(tables[1]):
        case.write(envelope.table_address(1, index), word)
    env = EnvConfig(enable=True, bank=1, delay=-200, fir=FIR_SETS["low-pass"])
    write_env_fields(case, EnvConfig(), env)
    case.write(regmap.COMMAND, regmap.CMD_APPLY)
    case.poll(regmap.STATUS, 0, regmap.STATUS_APPLY_PENDING)
    case.comment("bank 0 gets a second shape once bank 1 is on air")
    case.wait(envelope.SETTLE_EDGES + 4)
    tables[0] = list(steps(rng, 3000, 60000))
    for index, word in enumerate(tables[0]):
        case.write(envelope.table_address(0, index), word)
    case.read(envelope.table_address(0, 9), tables[0][9])

    def regime(settings):
        return env_regime_dict(EnvRegime(env=settings, clip_enable=cfr.clip_enable, clip_level=cfr.clip_level,
                                         table=tuple(tables[settings.bank])))

    regimes = [regime(env)]
    case.commands.append("env_dump env_dump.txt")

    lines = FOUND_SPACING * (len(FOUND_STEPS) + 1)
    valid = stimulus.gap_pattern(rng, lines, gap_probability=0.0005, lead_in=50)
    data = stimulus.with_garbage(rng, valid, stimulus.ofdm_lines(rng, lines, -12.0))
    case.start_stream(valid, data)
    case.at(100)
    case.write(regmap.COMMAND, regmap.CMD_START)
    case.poll(regmap.STATUS, regmap.STATUS_RUNNING, regmap.STATUS_RUNNING, 100)

    for index, change in enumerate(FOUND_STEPS):
        line = FOUND_SPACING * (index + 1)
        new = EnvConfig(**{**env.__dict__, **change})
        case.at(line - 300)
        write_env_fields(case, env, new)
        env = new
        regimes.append(regime(env))
        case.comment("apply %d, then the status until it has taken effect" % index)
        case.at(line)
        case.logw(regmap.COMMAND, regmap.CMD_APPLY)
        for _ in range(FOUND_READS):
            case.log(regmap.STATUS)
        case.read(regmap.STATUS, regmap.STATUS_RUNNING, regmap.STATUS_RUNNING | regmap.STATUS_APPLY_PENDING)
        case.segment.applies.append(Apply(lo=line, hi=line + FOUND_WINDOW, note="apply %d" % index))
        case.segment.configs.append(case.active_cfr)

    case.at(lines - 300)
    case.write(regmap.COMMAND, CMD_STOP)
    case.end_stream()
    case.meta_extra["env_found"] = {"regimes": regimes, "steps": len(FOUND_STEPS), "waits": ["supervisor", "drain"]}
    case.checks.append("env_found")
    case.max_cycles = lines + 20000
    return case


CASES = {
    "env_reset_values": Entry(env_reset_values, 1, "ET disabled after reset: constant 0xFFFF, fill, tvalid"),
    "env_identity": Entry(env_identity, 2, "reset table and filter with ET on, |u| at and above one"),
    "env_lead16": Entry(delay_case(-1024, "supply leading the RF by 16 samples"), 3,
                        "supply leading the RF by 16 samples"),
    "env_lag48": Entry(delay_case(3072, "supply lagging the RF by 48 samples"), 4,
                       "supply lagging the RF by 48 samples"),
    "env_fractions": Entry(env_fractions, 5, "fractional delays 0, 1/64 and 63/64 at several integer parts"),
    "env_fir_sets": Entry(env_fir_sets, 6, "filter sets with negative taps and saturation"),
    "env_banks": Entry(env_banks, 7, "both shaping banks, switched under traffic"),
    "env_const": Entry(env_const, 8, "constant mode codes and switching ET"),
    "env_clamps": Entry(env_clamps, 9, "floor and ceiling clamps and the clamped-code counter"),
    "env_gaps": Entry(env_gaps, 10, "gaps and burst edges with the supply leading"),
    "env_zero_tone": Entry(env_zero_tone, 11, "zero input and a full-scale tone"),
    "env_clip": Entry(env_clip, 12, "clip levels: |u| = min(|v|, L)"),
    "env_reset_traffic": Entry(env_reset_traffic, 13, "reset in traffic with the supply lagging"),
    "env_applies": Entry(env_applies, 14, "an apply of every field under traffic"),
    "env_refusals": Entry(env_refusals, 15, "refused and accepted shaping table writes"),
    "env_accuracy": Entry(env_accuracy, 16, "codes within 3 LSB of the float path"),
    "env_found_applies": Entry(env_found_applies, 18, "applies found from the status and stream, supervisor "
                               "running, both CFR stages on"),
    "env_protect_end": Entry(env_protect_end, 17, "writes to a replaced bank swept over edge D + 20"),
}
