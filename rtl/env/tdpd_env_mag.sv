// =============================================================================
// tdpd_env_mag.sv : clipped sample magnitude by table square root
// =============================================================================

module tdpd_env_mag
  import tdpd_pkg::*;
  import tdpd_env_pkg::*;
  import tdpd_env_tables::*;
(
    input  logic                                   clk,
    input  group_t                                 v,
    input  logic                                   clip_enable,
    input  logic   [SampleWidth-2:0]               clip_level,
    output logic   [      Lanes-1:0][MagWidth-1:0] magnitude
);

  localparam int unsigned LevelWidth = SampleWidth - 1;
  localparam int unsigned SquareWidth = 2 * SampleWidth - 1;
  localparam int unsigned LevelSqWidth = 2 * LevelWidth;
  localparam int unsigned ExcessWidth = MagSqWidth + 1;
  localparam int unsigned Pairs = MagSqWidth / 2;
  localparam int unsigned ShiftWidth = $clog2(Pairs);
  localparam int unsigned IndexBits = 9;
  localparam int unsigned RemainderBits = 12;
  localparam int unsigned ValueWidth = 21;
  localparam int unsigned StepWidth = 12;
  localparam int unsigned ProductWidth = StepWidth + RemainderBits;
  localparam int unsigned RootWidth = ValueWidth;

  // ---------------------------------------------------------------------------
  // Squares of the sample and of the clip level
  // ---------------------------------------------------------------------------
  // The squares are taken straight from the clip input, as the clip does,
  // which leaves a stage for the table read of the square root.
  logic [       Lanes-1:0][SquareWidth-1:0] square_i_q;
  logic [       Lanes-1:0][SquareWidth-1:0] square_q_q;
  logic [LevelSqWidth-1:0]                  level_sq_q;
  logic                                     square_enable_q;

  // (-2^15)^2 = 2^30 is the largest square, so the sign bit of the product is dropped
  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      square_i_q[l] <= SquareWidth'(v[l].i * v[l].i);
      square_q_q[l] <= SquareWidth'(v[l].q * v[l].q);
    end
    level_sq_q      <= clip_level * clip_level;
    square_enable_q <= clip_enable;
  end

  // ---------------------------------------------------------------------------
  // Squared magnitude and clip
  // ---------------------------------------------------------------------------
  // The excess over the squared level is a three-operand sum beside the plain
  // sum, so the clip decision does not wait for the carry of the magnitude.
  logic [Lanes-1:0][MagSqWidth-1:0] mag_sq;
  logic [Lanes-1:0][MagSqWidth-1:0] clipped_q;

  always_comb begin
    logic signed [ExcessWidth-1:0] excess;
    for (int l = 0; l < Lanes; l++) begin
      mag_sq[l] = MagSqWidth'(square_i_q[l]) + MagSqWidth'(square_q_q[l]);
      excess = $signed(ExcessWidth'(square_i_q[l])) + $signed(ExcessWidth'(square_q_q[l])) -
          $signed(ExcessWidth'(level_sq_q));
      if (square_enable_q && excess > 0) begin
        mag_sq[l] = MagSqWidth'(level_sq_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    clipped_q <= mag_sq;
  end

  // ---------------------------------------------------------------------------
  // Normalization
  // ---------------------------------------------------------------------------
  logic [Lanes-1:0][ShiftWidth-1:0] lead;
  logic [Lanes-1:0][MagSqWidth-1:0] normalized_q;
  logic [Lanes-1:0][ShiftWidth-1:0] lead_q;

  // leading zero pairs, so that the shift is even
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      lead[l] = '0;
      for (int p = 0; p < Pairs; p++) begin
        if (clipped_q[l][2*p+:2] != 2'b00) begin
          lead[l] = ShiftWidth'(Pairs - 1 - p);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      normalized_q[l] <= clipped_q[l] << (2 * lead[l]);
      lead_q[l]       <= lead[l];
    end
  end

  // ---------------------------------------------------------------------------
  // Square-root table
  // ---------------------------------------------------------------------------
  logic [Lanes-1:0][   ValueWidth-1:0] value_q;
  logic [Lanes-1:0][    StepWidth-1:0] step_q;
  logic [Lanes-1:0][RemainderBits-1:0] remainder_q;
  logic [Lanes-1:0][   ShiftWidth-1:0] shift_q;

  // A zero magnitude indexes no table entry and reads zero, which is R(0).
  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      {value_q[l], step_q[l]} <= sqrt_entry(normalized_q[l][MagSqWidth-1-:IndexBits]);
      remainder_q[l] <= normalized_q[l][MagSqWidth-IndexBits-1-:RemainderBits];
      shift_q[l] <= lead_q[l];
    end
  end

  // ---------------------------------------------------------------------------
  // Interpolation product
  // ---------------------------------------------------------------------------
  logic [Lanes-1:0][  ValueWidth-1:0] base_q;
  logic [Lanes-1:0][  ShiftWidth-1:0] product_shift_q;

  // the fraction bits of the product below 2^-12 are dropped by the floor
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Lanes-1:0][ProductWidth-1:0] product_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      base_q[l]          <= value_q[l];
      product_q[l]       <= step_q[l] * remainder_q[l];
      product_shift_q[l] <= shift_q[l];
    end
  end

  // ---------------------------------------------------------------------------
  // Root sum, denormalization and limit
  // ---------------------------------------------------------------------------
  logic [Lanes-1:0][RootWidth-1:0] root;
  logic [Lanes-1:0][RootWidth-1:0] scaled;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      root[l]   = base_q[l] + RootWidth'(product_q[l][ProductWidth-1:RemainderBits]);
      scaled[l] = root[l] >> ({1'b0, product_shift_q[l]} + 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      magnitude[l] <= (scaled[l] > RootWidth'(MagOne)) ? MagOne : MagWidth'(scaled[l]);
    end
  end

endmodule
