dv/tb/tdpd_tb_pkg.sv
dv/tb/tdpd_tb_apb_if.sv
dv/tb/tdpd_tb_apb_master.sv
dv/tb/tdpd_tb_port_chk.sv
dv/tb/tdpd_tb_env_chk.sv
dv/tb/tdpd_tb_apb_chk.sv
dv/tb/tdpd_tb_cover.sv
dv/tb/tdpd_pa_model.sv
dv/tb/tdpd_et_plant.sv
dv/tb/tdpd_obs_path.sv
dv/tb/tdpd_tb.sv
