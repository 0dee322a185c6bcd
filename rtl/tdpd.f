rtl/pkg/tdpd_pkg.sv
rtl/if/tdpd_stream_if.sv
rtl/if/tdpd_win_if.sv
rtl/if/tdpd_cfg_if.sv
rtl/if/tdpd_ctl_if.sv
rtl/if/tdpd_coef_if.sv
rtl/if/tdpd_bankctl_if.sv
rtl/if/tdpd_bankwr_if.sv
rtl/if/tdpd_gain_if.sv
rtl/if/tdpd_capctl_if.sv
rtl/if/tdpd_caprd_if.sv
rtl/if/tdpd_alignctl_if.sv
rtl/if/tdpd_aligned_if.sv
rtl/if/tdpd_engctl_if.sv
rtl/if/tdpd_hmodel_if.sv
rtl/if/tdpd_trip_if.sv
rtl/cfr/tdpd_cfr.sv
rtl/act/tdpd_act.sv
rtl/coef/tdpd_coef.sv
rtl/cap/tdpd_cap.sv
rtl/align/tdpd_align.sv
rtl/pachar/tdpd_pachar.sv
rtl/learn/tdpd_learn.sv
rtl/sup/tdpd_sup.sv
rtl/stat/tdpd_stat.sv
rtl/regs/tdpd_regs.sv
rtl/top/tdpd_top.sv
