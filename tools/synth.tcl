# =============================================================================
# synth.tcl : gatesyn synthesis and timing of one module
# =============================================================================

lassign $argv root out top threads effort stages

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
# ASAP7 slow corner, RVT cells only. The macros come last because the first
# file sets the units (picoseconds).
set lib_dir   $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set cell_libs [list \
    $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
    $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set macro_libs [list \
    $lib_dir/fakeram7_64x256.lib \
    $lib_dir/fakeram_256x128.lib \
    $lib_dir/fakeram7_128x64.lib \
    $lib_dir/fakeram7_256x32.lib \
    $lib_dir/fakeregfile_64x64.lib]

read_liberty {*}$cell_libs {*}$macro_libs

# the platform's own exclusions
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
proc read_file_list {root list} {
  set files [list]
  set channel [open $root/$list r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    lappend files $root/$line
  }
  close $channel
  return $files
}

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
