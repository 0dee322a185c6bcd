# =============================================================================
# m37_cfr_gen.eqy : mutant M37 against the original pulse generator
# =============================================================================

# The extra pass of the tap loop writes past the end of tap_q and is ignored.

[gold]
read_slang --top tdpd_cfr_gen rtl/pkg/tdpd_pkg.sv rtl/cfr/tdpd_cfr_pkg.sv rtl/common/tdpd_ram_sp.sv rtl/cfr/tdpd_cfr_gen.sv
prep -top tdpd_cfr_gen
memory_map

[gate]
read_slang --top tdpd_cfr_gen rtl/pkg/tdpd_pkg.sv rtl/cfr/tdpd_cfr_pkg.sv rtl/common/tdpd_ram_sp.sv build/mutants/M37/rtl/cfr/tdpd_cfr_gen.sv
prep -top tdpd_cfr_gen
memory_map

[strategy sat]
use sat
depth 5
