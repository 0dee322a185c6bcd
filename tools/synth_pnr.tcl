# =============================================================================
# synth_pnr.tcl : gatesyn netlist of one module for layout
# =============================================================================
# gatesyn tools/synth_pnr.tcl ROOT OUT TOP THREADS EFFORT MARGIN
#   MARGIN   setup uncertainty in ps held back for placement and routing

lassign $argv root out top threads effort margin

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
# Same cells as make synth: RVT at the slow corner, macros last for the units.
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
set_tie_cells -per_port
read_rtl -top $top -define TDPD_ASAP7_MACROS -ignore_assertions {*}[read_file_list $root rtl/tdpd.f]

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
puts $report [format "cells %d, area %.1f um2" $total_cells $total_area]
close $report

report_estimate
report_results
write_netlist -flat $out/$top.v
