// =============================================================================
// tdpd_hmodel_if.sv : PA model coefficients for the learning snapshot
// =============================================================================

interface tdpd_hmodel_if;
  import tdpd_pkg::*;

  pa_set_t h;

  modport pachar(output h);
  modport learn(input h);
endinterface
