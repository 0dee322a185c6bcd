# =============================================================================
# m63_align_stream.eqy : mutant M63 against the original y interpolator tie
# =============================================================================

# The issue input of the y interpolator feeds only its valid and side
# pipeline, which the stream leaves open, so its samples do not change.

[gold]
read_slang -G Issue=0 --top m63_y_farrow rtl/pkg/tdpd_pkg.sv rtl/align/tdpd_align_farrow.sv formal/mutants/m63_align_stream.sv
prep -top m63_y_farrow
memory_map

[gate]
read_slang -G Issue=1 --top m63_y_farrow rtl/pkg/tdpd_pkg.sv build/mutants/M63/rtl/align/tdpd_align_farrow.sv formal/mutants/m63_align_stream.sv
prep -top m63_y_farrow
memory_map

[strategy sat]
use sat
depth 8

[match m63_y_farrow]
gold-nomatch u_farrow.issue
gate-nomatch u_farrow.issue
