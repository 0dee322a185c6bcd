rtl/pkg/tdpd_pkg.sv
dv/tb/tdpd_pa_model.sv
dv/tb/tdpd_et_plant.sv
dv/tb/tdpd_obs_path.sv
dv/unit/obs_path/tdpd_obs_path_tb.sv
