// =============================================================================
// tdpd_learn_grad.sv : corrected error, gradient terms and update terms
// =============================================================================

module tdpd_learn_grad
  import tdpd_pkg::*;
  import tdpd_learn_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        flush,
    input  logic                        clear_sums,
    input  logic    [              2:0] memory,
    // error
    input  logic                        diff_latch,
    input  bins_t                       diff_output,
    input  bins_t                       diff_captured,
    input  sample_t [         Taps-1:0] output_samples,
    input  sample_t [         Taps-1:0] captured_samples,
    input  sample_t                     reference,
    input  sample_t                     observed,
    input  logic                        observation_valid,
    // gradient
    input  logic                        grad_latch,
    input  bins_t                       grad_s,
    input  bins_t                       grad_b,
    input  narrow_t [         Taps-1:0] squares,
    input  narrow_t [         Taps-1:0] products,
    input  coef_t   [         Taps-1:0] linear,
    input  logic    [   CapAddrWidth:0] sample_index,
    output logic                        beta_done,
    // update terms
    input  logic                        term_start,
    input  logic    [EpsIndexWidth-1:0] term_index,
    input  sample_t [         Taps-1:0] term_samples,
    output terms_t                      terms,
    output logic    [  EnergyWidth-1:0] err_sum,
    output logic    [  EnergyWidth-1:0] ref_sum
);

  localparam int unsigned DiffWidth = SampleWidth + GainWidth + 4;
  localparam int unsigned LowWidth = 13;
  localparam int unsigned HalfWidth = ErrorWidth + LowWidth + 1;
  localparam int unsigned SquareWidth = 2 * SampleWidth + 1;

  typedef logic signed [DiffWidth-1:0] diff_t;
  typedef logic signed [SumWidth-1:0] wide_t;

  function automatic wide_t round_wide(input wide_t value, input int unsigned bits);
    return (value + (SumWidth'(1) <<< (bits - 1))) >>> bits;
  endfunction

  function automatic wide_t saturate(input wide_t value, input int unsigned bits);
    wide_t top;
    top = (SumWidth'(1) <<< (bits - 1)) - 1;
    if (value > top) return top;
    if (value < -top - 1) return -top - 1;
    return value;
  endfunction

  // Each product is formed at the width of its operands and then extended.
  // Products of whole 64-bit words were the latest paths of the engine,
  // although the operands are saturated far narrower. The upper bits of the
  // 64-bit arguments are never read, so the unused-signal lint is waived here.
  typedef logic signed [SampleWidth+GainWidth-1:0] gain_product_t;
  typedef logic signed [CoefWidth+RowWidth-1:0] row_product_t;
  typedef logic signed [RowWidth+WideGainWidth-1:0] sum_product_t;
  typedef logic signed [EpsWidth+SampleWidth-1:0] mix_product_t;
  typedef logic signed [GainWidth-1:0] gain_t;
  typedef logic signed [WideGainWidth-1:0] wide_gain_t;
  typedef logic signed [EpsWidth-1:0] eps_t;
  typedef logic signed [HalfWidth-1:0] half_t;
  typedef logic [SquareWidth-1:0] square_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic wide_t gain_product(input logic signed [SampleWidth-1:0] sample,
                                         input wide_t gain);
    return wide_t'(gain_product_t'(sample) * gain_product_t'(gain_t'(gain)));
  endfunction

  function automatic wide_t row_product(input logic signed [CoefWidth-1:0] coefficient,
                                        input logic signed [RowWidth-1:0] row);
    return wide_t'(row_product_t'(coefficient) * row_product_t'(row));
  endfunction

  function automatic wide_t sum_product(input logic signed [RowWidth-1:0] row, input wide_t sum);
    return wide_t'(sum_product_t'(row) * sum_product_t'(wide_gain_t'(sum)));
  endfunction

  // e times the upper and the lower bits of a 26-bit gradient
  function automatic half_t high_product(input logic signed [ErrorWidth-1:0] error_part,
                                         input wide_t gradient);
    return half_t'(error_part) * half_t'($signed(gradient[WideGainWidth-1:LowWidth]));
  endfunction

  function automatic half_t low_product(input logic signed [ErrorWidth-1:0] error_part,
                                        input wide_t gradient);
    return half_t'(error_part) * half_t'($signed({1'b0, gradient[LowWidth-1:0]}));
  endfunction

  function automatic square_t square(input logic signed [ErrorWidth-1:0] value);
    logic signed [2*ErrorWidth-1:0] product;
    product = (2 * ErrorWidth)'(value) * (2 * ErrorWidth)'(value);
    return square_t'(product);
  endfunction

  function automatic wide_t join_halves(input half_t high, input half_t low);
    return (wide_t'(high) <<< LowWidth) + wide_t'(low);
  endfunction

  function automatic wide_t mix_product(input wide_t eps,
                                        input logic signed [SampleWidth-1:0] sample);
    return wide_t'(mix_product_t'(eps_t'(eps)) * mix_product_t'(sample));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Corrected error
  // ---------------------------------------------------------------------------
  wide_t [Taps-1:0] output_gain_re;
  wide_t [Taps-1:0] output_gain_im;
  wide_t [Taps-1:0] captured_gain_re;
  wide_t [Taps-1:0] captured_gain_im;
  sample_t [Taps-1:0] output_held;
  sample_t [Taps-1:0] captured_held;
  logic signed [SampleWidth-1:0] reference_re;
  logic signed [SampleWidth-1:0] reference_im;
  wide_t residual_re;
  wide_t residual_im;
  wide_t [Taps-1:0][3:0] part_re;
  wide_t [Taps-1:0][3:0] part_im;
  diff_t [Taps-1:0] term_re;
  diff_t [Taps-1:0] term_im;
  diff_t [Taps/2-1:0] pair_re;
  diff_t [Taps/2-1:0] pair_im;
  diff_t [1:0] quad_re;
  diff_t [1:0] quad_im;
  wide_t model_re;
  wide_t model_im;
  logic [5:0] diff_pipe;
  error_t error;
  logic error_valid;
  logic beta_start;
  logic beta_product;
  logic [EnergyWidth-1:0] reference_energy;
  logic sample_observed;

  always_ff @(posedge clk) begin
    for (int m = 0; m < Taps; m++) begin
      output_gain_re[m] <= saturate(round_wide(diff_output[m].re, 12), GainWidth);
      output_gain_im[m] <= saturate(round_wide(diff_output[m].im, 12), GainWidth);
      captured_gain_re[m] <= saturate(round_wide(diff_captured[m].re, 12), GainWidth);
      captured_gain_im[m] <= saturate(round_wide(diff_captured[m].im, 12), GainWidth);
      output_held[m] <= output_samples[m];
      captured_held[m] <= captured_samples[m];
      part_re[m][0] <= gain_product(output_held[m].i, output_gain_re[m]);
      part_re[m][1] <= gain_product(output_held[m].q, output_gain_im[m]);
      part_re[m][2] <= gain_product(captured_held[m].i, captured_gain_re[m]);
      part_re[m][3] <= gain_product(captured_held[m].q, captured_gain_im[m]);
      part_im[m][0] <= gain_product(output_held[m].i, output_gain_im[m]);
      part_im[m][1] <= gain_product(output_held[m].q, output_gain_re[m]);
      part_im[m][2] <= gain_product(captured_held[m].i, captured_gain_im[m]);
      part_im[m][3] <= gain_product(captured_held[m].q, captured_gain_re[m]);
      term_re[m] <= DiffWidth'(part_re[m][0] - part_re[m][1] - part_re[m][2] + part_re[m][3]);
      term_im[m] <= DiffWidth'(part_im[m][0] + part_im[m][1] - part_im[m][2] - part_im[m][3]);
    end
    for (int m = 0; m < Taps / 2; m++) begin
      pair_re[m] <= term_re[2*m] + term_re[2*m+1];
      pair_im[m] <= term_im[2*m] + term_im[2*m+1];
    end
    for (int m = 0; m < 2; m++) begin
      quad_re[m] <= pair_re[2*m] + pair_re[2*m+1];
      quad_im[m] <= pair_im[2*m] + pair_im[2*m+1];
    end
    model_re <= wide_t'(quad_re[0]) + wide_t'(quad_re[1]);
    model_im <= wide_t'(quad_im[0]) + wide_t'(quad_im[1]);
    // an unobserved sample adds no reference energy
    if (diff_latch) begin
      reference_re    <= observation_valid ? reference.i : '0;
      reference_im    <= observation_valid ? reference.q : '0;
      residual_re     <= (wide_t'(reference.i) - wide_t'(observed.i)) <<< 20;
      residual_im     <= (wide_t'(reference.q) - wide_t'(observed.q)) <<< 20;
      sample_observed <= observation_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      diff_pipe   <= '0;
      error_valid <= 1'b0;
    end else begin
      diff_pipe <= {diff_pipe[4:0], diff_latch};
      if (diff_pipe[5]) begin
        error_valid <= 1'b1;
      end else if (beta_start) begin
        error_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (diff_pipe[5]) begin
      if (sample_observed) begin
        error.re <= ErrorWidth'(saturate(round_wide(residual_re - model_re, 20), ErrorWidth));
        error.im <= ErrorWidth'(saturate(round_wide(residual_im - model_im, 20), ErrorWidth));
      end else begin
        error <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Block sums
  // ---------------------------------------------------------------------------
  square_t [1:0] reference_square;
  square_t [1:0] error_square;

  always_ff @(posedge clk) begin
    if (diff_pipe[0]) begin
      reference_square[0] <= square(ErrorWidth'(reference_re));
      reference_square[1] <= square(ErrorWidth'(reference_im));
    end
    if (beta_start) begin
      error_square[0] <= square(error.re);
      error_square[1] <= square(error.im);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear_sums) begin
      err_sum          <= '0;
      reference_energy <= '0;
    end else begin
      if (diff_pipe[1]) begin
        reference_energy <= reference_energy + EnergyWidth'(reference_square[0]) +
            EnergyWidth'(reference_square[1]);
      end
      if (beta_product) begin
        err_sum <= err_sum + EnergyWidth'(error_square[0]) + EnergyWidth'(error_square[1]);
      end
    end
  end

  assign ref_sum = reference_energy;

  // ---------------------------------------------------------------------------
  // Gradient terms A' and B'
  // ---------------------------------------------------------------------------
  wide_t [Taps-1:0] s_re;
  wide_t [Taps-1:0] s_im;
  wide_t [Taps-1:0] b_re;
  wide_t [Taps-1:0] b_im;
  narrow_t [Taps-1:0] square_held;
  narrow_t [Taps-1:0] product_held;
  coef_t [Taps-1:0] linear_held;
  wide_t [Taps-1:0][3:0] a_part_re;
  wide_t [Taps-1:0][3:0] a_part_im;
  wide_t [Taps-1:0] a_re;
  wide_t [Taps-1:0] a_im;
  wide_t [Taps-1:0] a_round_re;
  wide_t [Taps-1:0] a_round_im;
  wide_t [Taps-1:0][1:0] b_held_re;
  wide_t [Taps-1:0][1:0] b_held_im;
  logic [CapAddrWidth:0] index_pipe[3];
  logic [2:0] grad_pipe;
  logic grad_ready;
  logic [CapAddrWidth:0] beta_index;

  always_ff @(posedge clk) begin
    for (int r = 0; r < Taps; r++) begin
      s_re[r] <= saturate(round_wide(grad_s[r].re, 12), WideGainWidth);
      s_im[r] <= saturate(round_wide(grad_s[r].im, 12), WideGainWidth);
      b_re[r] <= saturate(round_wide(grad_b[r].re, 12), WideGainWidth);
      b_im[r] <= saturate(round_wide(grad_b[r].im, 12), WideGainWidth);
      square_held[r] <= squares[r];
      product_held[r] <= products[r];
      linear_held[r] <= linear[r];
      a_part_re[r][0] <= row_product(linear_held[r].re, product_held[r].re);
      a_part_re[r][1] <= row_product(linear_held[r].im, product_held[r].im);
      a_part_re[r][2] <= sum_product(square_held[r].re, s_re[r]);
      a_part_re[r][3] <= sum_product(square_held[r].im, s_im[r]);
      a_part_im[r][0] <= row_product(linear_held[r].re, product_held[r].im);
      a_part_im[r][1] <= row_product(linear_held[r].im, product_held[r].re);
      a_part_im[r][2] <= sum_product(square_held[r].re, s_im[r]);
      a_part_im[r][3] <= sum_product(square_held[r].im, s_re[r]);
      a_re[r] <= ((a_part_re[r][0] - a_part_re[r][1]) <<< 5) + a_part_re[r][2] - a_part_re[r][3];
      a_im[r] <= ((a_part_im[r][0] + a_part_im[r][1]) <<< 5) + a_part_im[r][2] + a_part_im[r][3];
      b_held_re[r] <= {b_held_re[r][0], b_re[r]};
      b_held_im[r] <= {b_held_im[r][0], b_im[r]};
      if (grad_pipe[2]) begin
        a_round_re[r] <= saturate(round_wide(a_re[r], 15), WideGainWidth);
        a_round_im[r] <= saturate(round_wide(a_im[r], 15), WideGainWidth);
      end
    end
    if (grad_latch) begin
      index_pipe[0] <= sample_index;
    end
    index_pipe[1] <= index_pipe[0];
    if (grad_pipe[2]) begin
      index_pipe[2] <= index_pipe[1];
    end
  end

  // B' is captured with A' and both wait for the error
  wide_t [Taps-1:0] b_round_re;
  wide_t [Taps-1:0] b_round_im;

  always_ff @(posedge clk) begin
    if (grad_pipe[2]) begin
      for (int r = 0; r < Taps; r++) begin
        b_round_re[r] <= b_held_re[r][1];
        b_round_im[r] <= b_held_im[r][1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      grad_pipe  <= '0;
      grad_ready <= 1'b0;
    end else begin
      grad_pipe <= {grad_pipe[1:0], grad_latch};
      if (grad_pipe[2]) begin
        grad_ready <= 1'b1;
      end else if (beta_start) begin
        grad_ready <= 1'b0;
      end
    end
  end

  assign beta_start = grad_ready & error_valid;

  // ---------------------------------------------------------------------------
  // beta and the regrouped sums
  // ---------------------------------------------------------------------------
  half_t [Taps-1:0][3:0] beta_high_re;
  half_t [Taps-1:0][3:0] beta_high_im;
  half_t [Taps-1:0][3:0] beta_low_re;
  half_t [Taps-1:0][3:0] beta_low_im;
  wide_t [Taps-1:0][3:0] beta_part_re;
  wide_t [Taps-1:0][3:0] beta_part_im;
  wide_t [Taps-1:0] beta_re;
  wide_t [Taps-1:0] beta_im;
  logic beta_valid;
  wide_t [EpsDepth-1:0] eps_re;
  wide_t [EpsDepth-1:0] eps_im;

  always_comb begin
    for (int r = 0; r < Taps; r++) begin
      for (int i = 0; i < 4; i++) begin
        beta_part_re[r][i] = join_halves(beta_high_re[r][i], beta_low_re[r][i]);
        beta_part_im[r][i] = join_halves(beta_high_im[r][i], beta_low_im[r][i]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beta_start) begin
      for (int r = 0; r < Taps; r++) begin
        beta_high_re[r][0] <= high_product(error.re, a_round_re[r]);
        beta_high_re[r][1] <= high_product(error.im, a_round_im[r]);
        beta_high_re[r][2] <= high_product(error.re, b_round_re[r]);
        beta_high_re[r][3] <= high_product(error.im, b_round_im[r]);
        beta_high_im[r][0] <= high_product(error.re, a_round_im[r]);
        beta_high_im[r][1] <= high_product(error.im, a_round_re[r]);
        beta_high_im[r][2] <= high_product(error.re, b_round_im[r]);
        beta_high_im[r][3] <= high_product(error.im, b_round_re[r]);
        beta_low_re[r][0]  <= low_product(error.re, a_round_re[r]);
        beta_low_re[r][1]  <= low_product(error.im, a_round_im[r]);
        beta_low_re[r][2]  <= low_product(error.re, b_round_re[r]);
        beta_low_re[r][3]  <= low_product(error.im, b_round_im[r]);
        beta_low_im[r][0]  <= low_product(error.re, a_round_im[r]);
        beta_low_im[r][1]  <= low_product(error.im, a_round_re[r]);
        beta_low_im[r][2]  <= low_product(error.re, b_round_im[r]);
        beta_low_im[r][3]  <= low_product(error.im, b_round_re[r]);
      end
      beta_index <= index_pipe[2];
    end
    if (beta_product) begin
      for (int r = 0; r < Taps; r++) begin
        beta_re[r] <= beta_part_re[r][0] + beta_part_re[r][1] + beta_part_re[r][2] -
            beta_part_re[r][3];
        beta_im[r] <= beta_part_im[r][0] - beta_part_im[r][1] + beta_part_im[r][2] +
            beta_part_im[r][3];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      beta_product <= 1'b0;
      beta_valid   <= 1'b0;
      beta_done    <= 1'b0;
    end else begin
      beta_product <= beta_start;
      beta_valid   <= beta_product;
      beta_done    <= beta_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (beta_valid) begin
      for (int r = 0; r < Taps; r++) begin
        logic [EpsIndexWidth-1:0] slot;
        slot = EpsIndexWidth'(beta_index - (CapAddrWidth + 1)'(r));
        if (r <= int'(memory) && beta_index >= (CapAddrWidth + 1)'(r)) begin
          if (r == 0) begin
            eps_re[slot] <= beta_re[r];
            eps_im[slot] <= beta_im[r];
          end else begin
            eps_re[slot] <= eps_re[slot] + beta_re[r];
            eps_im[slot] <= eps_im[slot] + beta_im[r];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Update terms E_q, three cycles from term_start
  // ---------------------------------------------------------------------------
  wide_t eps_round_re;
  wide_t eps_round_im;
  sample_t [Taps-1:0] term_held;
  wide_t [Taps-1:0][1:0] mix_re;
  wide_t [Taps-1:0][1:0] mix_im;

  always_ff @(posedge clk) begin
    if (term_start) begin
      eps_round_re <= saturate(round_wide(eps_re[EpsIndexWidth'(term_index)], 11), EpsWidth);
      eps_round_im <= saturate(round_wide(eps_im[EpsIndexWidth'(term_index)], 11), EpsWidth);
      term_held    <= term_samples;
    end
    for (int q = 0; q < Taps; q++) begin
      mix_re[q][0] <= mix_product(eps_round_re, term_held[q].i);
      mix_re[q][1] <= mix_product(eps_round_im, term_held[q].q);
      mix_im[q][0] <= mix_product(eps_round_im, term_held[q].i);
      mix_im[q][1] <= mix_product(eps_round_re, term_held[q].q);
      terms[q].re <= FactorWidth'(saturate(
          round_wide(mix_re[q][0] + mix_re[q][1], 15), FactorWidth
      ));
      terms[q].im <= FactorWidth'(saturate(
          round_wide(mix_im[q][0] - mix_im[q][1], 15), FactorWidth
      ));
    end
  end

endmodule
