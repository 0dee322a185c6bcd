dv/unit/tdpd_unit_watchdog.sv
rtl/pkg/tdpd_pkg.sv
rtl/if/tdpd_win_if.sv
rtl/if/tdpd_cfg_if.sv
rtl/if/tdpd_ctl_if.sv
rtl/regs/tdpd_regs_cfg.sv
rtl/regs/tdpd_regs.sv
rtl/sva/tdpd_regs_chk.sv
dv/unit/regs/tdpd_regs_win_model.sv
dv/unit/regs/tdpd_regs_tb.sv
