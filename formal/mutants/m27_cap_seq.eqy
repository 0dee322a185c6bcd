# =============================================================================
# m27_cap_seq.eqy : mutant M27 against the original capture sequencer
# =============================================================================

# The mutant takes the YStart branch of the maximum when obs_first equals
# YStart, and both branches then carry the same value.

[gold]
read_slang --top tdpd_cap_seq rtl/pkg/tdpd_pkg.sv rtl/cap/tdpd_cap_seq.sv
prep -top tdpd_cap_seq
memory_map

[gate]
read_slang --top tdpd_cap_seq rtl/pkg/tdpd_pkg.sv build/mutants/M27/rtl/cap/tdpd_cap_seq.sv
prep -top tdpd_cap_seq
memory_map

[strategy sat]
use sat
depth 5
