# =============================================================================
# m14_align_solve.eqy : mutant M14 against the original alignment solver
# =============================================================================

# The mutant leaves div_pending low on entry to SOLVE_QUALITY, which clears it
# in its first cycle. div_pending stays unmatched, and the registers that read
# it share one partition with the state register, so the proof sees every
# state transition and not a free state value.

[gold]
read_slang --top tdpd_align_solve rtl/pkg/tdpd_pkg.sv rtl/align/tdpd_align_divider.sv rtl/align/tdpd_align_figures.sv rtl/align/tdpd_align_cordic.sv rtl/align/tdpd_align_square.sv rtl/align/tdpd_align_refine.sv rtl/align/tdpd_align_solve.sv
prep -top tdpd_align_solve
memory_map

[gate]
read_slang --top tdpd_align_solve rtl/pkg/tdpd_pkg.sv rtl/align/tdpd_align_divider.sv rtl/align/tdpd_align_figures.sv rtl/align/tdpd_align_cordic.sv rtl/align/tdpd_align_square.sv rtl/align/tdpd_align_refine.sv build/mutants/M14/rtl/align/tdpd_align_solve.sv
prep -top tdpd_align_solve
memory_map

[match tdpd_align_solve]
gold-nomatch div_pending
gate-nomatch div_pending

[partition tdpd_align_solve]
merge state,gain_im,done

[strategy sat]
use sat
depth 8
timeout 600
