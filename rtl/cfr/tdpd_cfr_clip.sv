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
  localparam int unsigned SquareWidth = MagSqBits - 1;
  localparam int unsigned LevelSqWidth = 2 * LevelWidth;
  localparam int unsigned ProductWidth = SampleWidth + LevelWidth;
  localparam int unsigned ShiftWidth = $clog2(MagSqBits / 2);
  localparam int unsigned RootWidth = 18;
  localparam int unsigned ScaledWidth = MagSqBits;
  localparam int unsigned OutFrac = 31;
  localparam int unsigned FullWidth = ScaledWidth + RootWidth + 1;
  localparam int unsigned RoundWidth = FullWidth - OutFrac;
  localparam logic [LevelWidth-1:0] LevelMax = '1;
  localparam logic signed [SampleWidth-1:0] SampleMax = {1'b0, {(SampleWidth - 1) {1'b1}}};
  localparam logic signed [SampleWidth-1:0] SampleMin = {1'b1, {(SampleWidth - 1) {1'b0}}};

  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [ScaledWidth-1:0] scaled_t;
  typedef logic signed [FullWidth-1:0] full_t;
  typedef logic signed [RoundWidth-1:0] round_t;

  // ---------------------------------------------------------------------------
  // Pipeline registers, one group per edge
  // ---------------------------------------------------------------------------
  logic     [  LevelWidth-1:0]                  level_limited;

  beat_t                                        beat_q        [4];
  logic                                         enable_q;
  logic     [LevelSqWidth-1:0]                  level_sq_q;
  logic     [       Lanes-1:0][SquareWidth-1:0] square_i_q;
  logic     [       Lanes-1:0][SquareWidth-1:0] square_q_q;
  product_t [       Lanes-1:0]                  product_i_q   [3];
  product_t [       Lanes-1:0]                  product_q_q   [3];
  logic     [       Lanes-1:0][  MagSqBits-1:0] mag_q;
  logic     [       Lanes-1:0]                  over_q        [3];
  scaled_t  [       Lanes-1:0]                  scaled_i_q;
  scaled_t  [       Lanes-1:0]                  scaled_q_q;
  logic     [       Lanes-1:0][ ShiftWidth-1:0] shift;
  logic     [       Lanes-1:0][  RootWidth-1:0] root;

  assign level_limited = level[SampleWidth-1] ? LevelMax : level[LevelWidth-1:0];

  // ---------------------------------------------------------------------------
  // Squares and level products
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q[0]  <= '0;
      enable_q   <= 1'b0;
      level_sq_q <= '0;
    end else begin
      beat_q[0]  <= in;
      enable_q   <= enable;
      level_sq_q <= level_limited * level_limited;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      square_i_q[l]     <= SquareWidth'(in.data[l].i * in.data[l].i);
      square_q_q[l]     <= SquareWidth'(in.data[l].q * in.data[l].q);
      product_i_q[0][l] <= in.data[l].i * $signed({1'b0, level_limited});
      product_q_q[0][l] <= in.data[l].q * $signed({1'b0, level_limited});
    end
  end

  // ---------------------------------------------------------------------------
  // Magnitude and clip decision
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q[1] <= '0;
      over_q[0] <= '0;
    end else begin
      beat_q[1] <= beat_q[0];
      for (int l = 0; l < Lanes; l++) begin
        over_q[0][l] <= enable_q &&
            ({1'b0, square_i_q[l]} + {1'b0, square_q_q[l]} > MagSqBits'(level_sq_q));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      mag_q[l] <= {1'b0, square_i_q[l]} + {1'b0, square_q_q[l]};
    end
    product_i_q[1] <= product_i_q[0];
    product_q_q[1] <= product_q_q[0];
  end

  always_ff @(posedge clk) begin
    product_i_q[2] <= product_i_q[1];
    product_q_q[2] <= product_q_q[1];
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
      scaled_i_q[l] <= ScaledWidth'(product_i_q[2][l]) <<< shift[l];
      scaled_q_q[l] <= ScaledWidth'(product_q_q[2][l]) <<< shift[l];
    end
  end

  // ---------------------------------------------------------------------------
  // Scale, round and select
  // ---------------------------------------------------------------------------
  function automatic logic signed [SampleWidth-1:0] scale(input scaled_t operand,
                                                          input logic [RootWidth-1:0] factor);
    // the low product bits only reach the result through the rounding half
    /* verilator lint_off UNUSEDSIGNAL */
    full_t  full;
    /* verilator lint_on UNUSEDSIGNAL */
    round_t halves;
    round_t rounded;
    full    = operand * $signed({1'b0, factor});
    halves  = full[FullWidth-1:OutFrac];
    rounded = (halves + round_t'(1)) >>> 1;
    if (rounded > round_t'(SampleMax)) return SampleMax;
    if (rounded < round_t'(SampleMin)) return SampleMin;
    return rounded[SampleWidth-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out <= '0;
    end else begin
      out.valid <= beat_q[3].valid;
      for (int l = 0; l < Lanes; l++) begin
        if (!beat_q[3].valid) begin
          out.data[l] <= '0;
        end else if (over_q[2][l]) begin
          out.data[l].i <= scale(scaled_i_q[l], root[l]);
          out.data[l].q <= scale(scaled_q_q[l], root[l]);
        end else begin
          out.data[l] <= beat_q[3].data[l];
        end
      end
    end
  end

endmodule
