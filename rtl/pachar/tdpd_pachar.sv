// =============================================================================
// tdpd_pachar.sv : PA characterization by complex LMS
// =============================================================================

module tdpd_pachar
  import tdpd_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    tdpd_cfg_if.unit cfg,
    tdpd_ctl_if.mon ctl,
    tdpd_engctl_if.eng engctl,
    tdpd_aligned_if.pachar aligned,
    tdpd_hmodel_if.pachar hmodel,
    tdpd_win_if.dev win
);

  // not built yet: outputs hold their reset values
  assign engctl.busy         = 1'b0;
  assign engctl.done         = 1'b0;
  assign engctl.saturated    = 1'b0;
  assign engctl.err_energy   = '0;
  assign engctl.ref_energy   = '0;
  assign aligned.ready_pachar = 1'b0;
  assign hmodel.h            = '0;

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
