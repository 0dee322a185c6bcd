dv/unit/tdpd_unit_watchdog.sv
rtl/pkg/tdpd_pkg.sv
rtl/sup/tdpd_sup_log_table.sv
rtl/sup/tdpd_sup_log.sv
rtl/sup/tdpd_sup_nmse.sv
dv/unit/sup/tdpd_sup_nmse_tb.sv
