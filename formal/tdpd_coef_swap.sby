# =============================================================================
# tdpd_coef_swap.sby : swap atomicity proof
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL -D PROVE_SWAP --top tdpd_coef_prop tdpd_pkg.sv tdpd_cfg_if.sv tdpd_ctl_if.sv tdpd_coef_if.sv tdpd_bankctl_if.sv tdpd_bankwr_if.sv tdpd_win_if.sv tdpd_coef.sv tdpd_coef_ref.sv tdpd_coef_prop.sv
prep -top tdpd_coef_prop
memory_map
opt -fast

[files]
rtl/pkg/tdpd_pkg.sv
rtl/if/tdpd_cfg_if.sv
rtl/if/tdpd_ctl_if.sv
rtl/if/tdpd_coef_if.sv
rtl/if/tdpd_bankctl_if.sv
rtl/if/tdpd_bankwr_if.sv
rtl/if/tdpd_win_if.sv
rtl/coef/tdpd_coef.sv
rtl/sva/tdpd_coef_ref.sv
formal/tdpd_coef_prop.sv
