# =============================================================================
# corner_report.tcl : slack by corner and unrouted nets
# =============================================================================
# Runs after the flow's final report, on the extracted parasitics. The flow's
# own metrics give the worst slack over both corners together, not each one.

set corner_file $::env(REPORTS_DIR)/6_corners.rpt
set path_file   $::env(REPORTS_DIR)/6_corner_paths.rpt

set channel [open $corner_file w]
puts $channel "clock period [get_property [get_clocks clk] period]"
close $channel
set channel [open $path_file w]
close $channel

# worst slack and path of each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack ""
    foreach path [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1] {
      set path_slack [get_property $path slack]
      if {$slack eq "" || $path_slack < $slack} {
        set slack $path_slack
      }
    }
    set channel [open $corner_file a]
    if {$slack eq ""} {
      puts $channel "corner $corner $check no timed path"
    } else {
      puts $channel [format "corner %s %s %.1f" $corner $check $slack]
    }
    close $channel
    report_checks -path_delay $delay -corner $corner -fields {slew cap fanout} \
      -digits 1 >> $path_file
  }
}

# Signal nets with two or more pins and no wire are counted as unrouted.
set unrouted 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
set channel [open $corner_file a]
puts $channel "routed nets $routed"
puts $channel "unrouted nets $unrouted"
close $channel
