dv/unit/tdpd_unit_watchdog.sv
rtl/pkg/tdpd_pkg.sv
rtl/if/tdpd_win_if.sv
rtl/if/tdpd_cfg_if.sv
rtl/if/tdpd_envsrc_if.sv
rtl/env/tdpd_env_pkg.sv
rtl/env/tdpd_env_tables.sv
rtl/env/tdpd_env_mag.sv
rtl/env/tdpd_env_table.sv
rtl/env/tdpd_env_shape.sv
rtl/env/tdpd_env_fir.sv
rtl/env/tdpd_env_delay.sv
rtl/env/tdpd_env_out.sv
rtl/env/tdpd_env.sv
rtl/sva/tdpd_env_chk.sv
dv/unit/env/tdpd_env_tb.sv
