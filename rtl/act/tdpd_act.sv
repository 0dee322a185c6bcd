// =============================================================================
// tdpd_act.sv : GMP actuator and output gain
// =============================================================================

module tdpd_act
  import tdpd_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    tdpd_cfg_if.unit cfg,
    tdpd_stream_if.snk in,
    tdpd_stream_if.src out,
    tdpd_coef_if.act coef,
    tdpd_gain_if.act gain,
    tdpd_win_if.dev win
);

  // placeholder until the unit is written
  assign out.valid     = 1'b0;
  assign out.data      = '0;
  assign gain.at_unity = 1'b1;
  assign gain.at_floor = 1'b0;
  assign win.ack       = 1'b0;
  assign win.rdata     = '0;
  assign win.err       = 1'b1;
  assign win.events    = '0;

endmodule
