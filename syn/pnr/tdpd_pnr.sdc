# =============================================================================
# tdpd_pnr.sdc : layout constraints of every unit
# =============================================================================
# Times are in picoseconds, the unit of the ASAP7 libraries.

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clock_period 2713
create_clock -name clk -period $clock_period [get_ports clk]

# Jitter of the clock source and the tree, held back on top of the extracted
# timing so that a met run keeps that much margin on silicon.
set_clock_uncertainty -setup 30 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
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

# rst_n gets its delays in the hook before the clock tree (reset_timing.tcl),
# because it reaches every register unbuffered until placement builds its tree.
