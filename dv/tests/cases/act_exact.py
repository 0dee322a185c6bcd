# =============================================================================
# act_exact.py : actuator bit-exactness over every structure setting
# =============================================================================

from tdpd_model import coefsets, stimulus

from .common import Entry, cycle_configs, install, new_case

LINES = 16000


def build(index, full_range):
    def builder(name, seed):
        cfg = cycle_configs()[index]
        case = new_case(name, seed, "bit-exact actuator, %s, %s set"
                        % (cfg, "full-range" if full_range else "small"))
        rng = case.rng
        coef = coefsets.random_full(rng) if full_range else coefsets.random_small(rng)
        install(case, cfg, coef)
        valid = stimulus.gap_pattern(rng, LINES)
        data = stimulus.with_garbage(rng, valid, stimulus.mixed(rng, LINES))
        case.start_stream(valid, data)
        case.end_stream()
        return case
    return builder


# full-range sets saturate most gains and outputs, so a few structures suffice
FULL_RANGE = (1, 5, 8, 13)

CASES = {}
for _index, _cfg in enumerate(cycle_configs()):
    for _full in (False, True) if _index in FULL_RANGE else (False,):
        _name = "act_p%02d_m%d_%s" % (_cfg.order, _cfg.memory, "full" if _full else "small")
        CASES[_name] = Entry(build(_index, _full), 1000 + 2 * _index + _full,
                             "bit-exact actuator at %s" % (_cfg,))
