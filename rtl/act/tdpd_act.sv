// =============================================================================
// tdpd_act.sv : GMP actuator and output gain
// =============================================================================

module tdpd_act
  import tdpd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    tdpd_cfg_if.unit cfg,
    tdpd_stream_if.snk in,
    tdpd_stream_if.src out,
    tdpd_coef_if.act coef,
    tdpd_gain_if.act gain,
    tdpd_win_if.dev win
);

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------
  // Stage s holds a group s cycles after it was sampled. The lanes register a
  // group at CoefStage, one stage after its rows are ready, so that the rows of
  // the next group (the leading cross terms) are ready as well.
  localparam int unsigned PowStage = 8;
  localparam int unsigned CoefStage = PowStage + 1;
  localparam int unsigned LaneStage = PowStage + 2;
  localparam int unsigned LaneLatency = 10;
  localparam int unsigned SampleStage = LaneStage + 5;
  localparam int unsigned OutStage = LatAct + LatOutput;
  localparam int unsigned Taps = MaxMemory + 1;
  localparam int unsigned Window = Taps + MaxCross;
  localparam int unsigned GainWidth = 17;

  // The actuator rounds its power rows four bits finer than the engines. With
  // 17 fraction bits the row rounding, scaled by large coefficients of orders
  // 10 to 13, alone costs the -70 dBc error budget.
  localparam int unsigned RowWidth = PowWidth + 4;

  typedef logic [PowOrders:1][RowWidth-1:0] row_t;

  // the rows of groups t - 2 to t + 1 and the samples of groups t - 2 to t
  localparam int unsigned RowGroups = 4;
  localparam int unsigned SampleGroups = 3;

  if (LaneStage + LaneLatency - 1 != LatAct) begin : g_latency_check
    $error("tdpd_act: stages do not add up to LatAct");
  end

  // ---------------------------------------------------------------------------
  // Valid pipeline
  // ---------------------------------------------------------------------------
  logic [OutStage:1] valid_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[OutStage-1:1], in.valid};
    end
  end

  // ---------------------------------------------------------------------------
  // Power rows
  // ---------------------------------------------------------------------------
  row_t [Lanes-1:0] pow_row;
  row_t [Lanes-1:0] pow_new;
  row_t [Lanes-1:0] pow_previous;
  row_t [Lanes-1:1] pow_second;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_pow
    tdpd_pow #(
        .Orders        (PowOrders),
        .Width         (RowWidth),
        .RegisterOutput(1'b0)
    ) u_pow (
        .clk   (clk),
        .enable(1'b1),
        .sample(in.data[lane]),
        .pow   (pow_row[lane])
    );
  end

  always_ff @(posedge clk) begin
    pow_new      <= pow_row;
    pow_previous <= pow_new;
    pow_second   <= pow_previous[Lanes-1:1];
  end

  // Each lane registers its own copy of the rows, samples and coefficients to
  // split the fan-out, so the windows are built one stage ahead. Every tap is
  // gated with the valid bit of its own group, so gap groups and groups from
  // before a reset count as zeros. Flat index j holds sample 4 (t - 2) + j.
  row_t [RowGroups*Lanes-1:1] pow_flat;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_pow_flat
    if (lane > 0) begin : g_third
      assign pow_flat[lane] = valid_pipe[PowStage+2] ? pow_second[lane] : '0;
    end
    assign pow_flat[Lanes+lane]   = valid_pipe[PowStage+1] ? pow_previous[lane] : '0;
    assign pow_flat[2*Lanes+lane] = valid_pipe[PowStage] ? pow_new[lane] : '0;
    assign pow_flat[3*Lanes+lane] = valid_pipe[PowStage-1] ? pow_row[lane] : '0;
  end

  // ---------------------------------------------------------------------------
  // Sample delay line
  // ---------------------------------------------------------------------------
  group_t [SampleStage+1:1] sample_pipe;

  always_ff @(posedge clk) begin
    sample_pipe <= {sample_pipe[SampleStage:1], in.data};
  end

  // one stage ahead, as the rows
  sample_t [SampleGroups*Lanes-1:1] sample_flat;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_sample_flat
    if (lane > 0) begin : g_third
      assign sample_flat[lane] = valid_pipe[SampleStage+1] ? sample_pipe[SampleStage+1][lane] : '0;
    end
    assign sample_flat[Lanes+lane] = valid_pipe[SampleStage] ? sample_pipe[SampleStage][lane] : '0;
    assign sample_flat[2*Lanes+lane] =
        valid_pipe[SampleStage-1] ? sample_pipe[SampleStage-1][lane] : '0;
  end

  // ---------------------------------------------------------------------------
  // Coefficients
  // ---------------------------------------------------------------------------
  coef_set_t coef_set;
  logic      coef_tag;

  tdpd_act_coef u_coef (
      .clk        (clk),
      .rst_n      (rst_n),
      .order      (cfg.cfg.act.order),
      .memory     (cfg.cfg.act.memory),
      .lag        (cfg.cfg.act.lag),
      .lead       (cfg.cfg.act.lead),
      .cross_order(cfg.cfg.act.cross_order),
      .coef_in    (coef.coef),
      .tag_in     (coef.tag),
      .coef_out   (coef_set),
      .tag_out    (coef_tag)
  );

  // bank tag of each group, up to the output
  logic [OutStage:CoefStage+1] tag_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_pipe <= '0;
    end else begin
      tag_pipe <= {tag_pipe[OutStage-1:CoefStage+1], coef_tag};
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  group_t             y_lane;
  logic   [Lanes-1:0] saturated_lane;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    row_t [Window-1:0] pow_window;
    sample_t [Taps-1:0] sample_window;

    assign pow_window    = pow_flat[lane+Window:lane+1];
    assign sample_window = sample_flat[lane+Taps:lane+1];

    tdpd_act_lane #(
        .RowWidth(RowWidth)
    ) u_lane (
        .clk       (clk),
        .coef      (coef_set),
        .pow_window(pow_window),
        .x_window  (sample_window),
        .y         (y_lane[lane]),
        .saturated (saturated_lane[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Output gain
  // ---------------------------------------------------------------------------
  logic [GainWidth-1:0] gain_value;
  logic                 gain_falling;

  tdpd_act_gain u_gain (
      .clk       (clk),
      .rst_n     (rst_n),
      .gain_floor(cfg.cfg.act.gain_floor),
      .gain_step (cfg.cfg.act.gain_step),
      .ramp_down (gain.ramp_down),
      .ramp_up   (gain.ramp_up),
      .y_in      (y_lane),
      .valid_last(valid_pipe[OutStage-1]),
      .y_out     (out.data),
      .gain      (gain_value),
      .falling   (gain_falling),
      .at_unity  (gain.at_unity),
      .at_floor  (gain.at_floor)
  );

  assign out.valid = valid_pipe[OutStage];

  // ---------------------------------------------------------------------------
  // Register window
  // ---------------------------------------------------------------------------
  tdpd_act_win u_win (
      .clk      (clk),
      .rst_n    (rst_n),
      .win      (win),
      .saturated(valid_pipe[LatAct] ? saturated_lane : '0),
      .gain     (gain_value),
      .falling  (gain_falling),
      .at_unity (gain.at_unity),
      .at_floor (gain.at_floor),
      .out_tag  (tag_pipe[OutStage])
  );

endmodule
