dv/unit/tdpd_unit_watchdog.sv
rtl/pkg/tdpd_pkg.sv
rtl/if/tdpd_win_if.sv
rtl/if/tdpd_cfg_if.sv
rtl/if/tdpd_ctl_if.sv
rtl/if/tdpd_aligned_if.sv
rtl/if/tdpd_engctl_if.sv
rtl/if/tdpd_hmodel_if.sv
rtl/if/tdpd_coef_if.sv
rtl/if/tdpd_bankwr_if.sv
rtl/common/tdpd_rsqrt_table.sv
rtl/common/tdpd_rsqrt.sv
rtl/common/tdpd_pow_table.sv
rtl/common/tdpd_pow.sv
rtl/learn/tdpd_learn_pkg.sv
rtl/learn/tdpd_learn_bins.sv
rtl/learn/tdpd_learn_array.sv
rtl/learn/tdpd_learn_output.sv
rtl/learn/tdpd_learn_grad.sv
rtl/learn/tdpd_learn_input.sv
rtl/learn/tdpd_learn_win.sv
rtl/learn/tdpd_learn.sv
rtl/sva/tdpd_learn_chk.sv
dv/unit/learn/tdpd_learn_tb.sv
