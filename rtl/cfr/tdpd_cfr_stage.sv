// =============================================================================
// tdpd_cfr_stage.sv : one peak cancellation stage
// =============================================================================

module tdpd_cfr_stage
  import tdpd_pkg::*;
  import tdpd_cfr_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    enable,
    input  logic  [SampleWidth-1:0] threshold,
    input  beat_t                   in,
    output beat_t                   out,
    output logic  [     Phases-1:0] over
);

  // Detection edges after the beat enters the delay line. The interpolator
  // starts one edge late because its odd phases need the next group. tag[s]
  // holds the settings of the beat loaded s + 1 edges earlier.
  localparam int unsigned InterpStart = 1;
  localparam int unsigned InterpDepth = 4;
  localparam int unsigned SquareAt = InterpStart + InterpDepth + 1;
  localparam int unsigned MagAt = SquareAt + 1;
  localparam int unsigned TagDepth = MagAt;
  localparam int unsigned ThresholdSqWidth = 2 * SampleWidth;

  typedef struct packed {
    logic                        valid;
    logic                        enable;
    logic [ThresholdSqWidth-1:0] threshold_sq;
  } tag_t;

  beat_t                                         delay       [LatCfrStage];
  logic                                          valid_q;
  logic                                          enable_q;
  logic          [SampleWidth-1:0]               threshold_q;
  tag_t                                          tag         [   TagDepth];

  interp_group_t                                 interp;
  logic          [     Phases-1:0][MagWidth-1:0] square_i_q;
  logic          [     Phases-1:0][MagWidth-1:0] square_q_q;
  mag_group_t                                    mag_q;

  // ---------------------------------------------------------------------------
  // Main path
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 0; d < LatCfrStage; d++) delay[d] <= '0;
    end else begin
      delay[0] <= in;
      for (int d = 1; d < LatCfrStage; d++) delay[d] <= delay[d-1];
    end
  end

  assign out = delay[LatCfrStage-1];

  // ---------------------------------------------------------------------------
  // Settings travel with the beat
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q     <= 1'b0;
      enable_q    <= 1'b0;
      threshold_q <= '0;
      for (int s = 0; s < TagDepth; s++) tag[s] <= '0;
    end else begin
      valid_q             <= in.valid;
      enable_q            <= enable;
      threshold_q         <= threshold;
      tag[0].valid        <= valid_q;
      tag[0].enable       <= enable_q;
      tag[0].threshold_sq <= threshold_q * threshold_q;
      for (int s = 1; s < TagDepth; s++) tag[s] <= tag[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Interpolation and squared magnitude
  // ---------------------------------------------------------------------------
  tdpd_cfr_halfband u_halfband (
      .clk     (clk),
      .previous(delay[2].data),
      .current (delay[1].data),
      .next    (delay[0].data),
      .interp  (interp)
  );

  always_ff @(posedge clk) begin
    for (int p = 0; p < Phases; p++) begin
      square_i_q[p] <= MagWidth'(interp[p].i * interp[p].i);
      square_q_q[p] <= MagWidth'(interp[p].q * interp[p].q);
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < Phases; p++) mag_q[p] <= square_i_q[p] + square_q_q[p];
  end

  // ---------------------------------------------------------------------------
  // Threshold compare
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      over <= '0;
    end else begin
      for (int p = 0; p < Phases; p++) begin
        over[p] <= tag[MagAt-1].valid && tag[MagAt-1].enable &&
            (mag_q[p] > MagWidth'(tag[MagAt-1].threshold_sq));
      end
    end
  end

endmodule
