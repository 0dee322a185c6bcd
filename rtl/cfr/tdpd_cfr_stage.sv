// =============================================================================
// tdpd_cfr_stage.sv : one peak cancellation stage, search and main path
// =============================================================================

module tdpd_cfr_stage
  import tdpd_pkg::*;
  import tdpd_cfr_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            enable,
    input  logic          [SampleWidth-1:0] threshold,
    input  beat_t                           in,
    input  cancel_parts_t                   cancel,
    output beat_t                           out,
    output logic          [     Phases-1:0] over,
    output logic          [     Phases-1:0] found,
    output peak_t                           peak
);

  // Edges after the beat enters the delay line. tag[s] holds the settings of
  // the beat loaded s + 1 edges earlier.
  localparam int unsigned MagAt = 4;
  localparam int unsigned OverAt = 8;
  localparam int unsigned TagDepth = MagAt;
  localparam int unsigned OverDelay = OverAt - MagAt - 1;
  localparam int unsigned ThresholdSqWidth = 2 * SampleWidth;
  localparam int unsigned ScaledWidth = CancelWidth + 2;
  localparam logic signed [ScaledWidth-1:0] RoundHalf = ScaledWidth'(1) <<< (SampleWidth - 2);
  localparam logic signed [SampleWidth-1:0] SampleMax = {1'b0, {(SampleWidth - 1) {1'b1}}};
  localparam logic signed [SampleWidth-1:0] SampleMin = {1'b1, {(SampleWidth - 1) {1'b0}}};

  typedef struct packed {
    logic                        valid;
    logic                        enable;
    logic [SampleWidth-1:0]      threshold;
    logic [ThresholdSqWidth-1:0] threshold_sq;
  } tag_t;

  beat_t                           delay       [LatCfrStage];
  logic                            valid_q;
  logic                            enable_q;
  logic          [SampleWidth-1:0] threshold_q;
  tag_t                            tag         [   TagDepth];

  interp_group_t                   interp;
  interp_group_t                   interp_q;
  mag_group_t                      mag_q;
  logic          [   MagWidth-1:0] after_i_q;
  logic          [   MagWidth-1:0] after_q_q;
  mag_t                            after_q;
  mag_t                            before_q;
  logic          [     Phases-1:0] over_q      [  OverDelay];
  group_t                          corrected;

  // ---------------------------------------------------------------------------
  // Main path
  // ---------------------------------------------------------------------------
  // The last register takes the corrected group in place of a plain copy.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 0; d < LatCfrStage; d++) delay[d] <= '0;
    end else begin
      delay[0] <= in;
      for (int d = 1; d < LatCfrStage; d++) delay[d] <= delay[d-1];
      delay[LatCfrStage-1].data <= corrected;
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
      tag[0].threshold    <= threshold_q;
      tag[0].threshold_sq <= threshold_q * threshold_q;
      for (int s = 1; s < TagDepth; s++) tag[s] <= tag[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Interpolation and squared magnitude
  // ---------------------------------------------------------------------------
  tdpd_cfr_halfband u_halfband (
      .clk     (clk),
      .previous(delay[1].data),
      .current (delay[0].data),
      .next    (in.data),
      .interp  (interp)
  );

  // both squares and their sum in one cycle, as one tree of partial products
  always_ff @(posedge clk) begin
    for (int p = 0; p < Phases; p++) begin
      mag_q[p] <= MagWidth'(interp[p].i * interp[p].i) + MagWidth'(interp[p].q * interp[p].q);
    end
    interp_q <= interp;
    before_q <= mag_q[Phases-1];
  end

  // first sample of the next beat, squared ahead of its own interpolation
  always_ff @(posedge clk) begin
    after_i_q <= MagWidth'(delay[1].data[0].i * delay[1].data[0].i);
    after_q_q <= MagWidth'(delay[1].data[0].q * delay[1].data[0].q);
    after_q   <= after_i_q + after_q_q;
  end

  // ---------------------------------------------------------------------------
  // Threshold compare
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < OverDelay; s++) over_q[s] <= '0;
      over <= '0;
    end else begin
      for (int p = 0; p < Phases; p++) begin
        over_q[0][p] <= tag[MagAt-1].valid && tag[MagAt-1].enable &&
            (mag_q[p] > MagWidth'(tag[MagAt-1].threshold_sq));
      end
      for (int s = 1; s < OverDelay; s++) over_q[s] <= over_q[s-1];
      over <= over_q[OverDelay-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Peak search
  // ---------------------------------------------------------------------------
  tdpd_cfr_search u_search (
      .clk         (clk),
      .rst_n       (rst_n),
      .active      (tag[MagAt-1].valid && tag[MagAt-1].enable),
      .threshold   (tag[MagAt-1].threshold),
      .threshold_sq(tag[MagAt-1].threshold_sq),
      .mag         (mag_q),
      .mag_before  (before_q),
      .mag_after   (after_q),
      .samples     (interp_q),
      .found       (found),
      .peak        (peak)
  );

  // ---------------------------------------------------------------------------
  // Subtract the pulses, round and saturate
  // ---------------------------------------------------------------------------
  function automatic logic signed [SampleWidth-1:0] subtract(
      input logic signed [SampleWidth-1:0] sample,
      input logic signed [CancelParts-1:0][CancelWidth-1:0] parts);
    logic signed [ScaledWidth-1:0] scaled;
    logic signed [ScaledWidth-1:0] rounded;
    scaled = (ScaledWidth'(sample) <<< (SampleWidth - 1)) + RoundHalf;
    for (int p = 0; p < CancelParts; p++) scaled = scaled - ScaledWidth'($signed(parts[p]));
    rounded = scaled >>> (SampleWidth - 1);
    if (rounded > ScaledWidth'(SampleMax)) return SampleMax;
    if (rounded < ScaledWidth'(SampleMin)) return SampleMin;
    return rounded[SampleWidth-1:0];
  endfunction

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      logic [CancelParts-1:0][CancelWidth-1:0] parts_i;
      logic [CancelParts-1:0][CancelWidth-1:0] parts_q;
      for (int p = 0; p < CancelParts; p++) begin
        parts_i[p] = cancel[p][l].i;
        parts_q[p] = cancel[p][l].q;
      end
      corrected[l].i = subtract(delay[LatCfrStage-2].data[l].i, parts_i);
      corrected[l].q = subtract(delay[LatCfrStage-2].data[l].q, parts_q);
    end
  end

endmodule
