// =============================================================================
// tdpd_cfr_clip.sv : hard clip of the sample magnitude
// =============================================================================

module tdpd_cfr_clip
  import tdpd_pkg::*;
  import tdpd_cfr_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    enable,
    input  logic  [SampleWidth-1:0] level,
    input  beat_t                   in,
    output beat_t                   out,
    output logic  [      Lanes-1:0] clipped
);

  localparam int unsigned MagSqBits = 2 * SampleWidth;
  localparam int unsigned LevelSqWidth = 2 * LevelWidth;
  localparam int unsigned ProductWidth = SampleWidth + LevelWidth;
  localparam int unsigned ShiftWidth = $clog2(MagSqBits / 2);
  localparam int unsigned RootWidth = 18;
  localparam int unsigned ScaledWidth = MagSqBits;
  localparam int unsigned ScaledSplit = ScaledWidth / 2;
  localparam int unsigned UpperWidth = ScaledWidth - ScaledSplit + RootWidth + 1;
  localparam int unsigned OutFrac = 31;
  localparam int unsigned FullWidth = ScaledWidth + RootWidth + 1;
  localparam int unsigned RoundWidth = FullWidth - OutFrac - 1;
  localparam logic [LevelWidth-1:0] LevelMax = '1;
  localparam logic signed [SampleWidth-1:0] SampleMax = {1'b0, {(SampleWidth - 1) {1'b1}}};
  localparam logic signed [SampleWidth-1:0] SampleMin = {1'b1, {(SampleWidth - 1) {1'b0}}};
  localparam logic signed [FullWidth-1:0] FullHalf = FullWidth'(1) <<< OutFrac;

  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [ScaledWidth-1:0] scaled_t;
  typedef logic signed [UpperWidth-1:0] upper_t;
  typedef logic signed [FullWidth-1:0] full_t;
  typedef logic signed [RoundWidth-1:0] round_t;

  // The squared magnitude is one tree in the first cycle, so the reciprocal
  // square root ends a cycle early. The final product then has two cycles, as
  // two partial products over the halves of the scaled sample, summed with the
  // rounding half in the output cycle.

  // ---------------------------------------------------------------------------
  // Pipeline registers, one group per edge
  // ---------------------------------------------------------------------------
  logic        [  LevelWidth-1:0]                 level_limited;
  logic        [  LevelWidth-1:0]                 level_q;
  logic signed [ SampleWidth-1:0]                 level_factor;

  beat_t                                          beat_q        [4];
  logic                                           enable_q;
  logic        [LevelSqWidth-1:0]                 level_sq_q;
  logic        [       Lanes-1:0][ MagSqBits-1:0] mag_q;
  product_t    [       Lanes-1:0]                 product_i_q;
  product_t    [       Lanes-1:0]                 product_q_q;
  logic        [       Lanes-1:0]                 over_q        [3];
  scaled_t     [       Lanes-1:0]                 scaled_i_q;
  scaled_t     [       Lanes-1:0]                 scaled_q_q;
  upper_t      [       Lanes-1:0][           1:0] rooted_i_q;
  upper_t      [       Lanes-1:0][           1:0] rooted_q_q;
  logic        [       Lanes-1:0][ShiftWidth-1:0] shift;
  logic        [       Lanes-1:0][ RootWidth-1:0] root;

  assign level_limited = level[SampleWidth-1] ? LevelMax : level[LevelWidth-1:0];

  // ---------------------------------------------------------------------------
  // Magnitude and level products
  // ---------------------------------------------------------------------------
  // The level is registered with the beat and multiplied in the next cycle,
  // which keeps the configuration input off the multiplier path.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q[0]  <= '0;
      enable_q   <= 1'b0;
      level_q    <= '0;
      level_sq_q <= '0;
    end else begin
      beat_q[0]  <= in;
      enable_q   <= enable;
      level_q    <= level_limited;
      level_sq_q <= level_limited * level_limited;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      mag_q[l] <= MagSqBits'(in.data[l].i * in.data[l].i) + MagSqBits'(in.data[l].q * in.data[l].q);
    end
  end

  // ---------------------------------------------------------------------------
  // Clip decision
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q[1] <= '0;
      over_q[0] <= '0;
    end else begin
      beat_q[1] <= beat_q[0];
      for (int l = 0; l < Lanes; l++) begin
        over_q[0][l] <= enable_q && (mag_q[l] > MagSqBits'(level_sq_q));
      end
    end
  end

  assign level_factor = $signed({1'b0, level_q});

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      product_i_q[l] <= ProductWidth'(beat_q[0].data[l].i) * ProductWidth'(level_factor);
      product_q_q[l] <= ProductWidth'(beat_q[0].data[l].q) * ProductWidth'(level_factor);
    end
  end

  assign clipped = beat_q[1].valid ? over_q[0] : '0;

  // ---------------------------------------------------------------------------
  // Reciprocal square root, operand scaled by its shift
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < Lanes; l++) begin : g_rsqrt
    tdpd_rsqrt #(
        .MagWidth(MagSqBits)
    ) u_rsqrt (
        .clk  (clk),
        .mag  (mag_q[l]),
        .shift(shift[l]),
        .root (root[l])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q[2] <= '0;
      beat_q[3] <= '0;
      over_q[1] <= '0;
      over_q[2] <= '0;
    end else begin
      beat_q[2] <= beat_q[1];
      beat_q[3] <= beat_q[2];
      over_q[1] <= over_q[0];
      over_q[2] <= over_q[1];
    end
  end

  // The shift cannot overflow: |I| 2^shift stays below 2^16 for any sample.
  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      scaled_i_q[l] <= ScaledWidth'(product_i_q[l]) <<< shift[l];
      scaled_q_q[l] <= ScaledWidth'(product_q_q[l]) <<< shift[l];
    end
  end

  // ---------------------------------------------------------------------------
  // Scale, round and select
  // ---------------------------------------------------------------------------
  function automatic logic [1:0][UpperWidth-1:0] root_parts(input scaled_t operand,
                                                            input logic [RootWidth-1:0] factor);
    logic [1:0][UpperWidth-1:0] parts;
    parts[0] = UpperWidth'($signed({1'b0, operand[ScaledSplit-1:0]})) *
        UpperWidth'($signed({1'b0, factor}));
    parts[1] = UpperWidth'($signed(operand[ScaledWidth-1:ScaledSplit])) *
        UpperWidth'($signed({1'b0, factor}));
    return parts;
  endfunction

  // The rounding half is added before the shift, which rounds the result
  // half up exactly as a round of the truncated halves would.
  function automatic logic signed [SampleWidth-1:0] scale(input upper_t [1:0] parts);
    // the low product bits only reach the result through their carries
    /* verilator lint_off UNUSEDSIGNAL */
    full_t  full;
    /* verilator lint_on UNUSEDSIGNAL */
    round_t rounded;
    full = FullWidth'(parts[0]) + (FullWidth'(parts[1]) <<< ScaledSplit) + FullHalf;
    rounded = full[FullWidth-1:OutFrac+1];
    if (rounded > round_t'(SampleMax)) return SampleMax;
    if (rounded < round_t'(SampleMin)) return SampleMin;
    return rounded[SampleWidth-1:0];
  endfunction

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      rooted_i_q[l] <= root_parts(scaled_i_q[l], root[l]);
      rooted_q_q[l] <= root_parts(scaled_q_q[l], root[l]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out <= '0;
    end else begin
      out.valid <= beat_q[3].valid;
      for (int l = 0; l < Lanes; l++) begin
        if (!beat_q[3].valid) begin
          out.data[l] <= '0;
        end else if (over_q[2][l]) begin
          out.data[l].i <= scale(rooted_i_q[l]);
          out.data[l].q <= scale(rooted_q_q[l]);
        end else begin
          out.data[l] <= beat_q[3].data[l];
        end
      end
    end
  end

endmodule
