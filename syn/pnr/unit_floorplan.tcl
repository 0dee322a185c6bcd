# =============================================================================
# unit_floorplan.tcl : die and block places of the hierarchical units
# =============================================================================
# Sourced twice. Before the floorplan it sets the die from the sizes of the
# hard blocks, and at macro placement it places them. The edges that face
# each other here are those that block_pins.tcl gives each sub-block.

set block [ord::get_db_block]

# -----------------------------------------------------------------------------
# Hard blocks by module
# -----------------------------------------------------------------------------
set hard [dict create]
foreach inst [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} \
                [$block getInsts]] {
  set master [$inst getMaster]
  if {[$master getType] eq "BLOCK" && ![string match fake* [$master getName]]} {
    dict lappend hard [$master getName] $inst
  }
}

proc block_size {hard module} {
  set master [[lindex [dict get $hard $module] 0] getMaster]
  set dbu [[ord::get_db_block] getDbUnitsPerMicron]
  return [list [expr {double([$master getWidth]) / $dbu}] \
               [expr {double([$master getHeight]) / $dbu}]]
}

# -----------------------------------------------------------------------------
# Plans
# -----------------------------------------------------------------------------
# Each plan gives the die (width, height) and a list of instance, x, y and
# orientation, in microns from the lower left corner of the die.
set margin 10
set places [list]

switch $::env(DESIGN_NAME) {
  tdpd_act {
    # mask at the bottom, its outputs up into a channel under the four lanes,
    # and the power rows, delay lines, gain and window in a band above them,
    # the gain in the middle to keep the lanes' outputs short
    lassign [block_size $hard tdpd_act_lane] lane_w lane_h
    lassign [block_size $hard tdpd_act_coef] coef_w coef_h
    lassign [block_size $hard tdpd_pow] pow_w pow_h
    lassign [block_size $hard tdpd_act_gain] gain_w gain_h
    lassign [block_size $hard tdpd_act_win] win_w win_h
    set lane_gap 30
    set channel 180
    set band [expr {max($pow_w, $gain_h, $win_h) + 120}]

    set die_w [expr {2 * $margin + 4 * $lane_w + 3 * $lane_gap}]
    set die_h [expr {2 * $margin + $coef_h + $channel + $lane_h + $band}]
    set lane_y [expr {$margin + $coef_h + $channel}]
    set band_y [expr {$lane_y + $lane_h + 40}]

    lappend places [dict get $hard tdpd_act_coef] [expr {($die_w - $coef_w) / 2}] $margin R0
    foreach inst [dict get $hard tdpd_act_lane] index {0 1 2 3} {
      lappend places $inst [expr {$margin + $index * ($lane_w + $lane_gap)}] $lane_y R0
    }
    foreach inst [dict get $hard tdpd_pow] index {0 1 2 3} {
      set x [expr {$margin + $index * ($lane_w + $lane_gap) + ($lane_w - $pow_w) / 2}]
      lappend places $inst $x $band_y R0
    }
    lappend places [dict get $hard tdpd_act_gain] [expr {($die_w - $gain_w) / 2 - 20}] $band_y R0
    lappend places [dict get $hard tdpd_act_win] [expr {($die_w + $gain_w) / 2 + 20}] $band_y R0
  }
  tdpd_learn {
    # array in the lower left corner with the coefficient ports beside it,
    # the gradient unit across a channel to its right, and the input buffer,
    # output unit, window and sequencer in a band above
    lassign [block_size $hard tdpd_learn_array] array_w array_h
    lassign [block_size $hard tdpd_learn_grad] grad_w grad_h
    lassign [block_size $hard tdpd_learn_output] output_w output_h
    lassign [block_size $hard tdpd_learn_input] input_w input_h
    lassign [block_size $hard tdpd_learn_win] win_w win_h
    set channel 160
    set band [expr {max($output_h, $input_h) + 160}]

    set die_w [expr {2 * $margin + $array_w + $channel + $grad_w + 20}]
    set die_h [expr {2 * $margin + max($array_h, $grad_h) + $band}]
    set band_y [expr {$margin + max($array_h, $grad_h) + 40}]
    set grad_x [expr {$margin + $array_w + $channel}]

    lappend places [dict get $hard tdpd_learn_array] $margin $margin R0
    lappend places [dict get $hard tdpd_learn_grad] $grad_x \
      [expr {$margin + max(0, ($array_h - $grad_h) / 2)}] R0
    lappend places [dict get $hard tdpd_learn_output] \
      [expr {$margin + $array_w + 20}] $band_y R0
    lappend places [dict get $hard tdpd_learn_input] [expr {$margin + 40}] $band_y R0
    lappend places [dict get $hard tdpd_learn_win] \
      [expr {$die_w - $margin - $win_w - 40}] $band_y R0
  }
  default {
    error "unit_floorplan: no plan for $::env(DESIGN_NAME)"
  }
}

# -----------------------------------------------------------------------------
# Die, or block places
# -----------------------------------------------------------------------------
set site_w 0.054
set row_h  0.270
set die_w [expr {ceil($die_w / $site_w) * $site_w}]
set die_h [expr {ceil($die_h / $row_h) * $row_h}]

if {[llength [$block getRows]] == 0} {
  set core_margin 5
  set ::env(DIE_AREA)  [list 0 0 $die_w $die_h]
  set ::env(CORE_AREA) [list $core_margin $core_margin \
                          [expr {$die_w - $core_margin}] [expr {$die_h - $core_margin}]]
  puts "unit_floorplan: die $die_w x $die_h um"
} else {
  # Corners on the 48 nm grid of M4 and M5, which puts every pin of a block
  # on a track of the unit, as it was on one of the block's own.
  set pitch 0.048
  foreach {inst x y orientation} $places {
    if {[llength $inst] != 1} {
      error "unit_floorplan: expected one instance, found [llength $inst]"
    }
    set x [format %.3f [expr {round($x / $pitch) * $pitch}]]
    set y [format %.3f [expr {round($y / $pitch) * $pitch}]]
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation -exact
    # fixed, so that the macro placer that follows leaves it
    $inst setPlacementStatus FIRM
    puts "unit_floorplan: [$inst getName] at $x $y"
  }
}
