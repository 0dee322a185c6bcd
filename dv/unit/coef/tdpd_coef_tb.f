dv/unit/tdpd_unit_watchdog.sv
rtl/pkg/tdpd_pkg.sv
rtl/if/tdpd_win_if.sv
rtl/if/tdpd_cfg_if.sv
rtl/if/tdpd_ctl_if.sv
rtl/if/tdpd_coef_if.sv
rtl/if/tdpd_bankctl_if.sv
rtl/if/tdpd_bankwr_if.sv
rtl/coef/tdpd_coef.sv
rtl/sva/tdpd_coef_ref.sv
rtl/sva/tdpd_coef_chk.sv
dv/unit/coef/tdpd_coef_tb_pkg.sv
dv/unit/coef/tdpd_coef_model.sv
dv/unit/coef/tdpd_coef_tb.sv
