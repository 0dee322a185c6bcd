rtl/sva/tdpd_cap_chk.sv
rtl/sva/tdpd_align_chk.sv
rtl/sva/tdpd_cfr_chk.sv
rtl/sva/tdpd_coef_ref.sv
rtl/sva/tdpd_coef_chk.sv
rtl/sva/tdpd_regs_chk.sv
rtl/sva/tdpd_pachar_chk.sv
rtl/sva/tdpd_sup_chk.sv
rtl/sva/tdpd_act_chk.sv
rtl/sva/tdpd_learn_chk.sv
rtl/sva/tdpd_stat_chk.sv
rtl/sva/tdpd_cfr_pulses_chk.sv
rtl/sva/tdpd_env_chk.sv
