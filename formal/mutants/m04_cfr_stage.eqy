# =============================================================================
# m04_cfr_stage.eqy : mutant M04 against the original CFR stage
# =============================================================================

[gold]
read_slang --top tdpd_cfr_stage rtl/pkg/tdpd_pkg.sv rtl/cfr/tdpd_cfr_pkg.sv rtl/cfr/tdpd_cfr_halfband.sv rtl/cfr/tdpd_cfr_search.sv rtl/cfr/tdpd_cfr_stage.sv
prep -top tdpd_cfr_stage
memory_map

[gate]
read_slang --top tdpd_cfr_stage rtl/pkg/tdpd_pkg.sv rtl/cfr/tdpd_cfr_pkg.sv rtl/cfr/tdpd_cfr_halfband.sv rtl/cfr/tdpd_cfr_search.sv build/mutants/M04/rtl/cfr/tdpd_cfr_stage.sv
prep -top tdpd_cfr_stage
memory_map

[strategy sat]
use sat
depth 5
