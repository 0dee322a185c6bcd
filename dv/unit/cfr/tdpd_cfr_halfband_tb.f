dv/unit/tdpd_unit_watchdog.sv
rtl/pkg/tdpd_pkg.sv
rtl/cfr/tdpd_cfr_pkg.sv
rtl/cfr/tdpd_cfr_halfband.sv
dv/unit/cfr/tdpd_cfr_halfband_tb.sv
