dv/unit/tdpd_unit_watchdog.sv
rtl/pkg/tdpd_pkg.sv
rtl/align/tdpd_align_square.sv
rtl/align/tdpd_align_refine.sv
dv/unit/align/tdpd_align_refine_tb.sv
