// =============================================================================
// tdpd_gain_if.sv : output gain ramp commands and state
// =============================================================================

interface tdpd_gain_if;
  logic ramp_down;
  logic ramp_up;
  logic at_unity;
  logic at_floor;

  modport sup(output ramp_down, output ramp_up, input at_unity, input at_floor);
  modport act(input ramp_down, input ramp_up, output at_unity, output at_floor);
endinterface
