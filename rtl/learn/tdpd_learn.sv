// =============================================================================
// tdpd_learn.sv : predistorter gradient engine
// =============================================================================

module tdpd_learn
  import tdpd_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    tdpd_cfg_if.unit cfg,
    tdpd_ctl_if.mon ctl,
    tdpd_engctl_if.eng engctl,
    tdpd_aligned_if.learn aligned,
    tdpd_hmodel_if.learn hmodel,
    tdpd_coef_if.learn coef,
    tdpd_bankwr_if.learn bankwr,
    tdpd_win_if.dev win
);

  // not built yet: outputs hold their reset values
  assign engctl.busy         = 1'b0;
  assign engctl.done         = 1'b0;
  assign engctl.saturated    = 1'b0;
  assign engctl.err_energy   = '0;
  assign engctl.ref_energy   = '0;
  assign aligned.ready_learn = 1'b0;
  assign bankwr.open         = 1'b0;
  assign bankwr.valid        = 1'b0;
  assign bankwr.slot         = '0;
  assign bankwr.value        = '0;
  assign bankwr.close        = 1'b0;
  assign bankwr.abort        = 1'b0;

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
