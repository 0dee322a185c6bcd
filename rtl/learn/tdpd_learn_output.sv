// =============================================================================
// tdpd_learn_output.sv : recomputed actuator output and its terms
// =============================================================================

module tdpd_learn_output
  import tdpd_pkg::*;
  import tdpd_learn_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               flush,
    input  logic               latch,
    input  bins_t              gains,
    input  sample_t [Taps-1:0] samples,
    output logic               out_valid,
    output entry_t             out_entry,
    output narrow_t            out_square,
    output narrow_t            out_product
);

  localparam int unsigned MulWidth = SampleWidth + GainWidth;
  localparam int unsigned LowWidth = 12;
  localparam int unsigned HalfWidth = SampleWidth + LowWidth + 1;
  localparam int unsigned OutWidth = MulWidth + 4;
  localparam int unsigned Stages = 6;
  localparam int unsigned TermStages = 9;
  localparam int unsigned MagWidth = 2 * SampleWidth;
  localparam int unsigned SquareWidth = 2 * SampleWidth + 3;
  localparam int unsigned RootWidth = 18;
  localparam int unsigned RsqrtShiftWidth = $clog2(MagWidth / 2);
  localparam int unsigned RawWidth = SampleWidth + RootWidth + 1;
  localparam int unsigned ScaleWidth = SampleWidth + RootWidth + 16;
  localparam int unsigned MixWidth = SampleWidth + RootWidth + 2;

  typedef logic signed [GainWidth-1:0] gain_t;
  typedef logic signed [HalfWidth-1:0] half_t;
  typedef logic signed [OutWidth-1:0] wide_t;
  typedef logic signed [SquareWidth-1:0] square_t;
  typedef logic signed [MixWidth-1:0] mix_t;

  function automatic gain_t round_gain(input logic signed [SumWidth-1:0] value);
    logic signed [SumWidth-1:0] rounded;
    rounded = (value + SumWidth'(1 << 11)) >>> 12;
    if (rounded > SumWidth'((1 << (GainWidth - 1)) - 1)) return gain_t'((1 << (GainWidth - 1)) - 1);
    if (rounded < -SumWidth'(1 << (GainWidth - 1))) return gain_t'(-(1 << (GainWidth - 1)));
    return gain_t'(rounded);
  endfunction

  // sample times the upper and the lower bits of a gain
  function automatic half_t high_product(input logic signed [SampleWidth-1:0] sample,
                                         input logic signed [GainWidth-LowWidth-1:0] high);
    return half_t'(sample) * half_t'(high);
  endfunction

  function automatic half_t low_product(input logic signed [SampleWidth-1:0] sample,
                                        input logic [LowWidth-1:0] low);
    return half_t'(sample) * half_t'({1'b0, low});
  endfunction

  function automatic logic signed [SampleWidth-1:0] round_sample(input wide_t value);
    wide_t rounded;
    rounded = (value + OutWidth'(1 << 19)) >>> 20;
    if (rounded > OutWidth'(32767)) return 16'sd32767;
    if (rounded < -OutWidth'(32768)) return -16'sd32768;
    return SampleWidth'(rounded);
  endfunction

  // ---------------------------------------------------------------------------
  // Gains and products
  // ---------------------------------------------------------------------------
  gain_t   [Taps-1:0] gain_re;
  gain_t   [Taps-1:0] gain_im;
  sample_t [Taps-1:0] held;
  half_t   [Taps-1:0][3:0] part_high;
  half_t   [Taps-1:0][3:0] part_low;
  wide_t   [Taps-1:0][3:0] part;
  wide_t   [Taps-1:0] product_re;
  wide_t   [Taps-1:0] product_im;
  wide_t   [Taps/2-1:0] pair_re;
  wide_t   [Taps/2-1:0] pair_im;
  wide_t   [1:0] quad_re;
  wide_t   [1:0] quad_im;
  sample_t result;
  logic    [Stages-1:0] valid_pipe;

  always_comb begin
    for (int q = 0; q < Taps; q++) begin
      for (int i = 0; i < 4; i++) begin
        part[q][i] = (wide_t'(part_high[q][i]) <<< LowWidth) + wide_t'(part_low[q][i]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < Taps; q++) begin
      gain_re[q]    <= round_gain(gains[q].re);
      gain_im[q]    <= round_gain(gains[q].im);
      held[q]       <= samples[q];
      part_high[q][0] <= high_product(held[q].i, gain_re[q][GainWidth-1:LowWidth]);
      part_high[q][1] <= high_product(held[q].q, gain_im[q][GainWidth-1:LowWidth]);
      part_high[q][2] <= high_product(held[q].i, gain_im[q][GainWidth-1:LowWidth]);
      part_high[q][3] <= high_product(held[q].q, gain_re[q][GainWidth-1:LowWidth]);
      part_low[q][0] <= low_product(held[q].i, gain_re[q][LowWidth-1:0]);
      part_low[q][1] <= low_product(held[q].q, gain_im[q][LowWidth-1:0]);
      part_low[q][2] <= low_product(held[q].i, gain_im[q][LowWidth-1:0]);
      part_low[q][3] <= low_product(held[q].q, gain_re[q][LowWidth-1:0]);
      product_re[q] <= part[q][0] - part[q][1];
      product_im[q] <= part[q][2] + part[q][3];
    end
    for (int q = 0; q < Taps / 2; q++) begin
      pair_re[q] <= product_re[2*q] + product_re[2*q+1];
      pair_im[q] <= product_im[2*q] + product_im[2*q+1];
    end
    for (int q = 0; q < 2; q++) begin
      quad_re[q] <= pair_re[2*q] + pair_re[2*q+1];
      quad_im[q] <= pair_im[2*q] + pair_im[2*q+1];
    end
    result.i <= round_sample(quad_re[0] + quad_re[1]);
    result.q <= round_sample(quad_im[0] + quad_im[1]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[Stages-2:0], latch};
    end
  end

  // ---------------------------------------------------------------------------
  // Power rows, square, phasor
  // ---------------------------------------------------------------------------
  logic [PowOrders:1][PowWidth-1:0] pow;
  logic [PowOrders:1][PowWidth-1:0] pow_held;

  tdpd_pow #(
      .Orders(PowOrders)
  ) u_pow (
      .clk   (clk),
      .enable(1'b1),
      .sample(result),
      .pow   (pow)
  );

  logic signed [MagWidth:0] square_i;
  logic signed [MagWidth:0] square_q;
  logic signed [MagWidth:0] square_iq;
  logic [MagWidth-1:0] magnitude;
  square_t square_re;
  square_t square_im;
  logic [RsqrtShiftWidth-1:0] root_shift;
  logic [RootWidth-1:0] root;
  logic [TermStages-1:0] term_valid;
  sample_t [TermStages-1:0] sample_pipe;
  logic [TermStages-1:0] zero_pipe;
  logic [1:0][RsqrtShiftWidth-1:0] shift_held;
  logic signed [RawWidth-1:0] raw_re;
  logic signed [RawWidth-1:0] raw_im;
  narrow_t phasor;
  narrow_t [TermStages-1:2] square_pipe;
  mix_t [3:0] mix;
  mix_t mixed_re;
  mix_t mixed_im;
  narrow_t product;

  tdpd_rsqrt #(
      .MagWidth(MagWidth)
  ) u_rsqrt (
      .clk  (clk),
      .mag  (magnitude),
      .shift(root_shift),
      .root (root)
  );

  // The saturation is kept as a guard and left out of coverage, because no
  // 16-bit sample reaches it. Q and R stay within 2^16 and rho within 2^16 plus
  // the root's error, where the limit is 2^17 - 1.
  function automatic logic signed [RowWidth-1:0] round_narrow(
      input logic signed [ScaleWidth-1:0] value, input int unsigned bits);
    logic signed [ScaleWidth-1:0] rounded;
    rounded = (value + (ScaleWidth'(1) <<< (bits - 1))) >>> bits;
    /* verilator coverage_off */
    if (rounded > ScaleWidth'((1 << (RowWidth - 1)) - 1))
      return RowWidth'((1 << (RowWidth - 1)) - 1);
    if (rounded < -ScaleWidth'(1 << (RowWidth - 1))) return RowWidth'(-(1 << (RowWidth - 1)));
    /* verilator coverage_on */
    return RowWidth'(rounded);
  endfunction

  // stage 1, component products
  always_ff @(posedge clk) begin
    square_i  <= (MagWidth + 1)'(result.i) * (MagWidth + 1)'(result.i);
    square_q  <= (MagWidth + 1)'(result.q) * (MagWidth + 1)'(result.q);
    square_iq <= (MagWidth + 1)'(result.i) * (MagWidth + 1)'(result.q);
  end

  // stage 2, magnitude and square
  always_ff @(posedge clk) begin
    magnitude <= MagWidth'(square_i + square_q);
    square_re <= SquareWidth'(square_i) - SquareWidth'(square_q);
    square_im <= SquareWidth'(square_iq) <<< 1;
  end

  // stage 3, square rounded, shift of the root
  always_ff @(posedge clk) begin
    square_pipe[2].re <= round_narrow(ScaleWidth'(square_re), 15);
    square_pipe[2].im <= round_narrow(ScaleWidth'(square_im), 15);
    shift_held        <= {shift_held[0], root_shift};
    for (int s = 3; s < TermStages; s++) begin
      square_pipe[s] <= square_pipe[s-1];
    end
  end

  // stage 4, root times sample
  always_ff @(posedge clk) begin
    raw_re <= RawWidth'(sample_pipe[3].i) * RawWidth'({1'b0, root});
    raw_im <= RawWidth'(sample_pipe[3].q) * RawWidth'({1'b0, root});
  end

  // stage 5, phasor, scaled by 2^shift
  always_ff @(posedge clk) begin
    phasor.re <= zero_pipe[4] ? '0 : round_narrow(ScaleWidth'(raw_re) <<< shift_held[1], 16);
    phasor.im <= zero_pipe[4] ? '0 : round_narrow(ScaleWidth'(raw_im) <<< shift_held[1], 16);
  end

  // stage 6, sample times phasor
  always_ff @(posedge clk) begin
    mix[0] <= MixWidth'(sample_pipe[5].i) * MixWidth'(phasor.re);
    mix[1] <= MixWidth'(sample_pipe[5].q) * MixWidth'(phasor.im);
    mix[2] <= MixWidth'(sample_pipe[5].i) * MixWidth'(phasor.im);
    mix[3] <= MixWidth'(sample_pipe[5].q) * MixWidth'(phasor.re);
  end

  // stage 7, product sums
  always_ff @(posedge clk) begin
    mixed_re <= mix[0] - mix[1];
    mixed_im <= mix[2] + mix[3];
  end

  // stage 8, product rounded, rows aligned
  always_ff @(posedge clk) begin
    product.re <= round_narrow(ScaleWidth'(mixed_re), 16);
    product.im <= round_narrow(ScaleWidth'(mixed_im), 16);
    pow_held   <= pow;
  end

  always_ff @(posedge clk) begin
    sample_pipe[0] <= result;
    zero_pipe[0]   <= (result.i == '0) && (result.q == '0);
    for (int s = 1; s < TermStages; s++) begin
      sample_pipe[s] <= sample_pipe[s-1];
      zero_pipe[s]   <= zero_pipe[s-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      term_valid <= '0;
    end else begin
      term_valid <= {term_valid[TermStages-2:0], valid_pipe[Stages-1]};
    end
  end

  // rows leave the table eight cycles after result and wait one more
  always_comb begin
    out_valid         = term_valid[TermStages-1];
    out_entry.value   = sample_pipe[TermStages-1];
    out_entry.rows    = '0;
    out_entry.rows[0] = RowWidth'(1 << (RowWidth - 1));
    for (int k = 1; k < MaxOrder; k++) begin
      out_entry.rows[k] = pow_held[k];
    end
    out_square  = square_pipe[TermStages-1];
    out_product = product;
  end

endmodule
