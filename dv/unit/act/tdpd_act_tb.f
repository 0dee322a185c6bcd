dv/unit/tdpd_unit_watchdog.sv
rtl/pkg/tdpd_pkg.sv
rtl/if/tdpd_stream_if.sv
rtl/if/tdpd_win_if.sv
rtl/if/tdpd_cfg_if.sv
rtl/if/tdpd_coef_if.sv
rtl/if/tdpd_gain_if.sv
rtl/common/tdpd_pow_table.sv
rtl/common/tdpd_pow.sv
rtl/act/tdpd_act_sum.sv
rtl/act/tdpd_act_csa.sv
rtl/act/tdpd_act_mult.sv
rtl/act/tdpd_act_coef.sv
rtl/act/tdpd_act_lane.sv
rtl/act/tdpd_act_gain.sv
rtl/act/tdpd_act_win.sv
rtl/act/tdpd_act.sv
rtl/sva/tdpd_act_chk.sv
dv/unit/act/tdpd_act_tb.sv
