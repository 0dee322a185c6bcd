# =============================================================================
# m36_cfr_halfband.eqy : mutant M36 against the original half-band filter
# =============================================================================

# The extra pass of the product loop writes past the end of the product arrays
# and is ignored.

[gold]
read_slang --top tdpd_cfr_halfband rtl/pkg/tdpd_pkg.sv rtl/cfr/tdpd_cfr_pkg.sv rtl/cfr/tdpd_cfr_halfband.sv
prep -top tdpd_cfr_halfband
memory_map

[gate]
read_slang --top tdpd_cfr_halfband rtl/pkg/tdpd_pkg.sv rtl/cfr/tdpd_cfr_pkg.sv build/mutants/M36/rtl/cfr/tdpd_cfr_halfband.sv
prep -top tdpd_cfr_halfband
memory_map

[strategy sat]
use sat
depth 5
