# =============================================================================
# m05_cfr_stage.eqy : mutant M05 against the original CFR stage
# =============================================================================

# The mutant resets valid_q high. The flags that carry valid and enable to the
# compare stay unmatched, so the partition of over holds the whole flag
# pipeline from its reset. The tag words are split to bits so the squared
# thresholds stay matched.

[gold]
read_slang --top tdpd_cfr_stage rtl/pkg/tdpd_pkg.sv rtl/cfr/tdpd_cfr_pkg.sv rtl/cfr/tdpd_cfr_halfband.sv rtl/cfr/tdpd_cfr_search.sv rtl/cfr/tdpd_cfr_stage.sv
prep -top tdpd_cfr_stage
memory_map
splitnets w:tag*

[gate]
read_slang --top tdpd_cfr_stage rtl/pkg/tdpd_pkg.sv rtl/cfr/tdpd_cfr_pkg.sv rtl/cfr/tdpd_cfr_halfband.sv rtl/cfr/tdpd_cfr_search.sv build/mutants/M05/rtl/cfr/tdpd_cfr_stage.sv
prep -top tdpd_cfr_stage
memory_map
splitnets w:tag*

[match tdpd_cfr_stage]
gold-nomatch valid_q
gate-nomatch valid_q
gold-nomatch enable_q
gate-nomatch enable_q
gold-nomatch /tag\[\d\]\[3[23]\]/
gate-nomatch /tag\[\d\]\[3[23]\]/

[strategy sat]
use sat
depth 12
