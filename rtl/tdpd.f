rtl/pkg/tdpd_pkg.sv
rtl/cfr/tdpd_cfr_pkg.sv
rtl/stat/tdpd_stat_pkg.sv
rtl/stat/tdpd_stat_tables.sv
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
rtl/if/tdpd_stat_ev_if.sv
rtl/if/tdpd_envsrc_if.sv
rtl/common/tdpd_rsqrt_table.sv
rtl/common/tdpd_rsqrt.sv
rtl/cfr/tdpd_cfr_halfband.sv
rtl/cfr/tdpd_cfr_search.sv
rtl/cfr/tdpd_cfr_stage.sv
rtl/cfr/tdpd_cfr_gen.sv
rtl/cfr/tdpd_cfr_pulses.sv
rtl/cfr/tdpd_cfr_clip.sv
rtl/cfr/tdpd_cfr_counter.sv
rtl/cfr/tdpd_cfr_window.sv
rtl/common/tdpd_pow_table.sv
rtl/common/tdpd_pow.sv
rtl/cfr/tdpd_cfr.sv
rtl/act/tdpd_act_sum.sv
rtl/act/tdpd_act_csa.sv
rtl/act/tdpd_act_mult.sv
rtl/act/tdpd_act_coef.sv
rtl/act/tdpd_act_lane.sv
rtl/act/tdpd_act_gain.sv
rtl/act/tdpd_act_win.sv
rtl/act/tdpd_act.sv
rtl/coef/tdpd_coef.sv
rtl/common/tdpd_ram_sp.sv
rtl/cap/tdpd_cap_trigger.sv
rtl/cap/tdpd_cap_seq.sv
rtl/cap/tdpd_cap_port.sv
rtl/cap/tdpd_cap.sv
rtl/align/tdpd_align_fifo.sv
rtl/align/tdpd_align_accumulator.sv
rtl/align/tdpd_align_square.sv
rtl/align/tdpd_align_reader.sv
rtl/align/tdpd_align_unpack.sv
rtl/align/tdpd_align_expand.sv
rtl/align/tdpd_align_plan.sv
rtl/align/tdpd_align_corr.sv
rtl/align/tdpd_align_peak.sv
rtl/align/tdpd_align_divider.sv
rtl/align/tdpd_align_figures.sv
rtl/align/tdpd_align_cordic.sv
rtl/align/tdpd_align_refine.sv
rtl/align/tdpd_align_solve.sv
rtl/align/tdpd_align_farrow.sv
rtl/align/tdpd_align_normalize.sv
rtl/align/tdpd_align_sums.sv
rtl/align/tdpd_align_stream.sv
rtl/align/tdpd_align_win.sv
rtl/align/tdpd_align.sv
rtl/pachar/tdpd_pachar_pkg.sv
rtl/pachar/tdpd_pachar_input.sv
rtl/pachar/tdpd_pachar_hist.sv
rtl/pachar/tdpd_pachar_coef.sv
rtl/pachar/tdpd_pachar_fwd.sv
rtl/pachar/tdpd_pachar_upd.sv
rtl/pachar/tdpd_pachar_sums.sv
rtl/pachar/tdpd_pachar_win.sv
rtl/pachar/tdpd_pachar.sv
rtl/learn/tdpd_learn_pkg.sv
rtl/learn/tdpd_learn_bins.sv
rtl/learn/tdpd_learn_array.sv
rtl/learn/tdpd_learn_output.sv
rtl/learn/tdpd_learn_grad.sv
rtl/learn/tdpd_learn_input.sv
rtl/learn/tdpd_learn_win.sv
rtl/learn/tdpd_learn.sv
rtl/sup/tdpd_sup_pkg.sv
rtl/sup/tdpd_sup_log_table.sv
rtl/sup/tdpd_sup_log.sv
rtl/sup/tdpd_sup_nmse.sv
rtl/sup/tdpd_sup_win.sv
rtl/sup/tdpd_sup_state.sv
rtl/sup/tdpd_sup_pass.sv
rtl/sup/tdpd_sup_seq.sv
rtl/sup/tdpd_sup.sv
rtl/stat/tdpd_stat_meter.sv
rtl/stat/tdpd_stat_bfly.sv
rtl/stat/tdpd_stat_fft.sv
rtl/stat/tdpd_stat_spec.sv
rtl/stat/tdpd_stat_level.sv
rtl/stat/tdpd_stat_hist.sv
rtl/stat/tdpd_stat_counters.sv
rtl/stat/tdpd_stat_win.sv
rtl/stat/tdpd_stat.sv
rtl/regs/tdpd_regs_cfg.sv
rtl/regs/tdpd_regs.sv
rtl/env/tdpd_env_pkg.sv
rtl/env/tdpd_env_tables.sv
rtl/env/tdpd_env_mag.sv
rtl/env/tdpd_env_table.sv
rtl/env/tdpd_env_shape.sv
rtl/env/tdpd_env_fir.sv
rtl/env/tdpd_env_delay.sv
rtl/env/tdpd_env_out.sv
rtl/env/tdpd_env.sv
rtl/top/tdpd_top.sv
