dv/unit/tdpd_unit_watchdog.sv
rtl/pkg/tdpd_pkg.sv
rtl/if/tdpd_win_if.sv
rtl/if/tdpd_cfg_if.sv
rtl/if/tdpd_caprd_if.sv
rtl/if/tdpd_alignctl_if.sv
rtl/if/tdpd_capctl_if.sv
rtl/if/tdpd_aligned_if.sv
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
dv/unit/align/tdpd_align_tb.sv
rtl/sva/tdpd_align_chk.sv
