dv/gate/tdpd_gate_reset_tb.sv
