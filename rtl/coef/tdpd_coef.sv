// =============================================================================
// tdpd_coef.sv : coefficient banks
// =============================================================================

module tdpd_coef
  import tdpd_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    tdpd_cfg_if.unit cfg,
    tdpd_ctl_if.mon ctl,
    tdpd_coef_if.bank coef,
    tdpd_bankctl_if.bank bankctl,
    tdpd_bankwr_if.bank bankwr,
    tdpd_win_if.dev win
);

  // placeholder until the unit is written
  assign coef.coef              = '0;
  assign coef.tag               = 1'b0;
  assign coef.learned           = 1'b0;
  assign bankctl.busy           = 1'b0;
  assign bankctl.active         = 1'b0;
  assign bankctl.last_good      = 1'b0;
  assign bankctl.last_good_nmse = '0;
  assign bankctl.verified       = 1'b1;
  assign bankctl.learned_active = 1'b0;
  assign bankwr.refused         = 1'b0;
  assign win.ack                = 1'b0;
  assign win.rdata              = '0;
  assign win.err                = 1'b1;
  assign win.events             = '0;

endmodule
