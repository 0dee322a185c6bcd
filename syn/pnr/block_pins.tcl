# =============================================================================
# block_pins.tcl : pin sides of the sub-blocks toward their unit
# =============================================================================
# Runs before pin placement. Each group of ports goes to the edge that faces
# its partner in the unit's floorplan (unit_floorplan.tcl), so that the wires
# between the hard blocks and the unit's own logic stay short. Ports left out
# are placed freely.

set pin_sides {
  tdpd_act_lane     {bottom {coef*} top {pow_window* x_window* y* saturated}}
  tdpd_act_coef     {bottom {coef_in* tag_in} top {coef_out* tag_out}}
  tdpd_pow          {bottom {sample*} top {pow*}}
  tdpd_act_gain     {left {y_in*} right {y_out*}}
  tdpd_learn_array  {left {load_coef*} bottom {weights*} right {bins0* bins1* update_terms*}}
  tdpd_learn_grad   {left {diff_output* diff_captured* grad_s* grad_b* terms*}}
  tdpd_learn_output {bottom {gains*}}
}

set design $::env(DESIGN_NAME)
if {[dict exists $pin_sides $design]} {
  dict for {side patterns} [dict get $pin_sides $design] {
    set ports [list]
    foreach pattern $patterns {
      foreach port [get_ports -quiet $pattern] {
        lappend ports [get_full_name $port]
      }
    }
    if {[llength $ports] == 0} {
      error "block_pins: no port of $design matches $patterns"
    }
    puts "block_pins: [llength $ports] ports of $design on the $side edge"
    set_io_pin_constraint -pin_names $ports -region $side:*
  }
}
