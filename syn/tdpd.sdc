# =============================================================================
# tdpd.sdc : clock and port constraints of tdpd_top
# =============================================================================
# Times are in picoseconds, the unit of the ASAP7 libraries.

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clock_period 2713
create_clock -name clk -period $clock_period [get_ports clk]

# Synthesis times against an estimate of the wires and the clock tree. The
# setup uncertainty holds back 100 ps for what placement and routing add. The
# netlist for layout sets tdpd_setup_margin to hold back more, because the
# estimate alone left too little for the router.
if {![info exists tdpd_setup_margin]} {
  set tdpd_setup_margin 100
}
set_clock_uncertainty -setup $tdpd_setup_margin [get_clocks clk]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# Every data input and output gets a fifth of the period outside the block at
# most. The minimum of 20 ps assumes that the logic outside adds at least 20 ps
# at every data port, and hold timing takes it as a credit, not a margin.
set port_max [expr {$clock_period / 5}]
set port_min 20

set data_inputs [list]
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name ne "clk" && $name ne "rst_n"} {
    lappend data_inputs $port
  }
}

set_input_delay  -max $port_max -clock clk $data_inputs
set_input_delay  -min $port_min -clock clk $data_inputs
set_output_delay -max $port_max -clock clk [all_outputs]
set_output_delay -min $port_min -clock clk [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
# rst_n reaches every register unbuffered until placement builds its tree, so
# it is not timed before placement. The layout constraints time it as a port.
set_input_delay  -max $port_max -clock clk [get_ports rst_n]
set_input_delay  -min $port_min -clock clk [get_ports rst_n]
if {![info exists tdpd_time_reset] || !$tdpd_time_reset} {
  set_false_path -from [get_ports rst_n]
}
