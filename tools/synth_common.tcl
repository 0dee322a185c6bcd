# =============================================================================
# synth_common.tcl : libraries and file lists shared by the synthesis scripts
# =============================================================================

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

# timing models of hard blocks, set by the script that sources this one
if {![info exists hard_libs]} {
  set hard_libs [list]
}

read_liberty {*}$cell_libs {*}$macro_libs {*}$hard_libs

# the platform's own exclusions
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# -----------------------------------------------------------------------------
# File lists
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
