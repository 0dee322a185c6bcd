// =============================================================================
// tdpd_coef_if.sv : active coefficient set and its bank tag
// =============================================================================

interface tdpd_coef_if;
  import tdpd_pkg::*;

  coef_set_t coef;
  logic      tag;
  logic      learned;

  modport bank(output coef, output tag, output learned);
  modport act(input coef, input tag);
  modport learn(input coef, input tag, input learned);
endinterface
