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
    tdpd_win_if.dev win,
    tdpd_envsrc_if.cfr env_src
);

  localparam int unsigned StageA = 0;
  localparam int unsigned StageB = 1;
  localparam int unsigned Stages = 2;

  logic                               accept;
  beat_t                              input_q;
  beat_t                              stage_in [Stages];
  beat_t                              stage_out[Stages];
  beat_t                              clip_out;
  logic          [        Phases-1:0] over     [Stages];
  logic          [        Phases-1:0] found    [Stages];
  peak_t                              peak     [Stages];
  cancel_parts_t                      cancel   [Stages];
  logic                               cancelled[Stages];
  logic          [PeakCountWidth-1:0] dropped  [Stages];
  logic          [    Generators-1:0] busy     [Stages];
  logic          [    Generators-1:0] last     [Stages];
  table_req_t                         table_req[Stages];
  table_rsp_t                         table_rsp[Stages];
  logic          [         Lanes-1:0] clipped;
  logic                               ready_q;
  logic          [        Stages-1:0] playing;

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
  assign stage_in[StageA] = input_q;
  assign stage_in[StageB] = stage_out[StageA];

  for (genvar s = 0; s < Stages; s++) begin : g_stage
    tdpd_cfr_stage u_stage (
        .clk      (clk),
        .rst_n    (rst_n),
        .enable   (cfg.cfg.cfr.stage[s].enable),
        .threshold(cfg.cfg.cfr.stage[s].threshold),
        .in       (stage_in[s]),
        .cancel   (cancel[s]),
        .out      (stage_out[s]),
        .over     (over[s]),
        .found    (found[s]),
        .peak     (peak[s])
    );

    tdpd_cfr_pulses u_pulses (
        .clk       (clk),
        .rst_n     (rst_n),
        .enable    (cfg.cfg.cfr.stage[s].enable),
        .generators(cfg.cfg.cfr.stage[s].generators),
        .drain_req (cfg.drain_req),
        .peak      (peak[s]),
        .table_req (table_req[s]),
        .table_rsp (table_rsp[s]),
        .cancel    (cancel[s]),
        .cancelled (cancelled[s]),
        .dropped   (dropped[s]),
        .busy      (busy[s]),
        .last      (last[s])
    );

    // a generator reading its last word counts as drained
    assign playing[s] = |(busy[s] & ~last[s]);
  end

  assign cfg.drained = !(|playing);

  // ---------------------------------------------------------------------------
  // Hard clip
  // ---------------------------------------------------------------------------
  tdpd_cfr_clip u_clip (
      .clk    (clk),
      .rst_n  (rst_n),
      .enable (cfg.cfg.cfr.clip_enable),
      .level  (cfg.cfg.cfr.clip_level),
      .in     (stage_out[StageB]),
      .out    (clip_out),
      .clipped(clipped)
  );

  assign out.valid = clip_out.valid;
  assign out.data  = clip_out.data;

  // ---------------------------------------------------------------------------
  // Envelope source
  // ---------------------------------------------------------------------------
  // A pulse tail can leave stage B samples in a beat that is not valid, which
  // the clip then zeroes. The envelope takes zeros there as well, so it sees
  // the same gap as the transmit path. Enable and level are those that the
  // clip registers with the same beat.
  logic level_over;

  assign level_over          = cfg.cfg.cfr.clip_level[SampleWidth-1];
  assign env_src.v           = stage_out[StageB].valid ? stage_out[StageB].data : '0;
  assign env_src.clip_enable = cfg.cfg.cfr.clip_enable;
  assign env_src.clip_level  = level_over ? '1 : cfg.cfg.cfr.clip_level[LevelWidth-1:0];

  // ---------------------------------------------------------------------------
  // Register window
  // ---------------------------------------------------------------------------
  tdpd_cfr_window u_window (
      .clk        (clk),
      .rst_n      (rst_n),
      .clipped    (clipped),
      .over_a     (over[StageA]),
      .over_b     (over[StageB]),
      .found_a    (found[StageA]),
      .found_b    (found[StageB]),
      .cancelled_a(cancelled[StageA]),
      .cancelled_b(cancelled[StageB]),
      .dropped_a  (dropped[StageA]),
      .dropped_b  (dropped[StageB]),
      .table_req_a(table_req[StageA]),
      .table_req_b(table_req[StageB]),
      .table_rsp_a(table_rsp[StageA]),
      .table_rsp_b(table_rsp[StageB]),
      .win        (win)
  );

endmodule
