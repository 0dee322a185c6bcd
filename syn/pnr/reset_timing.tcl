# =============================================================================
# reset_timing.tcl : time rst_n as a port once it is buffered
# =============================================================================
# Runs before the clock tree. Placement has buffered rst_n by then, so from
# here on it has the same budget as every data input.

set clock_period [get_property [get_clocks clk] period]
set port_max     [expr {int($clock_period) / 5}]
set port_min     20

set_input_delay -max $port_max -clock clk [get_ports rst_n]
set_input_delay -min $port_min -clock clk [get_ports rst_n]
