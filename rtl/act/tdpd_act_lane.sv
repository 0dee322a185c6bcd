// =============================================================================
// tdpd_act_lane.sv : GMP datapath of one output sample
// =============================================================================

module tdpd_act_lane
  import tdpd_pkg::*;
#(
    parameter  int unsigned RowWidth = PowWidth + 4,
    localparam int unsigned Taps     = MaxMemory + 1,
    localparam int unsigned Center   = MaxMemory,
    localparam int unsigned Window   = Taps + MaxCross
) (
    input  logic                                              clk,
    input  coef_set_t                                         coef,
    input  logic      [Window-1:0][PowOrders:1][RowWidth-1:0] pow_window,
    input  sample_t   [  Taps-1:0]                            x_window,
    output sample_t                                           y,
    output logic                                              saturated
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  // |c T| <= 2^(RowWidth + 16). Over the 13 orders the scales 2^s_k add up to
  // 190, and over the 56 cross slots to 232, so a tap gain fits RowWidth + 25
  // bits and the centre gain with the cross terms (422 times) RowWidth + 26.
  localparam int unsigned ProductWidth = CoefWidth + RowWidth - 1;
  localparam int unsigned TapSumWidth = RowWidth + 25;
  localparam int unsigned CenterSumWidth = RowWidth + 26;
  localparam int unsigned CenterTerms = MaxOrder + CrossSlots;
  localparam int unsigned GainWidth = 24;
  localparam int unsigned GainShift = RowWidth - 6;
  localparam int unsigned TapProductWidth = SampleWidth + GainWidth;
  localparam int unsigned OutSumWidth = 44;
  localparam int unsigned OutTerms = 2 * Taps;
  localparam int unsigned OutShift = 20;
  localparam int unsigned CenterStages = 4;
  localparam int unsigned TapStages = 2;
  localparam int unsigned OutStages = 2;

  localparam logic [RowWidth-1:0] PowOne = RowWidth'(1) << (RowWidth - 1);

  // Only the real part adds ~p terms, each one short, so only its rounding
  // constant carries the Taps correction. The imaginary part rounds plainly.
  localparam logic [OutSumWidth-1:0] OutRoundRe = OutSumWidth'((1 << (OutShift - 1)) + Taps);
  localparam logic [OutSumWidth-1:0] OutRoundIm = OutSumWidth'(1 << (OutShift - 1));

  typedef logic [ProductWidth-1:0] product_t;
  typedef logic signed [GainWidth-1:0] gain_t;

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------
  // Every lane keeps its own copies, so that no register outside drives the
  // multipliers of all four lanes. Sample n sits at index Center of both
  // windows. The rows and the set are taken one edge before stage 1 and the
  // samples one edge before stage 7.
  coef_set_t                                         coef_q;
  logic      [Window-1:0][PowOrders:1][RowWidth-1:0] pow_q;
  sample_t   [  Taps-1:0]                            x_q;

  always_ff @(posedge clk) begin
    coef_q <= coef;
    pow_q  <= pow_window;
    x_q    <= x_window;
  end

  // ---------------------------------------------------------------------------
  // Stage 1 : coefficient times basis row
  // ---------------------------------------------------------------------------
  product_t [       Taps-1:0][   MaxOrder-1:0] main_re;
  product_t [       Taps-1:0][   MaxOrder-1:0] main_im;
  product_t [CrossGroups-1:0][MaxCrossOrder:1] cross_re;
  product_t [CrossGroups-1:0][MaxCrossOrder:1] cross_im;

  for (genvar q = 0; q < Taps; q++) begin : g_main_tap
    for (genvar k = 0; k < MaxOrder; k++) begin : g_main_order
      logic [RowWidth-1:0] basis;

      if (k == 0) begin : g_constant
        assign basis = PowOne;
      end else begin : g_row
        assign basis = pow_q[Center-q][k];
      end

      always_ff @(posedge clk) begin
        main_re[q][k] <= scale(coef_q[main_slot(k, q)].re, basis);
        main_im[q][k] <= scale(coef_q[main_slot(k, q)].im, basis);
      end
    end
  end

  // groups 0 to 3 lag by 1 to 4 samples, groups 4 to 7 lead by 1 to 4
  for (genvar group = 0; group < CrossGroups; group++) begin : g_cross_group
    localparam int unsigned Position = (group < MaxCross) ? Center - group - 1
                                                          : Center + group - MaxCross + 1;
    for (genvar k = 1; k <= MaxCrossOrder; k++) begin : g_cross_order
      always_ff @(posedge clk) begin
        cross_re[group][k] <= scale(coef_q[cross_slot(group, k)].re, pow_q[Position][k]);
        cross_im[group][k] <= scale(coef_q[cross_slot(group, k)].im, pow_q[Position][k]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 2 to 6 : gains G_0 + C and G_1 to G_7
  // ---------------------------------------------------------------------------
  logic [   CenterTerms-1:0][CenterSumWidth-1:0] center_terms_re;
  logic [   CenterTerms-1:0][CenterSumWidth-1:0] center_terms_im;
  logic [CenterSumWidth-1:0]                     center_sum_re;
  logic [CenterSumWidth-1:0]                     center_sum_im;

  for (genvar k = 0; k < MaxOrder; k++) begin : g_center_main
    assign center_terms_re[k] = extend_center(main_re[0][k], order_shift(k));
    assign center_terms_im[k] = extend_center(main_im[0][k], order_shift(k));
  end

  for (genvar group = 0; group < CrossGroups; group++) begin : g_center_cross
    for (genvar k = 1; k <= MaxCrossOrder; k++) begin : g_order
      localparam int unsigned Term = MaxOrder + MaxCrossOrder * group + k - 1;
      assign center_terms_re[Term] = extend_center(cross_re[group][k], order_shift(k));
      assign center_terms_im[Term] = extend_center(cross_im[group][k], order_shift(k));
    end
  end

  tdpd_act_sum #(
      .Terms (CenterTerms),
      .Width (CenterSumWidth),
      .Stages(CenterStages)
  ) u_center_sum_re (
      .clk (clk),
      .term(center_terms_re),
      .sum (center_sum_re)
  );

  tdpd_act_sum #(
      .Terms (CenterTerms),
      .Width (CenterSumWidth),
      .Stages(CenterStages)
  ) u_center_sum_im (
      .clk (clk),
      .term(center_terms_im),
      .sum (center_sum_im)
  );

  // Tap gains need only two adder levels. They are rounded at stage 4 and
  // carried two more stages at 24 bits to meet the centre gain.
  gain_t [Taps-1:0] gain_re;
  gain_t [Taps-1:0] gain_im;

  for (genvar q = 0; q < Taps; q++) begin : g_gain
    gain_t tap_gain_re;
    gain_t tap_gain_im;

    if (q == 0) begin : g_center
      always_ff @(posedge clk) begin
        tap_gain_re <= round_gain(center_sum_re);
        tap_gain_im <= round_gain(center_sum_im);
      end
    end else begin : g_tap
      logic  [   MaxOrder-1:0][TapSumWidth-1:0] terms_re;
      logic  [   MaxOrder-1:0][TapSumWidth-1:0] terms_im;
      logic  [TapSumWidth-1:0]                  sum_re;
      logic  [TapSumWidth-1:0]                  sum_im;
      gain_t [            1:0]                  delay_re;
      gain_t [            1:0]                  delay_im;

      for (genvar k = 0; k < MaxOrder; k++) begin : g_order
        assign terms_re[k] = extend_tap(main_re[q][k], order_shift(k));
        assign terms_im[k] = extend_tap(main_im[q][k], order_shift(k));
      end

      tdpd_act_sum #(
          .Terms (MaxOrder),
          .Width (TapSumWidth),
          .Stages(TapStages)
      ) u_sum_re (
          .clk (clk),
          .term(terms_re),
          .sum (sum_re)
      );

      tdpd_act_sum #(
          .Terms (MaxOrder),
          .Width (TapSumWidth),
          .Stages(TapStages)
      ) u_sum_im (
          .clk (clk),
          .term(terms_im),
          .sum (sum_im)
      );

      always_ff @(posedge clk) begin
        delay_re    <= {delay_re[0], round_gain(CenterSumWidth'($signed(sum_re)))};
        delay_im    <= {delay_im[0], round_gain(CenterSumWidth'($signed(sum_im)))};
        tap_gain_re <= delay_re[1];
        tap_gain_im <= delay_im[1];
      end
    end

    assign gain_re[q] = tap_gain_re;
    assign gain_im[q] = tap_gain_im;
  end

  // ---------------------------------------------------------------------------
  // Stage 7 : samples times gains
  // ---------------------------------------------------------------------------
  logic [Taps-1:0][TapProductWidth-1:0] product_rr;
  logic [Taps-1:0][TapProductWidth-1:0] product_ii;
  logic [Taps-1:0][TapProductWidth-1:0] product_ri;
  logic [Taps-1:0][TapProductWidth-1:0] product_ir;

  for (genvar q = 0; q < Taps; q++) begin : g_tap_product
    always_ff @(posedge clk) begin
      product_rr[q] <= x_q[Center-q].i * gain_re[q];
      product_ii[q] <= x_q[Center-q].q * gain_im[q];
      product_ri[q] <= x_q[Center-q].i * gain_im[q];
      product_ir[q] <= x_q[Center-q].q * gain_re[q];
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 8 and 9 : output sums
  // ---------------------------------------------------------------------------
  // The real part adds ~(x_im g_im) = -(x_im g_im) - 1 to spare the negation.
  logic [   OutTerms-1:0][OutSumWidth-1:0] out_terms_re;
  logic [   OutTerms-1:0][OutSumWidth-1:0] out_terms_im;
  logic [OutSumWidth-1:0]                  out_sum_re;
  logic [OutSumWidth-1:0]                  out_sum_im;

  for (genvar q = 0; q < Taps; q++) begin : g_out_term
    assign out_terms_re[2*q]   = OutSumWidth'($signed(product_rr[q]));
    assign out_terms_re[2*q+1] = ~OutSumWidth'($signed(product_ii[q]));
    assign out_terms_im[2*q]   = OutSumWidth'($signed(product_ri[q]));
    assign out_terms_im[2*q+1] = OutSumWidth'($signed(product_ir[q]));
  end

  tdpd_act_sum #(
      .Terms (OutTerms),
      .Width (OutSumWidth),
      .Stages(OutStages)
  ) u_out_sum_re (
      .clk (clk),
      .term(out_terms_re),
      .sum (out_sum_re)
  );

  tdpd_act_sum #(
      .Terms (OutTerms),
      .Width (OutSumWidth),
      .Stages(OutStages)
  ) u_out_sum_im (
      .clk (clk),
      .term(out_terms_im),
      .sum (out_sum_im)
  );

  // ---------------------------------------------------------------------------
  // Stage 10 : round and saturate to 16 bits
  // ---------------------------------------------------------------------------
  logic [SampleWidth-1:0] y_re_next;
  logic [SampleWidth-1:0] y_im_next;
  logic                   saturated_re;
  logic                   saturated_im;

  always_comb begin
    {saturated_re, y_re_next} = round_output(out_sum_re, OutRoundRe);
    {saturated_im, y_im_next} = round_output(out_sum_im, OutRoundIm);
  end

  always_ff @(posedge clk) begin
    y.i       <= y_re_next;
    y.q       <= y_im_next;
    saturated <= saturated_re || saturated_im;
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // The products drop their top two bits, which repeat the sign because
  // |c T| <= 2^(RowWidth + 16).
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic product_t scale(input logic signed [CoefWidth-1:0] value,
                                     input logic [RowWidth-1:0] basis);
    logic signed [CoefWidth+RowWidth:0] product;
    product = value * $signed({1'b0, basis});
    return product[ProductWidth-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [CenterSumWidth-1:0] extend_center(input product_t product,
                                                              input int unsigned shift);
    return CenterSumWidth'($signed(product)) << shift;
  endfunction

  function automatic logic [TapSumWidth-1:0] extend_tap(input product_t product,
                                                        input int unsigned shift);
    return TapSumWidth'($signed(product)) << shift;
  endfunction

  // half up to a multiple of 2^GainShift, saturated to 24 bits at weight 2^-20
  function automatic gain_t round_gain(input logic [CenterSumWidth-1:0] sum);
    logic  [            CenterSumWidth-1:GainShift] rounded;
    logic  [CenterSumWidth-1:GainShift+GainWidth-1] top;
    gain_t                                          gain;
    rounded = sum[CenterSumWidth-1:GainShift] + (CenterSumWidth - GainShift)'(sum[GainShift-1]);
    top     = rounded[CenterSumWidth-1:GainShift+GainWidth-1];
    gain    = rounded[GainShift+GainWidth-1:GainShift];
    if (top != '0 && top != '1) begin
      gain = {top[CenterSumWidth-1], {(GainWidth - 1) {!top[CenterSumWidth-1]}}};
    end
    return gain;
  endfunction

  // half up to weight 2^-15, saturated to 16 bits, flag in the top bit
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SampleWidth:0] round_output(input logic [OutSumWidth-1:0] sum,
                                                        input logic [OutSumWidth-1:0] bias);
    logic [                     OutSumWidth-1:0] biased;
    logic [              OutSumWidth-1:OutShift] rounded;
    logic [OutSumWidth-1:OutShift+SampleWidth-1] top;
    logic [                       SampleWidth:0] flagged;
    biased  = sum + bias;
    rounded = biased[OutSumWidth-1:OutShift];
    top     = rounded[OutSumWidth-1:OutShift+SampleWidth-1];
    flagged = {1'b0, rounded[OutShift+SampleWidth-1:OutShift]};
    if (top != '0 && top != '1) begin
      flagged = {1'b1, top[OutSumWidth-1], {(SampleWidth - 1) {!top[OutSumWidth-1]}}};
    end
    return flagged;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
