# =============================================================================
# __init__.py : registry of the top-level cases
# =============================================================================

from . import act_exact, figures, refusals, transitions

CASES = {}
for _module in (act_exact, transitions, figures, refusals):
    CASES.update(_module.CASES)
