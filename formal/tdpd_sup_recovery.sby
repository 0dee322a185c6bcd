# =============================================================================
# tdpd_sup_recovery.sby : supervisor recovery proof
# =============================================================================

[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 51

[engines]
prove: smtbmc yices
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL --top tdpd_sup_prop tdpd_pkg.sv tdpd_cfg_if.sv tdpd_ctl_if.sv tdpd_coef_if.sv tdpd_bankctl_if.sv tdpd_bankwr_if.sv tdpd_gain_if.sv tdpd_capctl_if.sv tdpd_alignctl_if.sv tdpd_engctl_if.sv tdpd_trip_if.sv tdpd_win_if.sv tdpd_coef.sv tdpd_sup_pkg.sv tdpd_sup_log_table.sv tdpd_sup_log.sv tdpd_sup_nmse.sv tdpd_sup_win.sv tdpd_sup_state.sv tdpd_sup_pass.sv tdpd_sup_seq.sv tdpd_sup.sv tdpd_sup_prop.sv
hierarchy -top tdpd_sup_prop
# the NMSE value and the power floor product are left free
cutpoint w:u_sup.nmse_valid w:u_sup.nmse w:u_sup.power_floor_q
prep -top tdpd_sup_prop

[files]
rtl/pkg/tdpd_pkg.sv
rtl/if/tdpd_cfg_if.sv
rtl/if/tdpd_ctl_if.sv
rtl/if/tdpd_coef_if.sv
rtl/if/tdpd_bankctl_if.sv
rtl/if/tdpd_bankwr_if.sv
rtl/if/tdpd_gain_if.sv
rtl/if/tdpd_capctl_if.sv
rtl/if/tdpd_alignctl_if.sv
rtl/if/tdpd_engctl_if.sv
rtl/if/tdpd_trip_if.sv
rtl/if/tdpd_win_if.sv
rtl/coef/tdpd_coef.sv
rtl/sup/tdpd_sup_pkg.sv
rtl/sup/tdpd_sup_log_table.sv
rtl/sup/tdpd_sup_log.sv
rtl/sup/tdpd_sup_nmse.sv
rtl/sup/tdpd_sup_win.sv
rtl/sup/tdpd_sup_state.sv
rtl/sup/tdpd_sup_pass.sv
rtl/sup/tdpd_sup_seq.sv
rtl/sup/tdpd_sup.sv
formal/tdpd_sup_prop.sv
