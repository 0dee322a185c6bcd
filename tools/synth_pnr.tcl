# =============================================================================
# synth_pnr.tcl : gatesyn netlist of one module for layout
# =============================================================================
# gatesyn tools/synth_pnr.tcl ROOT OUT TOP THREADS EFFORT MARGIN [NAME=VALUE...]
#     [-hard MODULE LIBERTY...]
#   MARGIN      setup uncertainty in ps held back for placement and routing
#   NAME=VALUE  parameters of TOP, for a module laid out as its parent sets it
#   -hard       a module kept as a black box, timed by the model of its own
#               layout run

lassign $argv root out top threads effort margin
set parameters [list]
set hard_modules [list]
set hard_libs [list]
set words [lrange $argv 6 end]
while {[llength $words] > 0} {
  set words [lassign $words word]
  if {$word eq "-hard"} {
    set words [lassign $words module liberty]
    lappend hard_modules $module
    lappend hard_libs $liberty
  } else {
    lappend parameters $word
  }
}

source $root/tools/synth_common.tcl

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
set_thread_count $threads
set_design_rules -same_polarity
set_reset_inputs rst_n
set_tie_cells -per_port
set parameter_options [list]
foreach parameter $parameters {
  lappend parameter_options -parameter $parameter
}
set box_options [list]
foreach module $hard_modules {
  lappend box_options -blackbox $module
}

# The learning engine's output history (16 entries of 266 bits, read at
# eight taps at once) is built from registers, and is over the default
# limit of 4,096 bits for such a memory.
if {$top eq "tdpd_learn"} {
  set_memory_limit 4256
}
read_rtl -top $top {*}$parameter_options {*}$box_options -define TDPD_ASAP7_MACROS -ignore_assertions \
    {*}[read_file_list $root rtl/tdpd.f]

# tdpd.sdc takes the larger setup uncertainty from this variable
set tdpd_setup_margin $margin
read_sdc $root/syn/tdpd.sdc

file mkdir $out
synthesize -effort $effort -stages $out/stages

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
set total_cells 0
set total_area 0.0
foreach cell [get_cells *] {
  incr total_cells
  set total_area [expr {$total_area + [get_property $cell area]}]
}
set report [open $out/synth.rpt w]
puts $report "top $top, setup uncertainty $margin ps"
if {[llength $parameters] > 0} {
  puts $report "parameters [join $parameters {, }]"
}
if {[llength $hard_modules] > 0} {
  puts $report "hard blocks [join $hard_modules {, }]"
}
puts $report [format "cells %d, area %.1f um2" $total_cells $total_area]
close $report

report_estimate
report_results
write_netlist -flat $out/$top.v
