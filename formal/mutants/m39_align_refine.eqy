# =============================================================================
# m39_align_refine.eqy : mutant M39 against the original refinement
# =============================================================================

# The mutant resets crossed high. REFINE_COMPARE writes crossed in the cycle
# before REFINE_CHOOSE, its only reader, so the reset value is never read.
# crossed stays unmatched, and the registers that read it share one partition
# with the state register, so the proof sees every state transition and not a
# free state value.

[gold]
read_slang --top tdpd_align_refine rtl/pkg/tdpd_pkg.sv rtl/align/tdpd_align_square.sv rtl/align/tdpd_align_refine.sv
prep -top tdpd_align_refine
memory_map

[gate]
read_slang --top tdpd_align_refine rtl/pkg/tdpd_pkg.sv rtl/align/tdpd_align_square.sv build/mutants/M39/rtl/align/tdpd_align_refine.sv
prep -top tdpd_align_refine
memory_map

[match tdpd_align_refine]
gold-nomatch crossed
gate-nomatch crossed

[partition tdpd_align_refine]
merge state,position,final_pass,count,downward,previous

[strategy sat]
use sat
depth 8
timeout 600
