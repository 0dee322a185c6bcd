# =============================================================================
# tdpd_coef_exclusivity.sby : bank exclusivity proof
# =============================================================================

[tasks]
prove

[options]
prove: mode prove
prove: depth 1

[engines]
prove: smtbmc yices

[script]
read_slang -D FORMAL -D PROVE_EXCLUSIVITY --top tdpd_coef_prop tdpd_pkg.sv tdpd_cfg_if.sv tdpd_ctl_if.sv tdpd_coef_if.sv tdpd_bankctl_if.sv tdpd_bankwr_if.sv tdpd_win_if.sv tdpd_coef.sv tdpd_coef_ref.sv tdpd_coef_prop.sv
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
