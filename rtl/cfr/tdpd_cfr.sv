// =============================================================================
// tdpd_cfr.sv : crest factor reduction
// =============================================================================

module tdpd_cfr
  import tdpd_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic tx_ready,
    tdpd_cfg_if.cfr cfg,
    tdpd_stream_if.snk in,
    tdpd_stream_if.src out,
    tdpd_win_if.dev win
);

  // placeholder until the unit is written
  assign tx_ready    = 1'b0;
  assign cfg.drained = 1'b1;
  assign out.valid   = 1'b0;
  assign out.data    = '0;
  assign win.ack     = 1'b0;
  assign win.rdata   = '0;
  assign win.err     = 1'b1;
  assign win.events  = '0;

endmodule
