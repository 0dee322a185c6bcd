// =============================================================================
// tdpd_align.sv : observation alignment and aligned stream
// =============================================================================

module tdpd_align
  import tdpd_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    tdpd_cfg_if.unit cfg,
    tdpd_alignctl_if.align alignctl,
    tdpd_caprd_if.reader caprd,
    tdpd_aligned_if.src aligned,
    tdpd_win_if.dev win
);

  // not built yet: outputs hold their reset values
  assign alignctl.busy         = 1'b0;
  assign alignctl.done         = 1'b0;
  assign alignctl.fail         = 1'b0;
  assign alignctl.reason       = ALIGN_OK;
  assign alignctl.err_energy   = '0;
  assign alignctl.ref_energy   = '0;
  assign alignctl.obs_energy   = '0;
  assign alignctl.block_length = '0;
  assign caprd.req_valid       = 1'b0;
  assign caprd.req_buf         = BUF_U;
  assign caprd.req_word        = '0;
  assign aligned.valid         = 1'b0;
  assign aligned.u             = '0;
  assign aligned.yc            = '0;
  assign aligned.z             = '0;
  assign aligned.first         = 1'b0;
  assign aligned.last          = 1'b0;
  assign aligned.take_pachar   = 1'b0;
  assign aligned.take_learn    = 1'b0;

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
