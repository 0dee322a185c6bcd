dv/tb/tdpd_pa_model.sv
dv/tb/tdpd_et_plant.sv
dv/unit/et_plant/tdpd_et_plant_tb.sv
