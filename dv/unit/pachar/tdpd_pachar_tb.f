dv/unit/tdpd_unit_watchdog.sv
rtl/pkg/tdpd_pkg.sv
rtl/if/tdpd_win_if.sv
rtl/if/tdpd_cfg_if.sv
rtl/if/tdpd_ctl_if.sv
rtl/if/tdpd_aligned_if.sv
rtl/if/tdpd_engctl_if.sv
rtl/if/tdpd_hmodel_if.sv
rtl/common/tdpd_pow_table.sv
rtl/common/tdpd_pow.sv
rtl/pachar/tdpd_pachar_pkg.sv
rtl/pachar/tdpd_pachar_input.sv
rtl/pachar/tdpd_pachar_hist.sv
rtl/pachar/tdpd_pachar_coef.sv
rtl/pachar/tdpd_pachar_fwd.sv
rtl/pachar/tdpd_pachar_upd.sv
rtl/pachar/tdpd_pachar_sums.sv
rtl/pachar/tdpd_pachar_win.sv
rtl/pachar/tdpd_pachar.sv
rtl/sva/tdpd_pachar_chk.sv
dv/unit/pachar/tdpd_pachar_tb.sv
