rtl/sva/tdpd_cap_chk.sv
rtl/sva/tdpd_align_chk.sv
rtl/sva/tdpd_cfr_chk.sv
rtl/sva/tdpd_coef_chk.sv
rtl/sva/tdpd_regs_chk.sv
