// =============================================================================
// tdpd_cfr.sv : crest factor reduction
// =============================================================================

module tdpd_cfr
  import tdpd_pkg::*;
  import tdpd_cfr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    output logic tx_ready,
    tdpd_cfg_if.cfr cfg,
    tdpd_stream_if.snk in,
    tdpd_stream_if.src out,
    tdpd_win_if.dev win
);

  localparam int unsigned StageA = 0;
  localparam int unsigned StageB = 1;

  logic               accept;
  beat_t              input_q;
  beat_t              stage_a_out;
  beat_t              stage_b_out;
  beat_t              clip_out;
  logic  [Phases-1:0] over_a;
  logic  [Phases-1:0] over_b;
  logic  [ Lanes-1:0] clipped;
  logic               ready_q;

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  // Ready is gated by reset itself so that no beat is taken at an edge that
  // resets the pipeline.
  always_ff @(posedge clk) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  assign tx_ready = ready_q && rst_n;
  assign accept   = in.valid && tx_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_q <= '0;
    end else begin
      input_q.valid <= accept;
      input_q.data  <= accept ? in.data : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Cancellation stages
  // ---------------------------------------------------------------------------
  tdpd_cfr_stage u_stage_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (cfg.cfg.cfr.stage[StageA].enable),
      .threshold(cfg.cfg.cfr.stage[StageA].threshold),
      .in       (input_q),
      .out      (stage_a_out),
      .over     (over_a)
  );

  tdpd_cfr_stage u_stage_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (cfg.cfg.cfr.stage[StageB].enable),
      .threshold(cfg.cfg.cfr.stage[StageB].threshold),
      .in       (stage_a_out),
      .out      (stage_b_out),
      .over     (over_b)
  );

  // ---------------------------------------------------------------------------
  // Hard clip
  // ---------------------------------------------------------------------------
  tdpd_cfr_clip u_clip (
      .clk    (clk),
      .rst_n  (rst_n),
      .enable (cfg.cfg.cfr.clip_enable),
      .level  (cfg.cfg.cfr.clip_level),
      .in     (stage_b_out),
      .out    (clip_out),
      .clipped(clipped)
  );

  assign out.valid = clip_out.valid;
  assign out.data = clip_out.data;

  // No pulse generator exists, so nothing is ever in flight.
  assign cfg.drained = 1'b1;

  // ---------------------------------------------------------------------------
  // Register window
  // ---------------------------------------------------------------------------
  tdpd_cfr_window u_window (
      .clk    (clk),
      .rst_n  (rst_n),
      .clipped(clipped),
      .over_a (over_a),
      .over_b (over_b),
      .win    (win)
  );

endmodule
