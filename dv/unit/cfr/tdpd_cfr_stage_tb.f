dv/unit/tdpd_unit_watchdog.sv
rtl/pkg/tdpd_pkg.sv
rtl/cfr/tdpd_cfr_pkg.sv
rtl/if/tdpd_stream_if.sv
rtl/if/tdpd_win_if.sv
rtl/if/tdpd_cfg_if.sv
rtl/if/tdpd_envsrc_if.sv
rtl/common/tdpd_rsqrt_table.sv
rtl/common/tdpd_rsqrt.sv
rtl/common/tdpd_ram_sp.sv
rtl/cfr/tdpd_cfr_halfband.sv
rtl/cfr/tdpd_cfr_search.sv
rtl/cfr/tdpd_cfr_stage.sv
rtl/cfr/tdpd_cfr_gen.sv
rtl/cfr/tdpd_cfr_pulses.sv
rtl/cfr/tdpd_cfr_clip.sv
rtl/cfr/tdpd_cfr_counter.sv
rtl/cfr/tdpd_cfr_window.sv
rtl/cfr/tdpd_cfr.sv
rtl/sva/tdpd_cfr_chk.sv
rtl/sva/tdpd_cfr_pulses_chk.sv
dv/unit/cfr/tdpd_cfr_stage_tb.sv
