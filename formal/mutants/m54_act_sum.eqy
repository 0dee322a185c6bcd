# =============================================================================
# m54_act_sum.eqy : mutant M54 against the original adder tree
# =============================================================================

# The extra pass of the node loop writes past the end of the node arrays and
# is ignored.

[gold]
read_slang --top tdpd_act_sum rtl/act/tdpd_act_sum.sv
prep -top tdpd_act_sum
memory_map

[gate]
read_slang --top tdpd_act_sum build/mutants/M54/rtl/act/tdpd_act_sum.sv
prep -top tdpd_act_sum
memory_map

[strategy sat]
use sat
depth 5
