rtl/pkg/tdpd_pkg.sv
