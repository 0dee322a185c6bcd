# =============================================================================
# m04_cfr_stage.eqy : mutant M04 against the original CFR stage
# =============================================================================

# The fault lies in the stage body, so the unchanged halfband filter and peak
# search are black boxes in both designs, compared at their pins. The read
# ports of the delay line have constant addresses, and the mux trees that
# memory_map builds for them are folded before partitioning.

[gold]
read_slang --blackboxed-module tdpd_cfr_halfband --blackboxed-module tdpd_cfr_search --top tdpd_cfr_stage rtl/pkg/tdpd_pkg.sv rtl/cfr/tdpd_cfr_pkg.sv rtl/cfr/tdpd_cfr_halfband.sv rtl/cfr/tdpd_cfr_search.sv rtl/cfr/tdpd_cfr_stage.sv
prep -top tdpd_cfr_stage
memory_map
opt_expr
opt_muxtree
opt_clean

[gate]
read_slang --blackboxed-module tdpd_cfr_halfband --blackboxed-module tdpd_cfr_search --top tdpd_cfr_stage rtl/pkg/tdpd_pkg.sv rtl/cfr/tdpd_cfr_pkg.sv rtl/cfr/tdpd_cfr_halfband.sv rtl/cfr/tdpd_cfr_search.sv build/mutants/M04/rtl/cfr/tdpd_cfr_stage.sv
prep -top tdpd_cfr_stage
memory_map
opt_expr
opt_muxtree
opt_clean

[strategy sat]
use sat
depth 5
