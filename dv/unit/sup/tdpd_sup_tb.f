dv/unit/tdpd_unit_watchdog.sv
rtl/pkg/tdpd_pkg.sv
rtl/if/tdpd_win_if.sv
rtl/if/tdpd_cfg_if.sv
rtl/if/tdpd_ctl_if.sv
rtl/if/tdpd_bankctl_if.sv
rtl/if/tdpd_gain_if.sv
rtl/if/tdpd_capctl_if.sv
rtl/if/tdpd_alignctl_if.sv
rtl/if/tdpd_engctl_if.sv
rtl/if/tdpd_trip_if.sv
rtl/sup/tdpd_sup_pkg.sv
rtl/sup/tdpd_sup_log_table.sv
rtl/sup/tdpd_sup_log.sv
rtl/sup/tdpd_sup_nmse.sv
rtl/sup/tdpd_sup_win.sv
rtl/sup/tdpd_sup_state.sv
rtl/sup/tdpd_sup_pass.sv
rtl/sup/tdpd_sup_seq.sv
rtl/sup/tdpd_sup.sv
rtl/sva/tdpd_sup_chk.sv
dv/unit/sup/tdpd_sup_bank_model.sv
dv/unit/sup/tdpd_sup_unit_model.sv
dv/unit/sup/tdpd_sup_tb_pkg.sv
dv/unit/sup/tdpd_sup_env.sv
dv/unit/sup/tdpd_sup_tb.sv
