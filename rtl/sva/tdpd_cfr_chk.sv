// =============================================================================
// tdpd_cfr_chk.sv : CFR latency, output and window checks
// =============================================================================

module tdpd_cfr_chk
  import tdpd_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     tx_ready,
    input logic                     accept,
    input logic                     out_valid,
    input group_t                   out_data,
    input logic                     clip_enable,
    input logic   [SampleWidth-1:0] clip_level,
    input logic                     drain_req,
    input logic                     drained,
    input logic                     win_req,
    input logic                     win_ack,
    input logic                     win_err,
    input logic   [           31:0] win_rdata,
    input logic   [  WinEvents-1:0] win_events
);

  localparam int unsigned ClipConfigAge = LatClip;
  localparam int unsigned SettleWidth = $clog2(LatCfr + 1);
  localparam int LevelMax = 2 ** (SampleWidth - 1) - 1;
  localparam int ClipSlack = 2;

  logic [SettleWidth-1:0] settle;
  logic [     LatCfr-1:0] accept_history;

  default clocking cb @(posedge clk);
  endclocking

  // An attempt at the last reset edge is not disabled, and $past at the next
  // edge reads the state before reset, so checks across an edge take rst_n.
  default disable iff (!rst_n);

  // edges since reset, saturating at the latency
  always_ff @(posedge clk) begin
    if (!rst_n) settle <= '0;
    else if (settle < SettleWidth'(LatCfr)) settle <= settle + 1'b1;
  end

  always_ff @(posedge clk) begin
    accept_history <= {accept_history[LatCfr-2:0], accept};
  end

  function automatic logic within_level(input group_t data, input logic [SampleWidth-1:0] level);
    longint limit;
    longint mag;
    limit = (int'(level) > LevelMax) ? longint'(LevelMax) : longint'(level);
    limit = limit + longint'(ClipSlack);
    within_level = 1'b1;
    for (int l = 0; l < Lanes; l++) begin
      mag = longint'(data[l].i) * longint'(data[l].i) + longint'(data[l].q) * longint'(data[l].q);
      if (mag > limit * limit) within_level = 1'b0;
    end
  endfunction

  // transmit path
  // ready is low in every reset cycle and the first cycle after, so this one
  // stays enabled in reset
  a_ready_follows_reset :
  assert property (disable iff (1'b0) tx_ready == ($past(rst_n) && rst_n));

  a_valid_latency :
  assert property (settle == SettleWidth'(LatCfr) |-> out_valid == accept_history[LatCfr-1]);

  a_zero_when_idle :
  assert property (!out_valid |-> out_data == '0);

  a_known_outputs :
  assert property (!$isunknown(
      {tx_ready, out_valid, out_data, drained, win_ack, win_err, win_rdata, win_events}
  ));

  a_clip_within_level :
  assert property (settle >= SettleWidth'(ClipConfigAge) && out_valid && $past(
      clip_enable, ClipConfigAge
  ) |-> within_level(
      out_data, $past(clip_level, ClipConfigAge)
  ));

  // drain
  localparam int unsigned DrainCycles = 32;

  a_drain_bounded :
  assert property ($rose(drain_req) |-> ##[0:DrainCycles-1] (drained || !drain_req));

  // window
  // counters answer after one cycle and pulse tables after two
  a_ack_follows_request :
  assert property (rst_n && win_req |=> ##[0:1] win_ack);

  a_ack_only_after_request :
  assert property (win_ack |-> $past(win_req) || $past(win_req, 2));

  a_error_with_ack :
  assert property (win_err |-> win_ack);

  a_rdata_only_with_ack :
  assert property (!win_ack |-> win_rdata == '0);

endmodule

bind tdpd_cfr tdpd_cfr_chk u_cfr_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .tx_ready   (tx_ready),
    .accept     (accept),
    .out_valid  (out.valid),
    .out_data   (out.data),
    .clip_enable(cfg.cfg.cfr.clip_enable),
    .clip_level (cfg.cfg.cfr.clip_level),
    .drain_req  (cfg.drain_req),
    .drained    (cfg.drained),
    .win_req    (win.req),
    .win_ack    (win.ack),
    .win_err    (win.err),
    .win_rdata  (win.rdata),
    .win_events (win.events)
);
