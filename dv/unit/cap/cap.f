dv/unit/tdpd_unit_watchdog.sv
rtl/pkg/tdpd_pkg.sv
rtl/if/tdpd_stream_if.sv
rtl/if/tdpd_win_if.sv
rtl/if/tdpd_cfg_if.sv
rtl/if/tdpd_capctl_if.sv
rtl/if/tdpd_caprd_if.sv
rtl/common/tdpd_ram_sp.sv
rtl/cap/tdpd_cap_trigger.sv
rtl/cap/tdpd_cap_seq.sv
rtl/cap/tdpd_cap_port.sv
rtl/cap/tdpd_cap.sv
rtl/sva/tdpd_cap_chk.sv
dv/unit/cap/tdpd_cap_tb_pkg.sv
dv/unit/cap/tdpd_cap_env.sv
dv/unit/cap/tdpd_cap_tb.sv
