# =============================================================================
# __init__.py : registry of the top-level cases
# =============================================================================

from . import act_exact, align_cases, capture_cases, cfr_cases, figures, loop_cases, refusals, transitions

CASES = {}
for _module in (act_exact, transitions, figures, refusals, capture_cases, align_cases, loop_cases, cfr_cases):
    CASES.update(_module.CASES)
