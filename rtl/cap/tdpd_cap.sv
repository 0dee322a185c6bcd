// =============================================================================
// tdpd_cap.sv : capture of u, y and observation
// =============================================================================

module tdpd_cap
  import tdpd_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic obs_ready,
    tdpd_cfg_if.unit cfg,
    tdpd_stream_if.mon u_tap,
    tdpd_stream_if.mon y_tap,
    tdpd_stream_if.snk obs,
    tdpd_capctl_if.cap capctl,
    tdpd_caprd_if.cap caprd,
    tdpd_win_if.dev win,
    tdpd_win_if.dev win_u,
    tdpd_win_if.dev win_y,
    tdpd_win_if.dev win_obs
);

  // not built yet: outputs hold their reset values
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      obs_ready <= 1'b0;
    end else begin
      obs_ready <= 1'b1;
    end
  end

  assign capctl.busy            = 1'b0;
  assign capctl.done            = 1'b0;
  assign capctl.reason          = CAP_OK;
  assign capctl.length          = '0;
  assign capctl.overrange_count = '0;
  assign caprd.req_ready        = 1'b0;
  assign caprd.rsp_valid        = 1'b0;
  assign caprd.rsp_data         = '0;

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

  // window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_u.ack <= 1'b0;
    end else begin
      win_u.ack <= win_u.req;
    end
  end

  assign win_u.rdata  = '0;
  assign win_u.err    = 1'b1;
  assign win_u.events = '0;

  // window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_y.ack <= 1'b0;
    end else begin
      win_y.ack <= win_y.req;
    end
  end

  assign win_y.rdata  = '0;
  assign win_y.err    = 1'b1;
  assign win_y.events = '0;

  // window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_obs.ack <= 1'b0;
    end else begin
      win_obs.ack <= win_obs.req;
    end
  end

  assign win_obs.rdata  = '0;
  assign win_obs.err    = 1'b1;
  assign win_obs.events = '0;

endmodule
