# =============================================================================
# transitions.py : latency and set changes across modes, swaps and applies
# =============================================================================

from tdpd_model import coefsets, regmap, stimulus
from tdpd_model.actuator import ActConfig
from tdpd_model.cfr import CfrConfig

from .common import Entry, install, new_case


def mode_changes(name, seed):
    """Structure applies, a shadow load and a swap, and CFR applies, all under traffic."""
    case = new_case(name, seed, "modes, swaps and CFR settings changed under traffic")
    rng = case.rng
    lines = 20000
    install(case, ActConfig(5, 2, 1, 1, 3), coefsets.random_small(rng))
    case.checks += ["windows", "groups"]

    valid = stimulus.gap_pattern(rng, lines, gap_probability=0.0005)
    data = stimulus.with_garbage(rng, valid, stimulus.ofdm_lines(rng, lines, -10.0))
    case.start_stream(valid, data)

    # structure change puts the identity on air
    case.apply_at(3000, act=ActConfig(13, 7, 4, 4, 7))
    # a new set for the new structure, then a swap
    done = case.load_shadow_at(4000, coefsets.random_small(rng))
    case.swap_at(done + 500)
    # clip only, no structure change, so the set stays
    case.apply_at(done + 3000, cfr=CfrConfig(clip_enable=True, clip_level=0x2400))
    # an apply that changes nothing
    case.apply_at(done + 5000)
    # counters on, clip level moved
    case.apply_at(done + 7000, cfr=CfrConfig(stage_enable=(True, True), stage_threshold=(0x3000, 0x2000),
                                             clip_enable=True, clip_level=0x3000))
    # structure change back to a small one
    case.apply_at(done + 9000, act=ActConfig(2, 0, 0, 1, 1))
    case.end_stream()
    assert done + 9000 + 200 < lines
    return case


def cfr_static(name, seed):
    """Clip and both over-threshold counters on a hot OFDM stream, counters read back."""
    case = new_case(name, seed, "hard clip and over-threshold counters, static settings")
    rng = case.rng
    lines = 20000
    cfr = CfrConfig(stage_enable=(True, True), stage_threshold=(0x4000, 0x3400),
                    clip_enable=True, clip_level=0x4800)
    case.set_cfr(cfr)
    install(case, ActConfig(7, 3, 2, 2, 4), coefsets.random_small(rng))
    for addr in (regmap.CFR_CLIP_COUNT, regmap.CFR_A_OVER_COUNT, regmap.CFR_B_OVER_COUNT):
        case.write(addr, 0)
        case.read(addr, 0)
    valid = stimulus.gap_pattern(rng, lines, gap_probability=0.001)
    hot = stimulus.ofdm_lines(rng, lines, -8.0)
    hot[lines // 2:] = stimulus.mixed(rng, lines - lines // 2)
    data = stimulus.with_garbage(rng, valid, hot)
    case.start_stream(valid, data)
    case.end_stream()
    case.counter_reads = [(regmap.CFR_CLIP_COUNT, "clip"), (regmap.CFR_A_OVER_COUNT, "over_a"),
                          (regmap.CFR_B_OVER_COUNT, "over_b")]
    return case


def two_sets_streaming(case, lines):
    """One set installed and on air, a second in the shadow bank, and a stream started."""
    rng = case.rng
    cfg = ActConfig(9, 4, 2, 3, 5)
    install(case, cfg, coefsets.random_small(rng))
    case.comment("second set into the other bank")
    case.load_shadow(coefsets.random_small(rng))
    case.checks += ["windows", "groups"]

    valid = stimulus.gap_pattern(rng, lines, gap_probability=0.0005)
    data = stimulus.with_garbage(rng, valid, stimulus.ofdm_lines(rng, lines, -11.0))
    case.start_stream(valid, data)


def swap_atomic(name, seed):
    """Two sets swapped back and forth under traffic; every group must come from one set."""
    case = new_case(name, seed, "two sets swapped back and forth under traffic")
    rng = case.rng
    lines = 30000
    two_sets_streaming(case, lines)
    line = 1000
    while line < lines - 1000:
        case.swap_at(line)
        line += int(rng.integers(600, 1400))
    case.end_stream()
    return case


def swap_short(name, seed):
    """One set written and swapped in, a second written, then two swaps under a short stream."""
    case = new_case(name, seed, "two sets written over APB, swapped twice under a short stream")
    two_sets_streaming(case, 3000)
    case.swap_at(1000)
    case.swap_at(2000)
    case.end_stream()
    return case


CASES = {
    "mode_change_traffic": Entry(mode_changes, 2001, "modes, swaps and CFR settings changed under traffic"),
    "cfr_clip_counters": Entry(cfr_static, 2002, "hard clip and over-threshold counters"),
    "swap_atomic": Entry(swap_atomic, 2003, "two sets swapped back and forth under traffic"),
    "swap_short": Entry(swap_short, 2004, "two sets written over APB, swapped twice under a short stream"),
}
