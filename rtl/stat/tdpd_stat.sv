// =============================================================================
// tdpd_stat.sv : power meters, spectrum and histogram
// =============================================================================

module tdpd_stat
  import tdpd_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    tdpd_cfg_if.unit cfg,
    tdpd_stream_if.mon tx_tap,
    tdpd_stream_if.mon act_tap,
    tdpd_stream_if.mon out_tap,
    tdpd_trip_if.stat trip,
    tdpd_win_if.dev win
);

  // not built yet: outputs hold their reset values
  assign trip.trip = 1'b0;

  // window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win.ack <= 1'b0;
    end else begin
      win.ack <= win.req;
    end
  end

  assign win.rdata  = '0;
  assign win.err    = 1'b1;
  assign win.events = '0;

endmodule
