dv/unit/tdpd_unit_watchdog.sv
rtl/pkg/tdpd_pkg.sv
rtl/stat/tdpd_stat_pkg.sv
rtl/stat/tdpd_stat_tables.sv
rtl/if/tdpd_stream_if.sv
rtl/if/tdpd_win_if.sv
rtl/if/tdpd_cfg_if.sv
rtl/if/tdpd_trip_if.sv
rtl/if/tdpd_stat_ev_if.sv
rtl/common/tdpd_ram_sp.sv
rtl/stat/tdpd_stat_meter.sv
rtl/stat/tdpd_stat_bfly.sv
rtl/stat/tdpd_stat_fft.sv
rtl/stat/tdpd_stat_spec.sv
rtl/stat/tdpd_stat_level.sv
rtl/stat/tdpd_stat_hist.sv
rtl/stat/tdpd_stat_counters.sv
rtl/stat/tdpd_stat_win.sv
rtl/stat/tdpd_stat.sv
dv/unit/stat/tdpd_stat_tb.sv
rtl/sva/tdpd_stat_chk.sv
