# =============================================================================
# synth.tcl : gatesyn synthesis and timing of one module
# =============================================================================

lassign $argv root out top threads effort stages

source $root/tools/synth_common.tcl

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
set_thread_count $threads
set_design_rules -same_polarity
set_reset_inputs rst_n
read_rtl -top $top -define TDPD_ASAP7_MACROS -ignore_assertions {*}[read_file_list $root rtl/tdpd.f]
read_sdc $root/syn/tdpd.sdc

file mkdir $out
if {$stages ne ""} {
  file mkdir $stages
  synthesize -effort $effort -stages $stages
  write_reference -findings $out/$top.ref.findings $out/$top.ref.v
} else {
  synthesize -effort $effort
}

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
# Endpoints are grouped by the first level of their flat names, so each unit
# instance of the top (u_act, u_learn, ...) gets one row. Logic cells of a
# flat netlist carry no such name, so only a run of one unit gives its area.
proc unit_of {name} {
  global top
  regsub {/[^/]*$} $name "" cell
  set parts [split $cell "."]
  if {[llength $parts] > 1 && [string match "u_*" [lindex $parts 0]]} {
    return [lindex $parts 0]
  }
  return $top
}

array set unit_cells {}
array set unit_slack {}
array set unit_end {}

proc add_unit {key} {
  global unit_cells unit_slack unit_end
  if {![info exists unit_cells($key)]} {
    set unit_cells($key) 0
    set unit_slack($key) 1e30
    set unit_end($key) ""
  }
}

set total_cells 0
set total_area 0.0
foreach cell [get_cells *] {
  incr total_cells
  set total_area [expr {$total_area + [get_property $cell area]}]
}

set endpoints [list]
foreach pin [all_registers -data_pins] {
  lappend endpoints [list [get_full_name $pin] [get_property $pin slack_max]]
}
foreach cell [get_cells * -filter "is_macro == true"] {
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
    lappend endpoints [list [get_full_name $pin] [get_property $pin slack_max]]
  }
}
set port_endpoints [list]
foreach port [all_outputs] {
  lappend port_endpoints [list [get_full_name $port] [get_property $port slack_max]]
}

proc add_endpoint {key name slack} {
  global unit_cells unit_slack unit_end
  add_unit $key
  incr unit_cells($key)
  if {$slack < $unit_slack($key)} {
    set unit_slack($key) $slack
    set unit_end($key) $name
  }
}

foreach endpoint $endpoints {
  lassign $endpoint name slack
  add_endpoint [unit_of $name] $name $slack
}
foreach endpoint $port_endpoints {
  lassign $endpoint name slack
  add_endpoint $top $name $slack
}

set period [get_property [get_clocks clk] period]
set report [open $out/timing.rpt w]
puts $report "top $top, clock clk [format %.0f $period] ps, ASAP7 RVT slow corner"
puts $report ""
puts $report [format "cells %d, area %.1f um2" $total_cells $total_area]
puts $report ""
puts $report [format "%-12s %10s %12s  %s" unit endpoints "slack (ps)" "worst endpoint"]
foreach key [lsort [array names unit_cells]] {
  set slack $unit_slack($key)
  set shown [expr {$slack > 1e29 ? "untimed" : [format %.0f $slack]}]
  puts $report [format "%-12s %10d %12s  %s" $key $unit_cells($key) $shown $unit_end($key)]
}
puts $report ""

set sorted [lsort -real -index 1 [concat $endpoints $port_endpoints]]
set negative 0
foreach endpoint $sorted {
  if {[lindex $endpoint 1] < 0} {
    incr negative
  }
}
puts $report "endpoints with negative slack: $negative of [llength $sorted]"
puts $report ""
puts $report "worst endpoints"
foreach endpoint [lrange $sorted 0 29] {
  lassign $endpoint name slack
  puts $report [format "  %10.0f  %s" $slack $name]
}
close $report

# path to the worst endpoint of each unit, to the log
foreach key [lsort [array names unit_cells]] {
  if {$unit_end($key) ne ""} {
    puts "=== worst path of $key"
    report_checks -to $unit_end($key)
  }
}
report_estimate
report_results
report_cell_usage

write_netlist $out/$top.v
