// =============================================================================
// tdpd_cfr_halfband.sv : half-band interpolator by two
// =============================================================================

module tdpd_cfr_halfband
  import tdpd_pkg::*;
  import tdpd_cfr_pkg::*;
(
    input  logic          clk,
    input  group_t        previous,
    input  group_t        current,
    input  group_t        next,
    output interp_group_t interp
);

  localparam int unsigned Window = 3 * Lanes;
  localparam int unsigned PairWidth = SampleWidth + 1;
  localparam int unsigned ProductWidth = PairWidth + HalfbandCoefWidth;
  localparam int unsigned SumWidth = ProductWidth + 2;
  localparam logic signed [SumWidth-1:0] RoundHalf = SumWidth'(1) <<< (HalfbandFrac - 1);

  typedef logic signed [PairWidth-1:0] pair_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  sample_t                                window      [Window];

  pair_t    [Lanes-1:0][HalfbandTaps-1:0] pair_i_q;
  pair_t    [Lanes-1:0][HalfbandTaps-1:0] pair_q_q;
  product_t [Lanes-1:0][HalfbandTaps-1:0] product_i_q;
  product_t [Lanes-1:0][HalfbandTaps-1:0] product_q_q;
  group_t   [      1:0]                   even_q;
  sum_t     [Lanes-1:0]                   odd_i;
  sum_t     [Lanes-1:0]                   odd_q;

  // previous, current and next groups in stream order
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      window[l]         = previous[l];
      window[Lanes+l]   = current[l];
      window[2*Lanes+l] = next[l];
    end
  end

  // symmetric pairs around each odd phase
  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      for (int k = 0; k < HalfbandTaps; k++) begin
        pair_i_q[l][k] <= PairWidth'(window[Lanes+l-k].i) + PairWidth'(window[Lanes+1+l+k].i);
        pair_q_q[l][k] <= PairWidth'(window[Lanes+l-k].q) + PairWidth'(window[Lanes+1+l+k].q);
      end
    end
    even_q[0] <= current;
  end

  // tap products
  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      for (int k = 0; k < HalfbandTaps; k++) begin
        product_i_q[l][k] <= pair_i_q[l][k] * HalfbandCoef[k];
        product_q_q[l][k] <= pair_q_q[l][k] * HalfbandCoef[k];
      end
    end
    even_q[1] <= even_q[0];
  end

  // sum with the rounding half, then interleave
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      odd_i[l] = RoundHalf;
      odd_q[l] = RoundHalf;
      for (int k = 0; k < HalfbandTaps; k++) begin
        odd_i[l] += SumWidth'(product_i_q[l][k]);
        odd_q[l] += SumWidth'(product_q_q[l][k]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      interp[2*l].i   <= InterpWidth'(even_q[1][l].i);
      interp[2*l].q   <= InterpWidth'(even_q[1][l].q);
      interp[2*l+1].i <= odd_i[l][HalfbandFrac+:InterpWidth];
      interp[2*l+1].q <= odd_q[l][HalfbandFrac+:InterpWidth];
    end
  end

endmodule
