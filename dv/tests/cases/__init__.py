# =============================================================================
# __init__.py : registry of the top-level cases
# =============================================================================

from . import (act_exact, align_cases, bank_structure, capture_cases, capture_owner, cfr_cases,
               decim_cases, decim_loop, env_cases, figures, learn_modes, loop_cases, refusals,
               stat_apply, stat_cases, sup_cases, transitions)

CASES = {}
for _module in (act_exact, transitions, figures, refusals, capture_cases, align_cases, loop_cases,
                learn_modes, stat_cases, stat_apply, cfr_cases, sup_cases, env_cases, decim_cases,
                decim_loop, capture_owner, bank_structure):
    CASES.update(_module.CASES)
