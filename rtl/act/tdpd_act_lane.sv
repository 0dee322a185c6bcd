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
  // Both gain sums run at the width of the centre sum.
  localparam int unsigned PartWidth = CoefWidth + RowWidth;
  localparam int unsigned PartSplit = PartWidth / 2;
  localparam int unsigned GainSumWidth = RowWidth + 26;
  localparam int unsigned GainSumSplit = GainSumWidth / 2;
  localparam int unsigned CenterTerms = 2 * (MaxOrder + CrossSlots);
  localparam int unsigned TapTerms = 2 * MaxOrder;
  localparam int unsigned GainWidth = 24;
  localparam int unsigned GainShift = RowWidth - 6;
  localparam int unsigned TapValueWidth = SampleWidth + 1;
  localparam int unsigned TapPartWidth = TapValueWidth + GainWidth;
  localparam int unsigned TapPartSplit = TapPartWidth / 2;
  localparam int unsigned SampleSumWidth = TapValueWidth + 4;
  localparam int unsigned OutSumWidth = 44;
  localparam int unsigned OutSumSplit = OutSumWidth / 2;
  localparam int unsigned OutTerms = 4 * Taps + 1;
  localparam int unsigned OutShift = 20;
  localparam int unsigned CenterStages = 4;
  localparam int unsigned TapStages = 3;
  localparam int unsigned OutStages = 2;
  localparam int unsigned SumCarry = 4;

  localparam logic [RowWidth-1:0] PowOne = RowWidth'(1) << (RowWidth - 1);

  // Offsets of the products (tdpd_act_mult) and of the gain taken as unsigned
  // (g + 2^23, so x g = x (g + 2^23) - x 2^23), added in the trees together
  // with the half step of both roundings
  localparam logic [GainSumWidth-1:0] PartOffset =
      (GainSumWidth'(1) << (CoefWidth - 1)) - (GainSumWidth'(1) << (PartWidth - 1));
  localparam logic [GainSumWidth-1:0] GainRound = GainSumWidth'(1) << (GainShift - 1);
  localparam logic [GainSumWidth-1:0] TapBias = GainRound + offset_sum(0, MaxOrder - 1, 1);
  localparam logic [GainSumWidth-1:0] CenterBias = TapBias + offset_sum(
      1, MaxCrossOrder, CrossGroups
  );

  localparam logic [OutSumWidth-1:0] TapPartOffset =
      (OutSumWidth'(1) << (TapValueWidth - 1)) - (OutSumWidth'(1) << (TapPartWidth - 1));
  localparam logic [GainWidth-1:0] GainSign = GainWidth'(1) << (GainWidth - 1);
  localparam logic [OutSumWidth-1:0] GainOffset = OutSumWidth'(GainSign);
  localparam logic [OutSumWidth-1:0] OutRound = OutSumWidth'(1) << (OutShift - 1);
  localparam logic [OutSumWidth-1:0] OutBias = OutRound + GainOffset + 2 * Taps * TapPartOffset;

  typedef struct packed {
    logic [PartWidth-PartSplit-1:0] high;
    logic [PartSplit:0]             low;
  } part_t;

  typedef struct packed {
    logic [TapPartWidth-TapPartSplit-1:0] high;
    logic [TapPartSplit:0]                low;
  } tap_part_t;

  typedef logic signed [GainWidth-1:0] gain_t;
  typedef logic signed [TapValueWidth-1:0] wide_sample_t;
  typedef logic signed [SampleSumWidth-1:0] sample_sum_t;

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------
  // Every lane keeps its own copies, and each multiplier its own copy of its
  // basis row, so that no register drives more than one product. Synthesis
  // joins equal registers, so the copies carry the keep attribute. Sample n
  // sits at index Center of both windows. The rows and the set are taken one
  // edge before stage 1 and the samples one edge before stage 7.
  (* keep *)coef_set_t                                                  coef_q;
  (* keep *)logic      [       Taps-1:0][    PowOrders:1][RowWidth-1:0] main_row_re;
  (* keep *)logic      [       Taps-1:0][    PowOrders:1][RowWidth-1:0] main_row_im;
  (* keep *)logic      [CrossGroups-1:0][MaxCrossOrder:1][RowWidth-1:0] cross_row_re;
  (* keep *)logic      [CrossGroups-1:0][MaxCrossOrder:1][RowWidth-1:0] cross_row_im;

  always_ff @(posedge clk) begin
    coef_q <= coef;
  end

  for (genvar q = 0; q < Taps; q++) begin : g_main_row
    always_ff @(posedge clk) begin
      main_row_re[q] <= pow_window[Center-q];
      main_row_im[q] <= pow_window[Center-q];
    end
  end

  // groups 0 to 3 lag by 1 to 4 samples, groups 4 to 7 lead by 1 to 4
  for (genvar group = 0; group < CrossGroups; group++) begin : g_cross_row
    localparam int unsigned Position = (group < MaxCross) ? Center - group - 1
                                                          : Center + group - MaxCross + 1;
    always_ff @(posedge clk) begin
      cross_row_re[group] <= pow_window[Position][MaxCrossOrder:1];
      cross_row_im[group] <= pow_window[Position][MaxCrossOrder:1];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1 : coefficient times basis row
  // ---------------------------------------------------------------------------
  part_t [       Taps-1:0][   MaxOrder-1:0] main_re;
  part_t [       Taps-1:0][   MaxOrder-1:0] main_im;
  part_t [CrossGroups-1:0][MaxCrossOrder:1] cross_re;
  part_t [CrossGroups-1:0][MaxCrossOrder:1] cross_im;

  for (genvar q = 0; q < Taps; q++) begin : g_main_tap
    for (genvar k = 0; k < MaxOrder; k++) begin : g_main_order
      logic  [RowWidth-1:0] basis_re;
      logic  [RowWidth-1:0] basis_im;
      part_t                product_re;
      part_t                product_im;

      if (k == 0) begin : g_constant
        assign basis_re = PowOne;
        assign basis_im = PowOne;
      end else begin : g_row
        assign basis_re = main_row_re[q][k];
        assign basis_im = main_row_im[q][k];
      end

      tdpd_act_mult #(
          .ValueWidth(CoefWidth),
          .BasisWidth(RowWidth)
      ) u_product_re (
          .value(coef_q[main_slot(k, q)].re),
          .basis(basis_re),
          .low  (product_re.low),
          .high (product_re.high)
      );

      tdpd_act_mult #(
          .ValueWidth(CoefWidth),
          .BasisWidth(RowWidth)
      ) u_product_im (
          .value(coef_q[main_slot(k, q)].im),
          .basis(basis_im),
          .low  (product_im.low),
          .high (product_im.high)
      );

      always_ff @(posedge clk) begin
        main_re[q][k] <= product_re;
        main_im[q][k] <= product_im;
      end
    end
  end

  for (genvar group = 0; group < CrossGroups; group++) begin : g_cross_group
    for (genvar k = 1; k <= MaxCrossOrder; k++) begin : g_cross_order
      part_t product_re;
      part_t product_im;

      tdpd_act_mult #(
          .ValueWidth(CoefWidth),
          .BasisWidth(RowWidth)
      ) u_product_re (
          .value(coef_q[cross_slot(group, k)].re),
          .basis(cross_row_re[group][k]),
          .low  (product_re.low),
          .high (product_re.high)
      );

      tdpd_act_mult #(
          .ValueWidth(CoefWidth),
          .BasisWidth(RowWidth)
      ) u_product_im (
          .value(coef_q[cross_slot(group, k)].im),
          .basis(cross_row_im[group][k]),
          .low  (product_im.low),
          .high (product_im.high)
      );

      always_ff @(posedge clk) begin
        cross_re[group][k] <= product_re;
        cross_im[group][k] <= product_im;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 2 to 6 : gains G_0 + C and G_1 to G_7
  // ---------------------------------------------------------------------------
  logic [CenterTerms-1:0][GainSumWidth-1:0] center_terms_re;
  logic [CenterTerms-1:0][GainSumWidth-1:0] center_terms_im;

  for (genvar k = 0; k < MaxOrder; k++) begin : g_center_main
    assign center_terms_re[2*k+1:2*k] = extend_part(main_re[0][k], order_shift(k));
    assign center_terms_im[2*k+1:2*k] = extend_part(main_im[0][k], order_shift(k));
  end

  for (genvar group = 0; group < CrossGroups; group++) begin : g_center_cross
    for (genvar k = 1; k <= MaxCrossOrder; k++) begin : g_order
      localparam int unsigned Term = 2 * (MaxOrder + MaxCrossOrder * group + k - 1);
      assign center_terms_re[Term+1:Term] = extend_part(cross_re[group][k], order_shift(k));
      assign center_terms_im[Term+1:Term] = extend_part(cross_im[group][k], order_shift(k));
    end
  end

  // Tap gains need three adder levels. They are limited at stage 5 and held
  // one more stage to meet the centre gain. Each gain is held twice at stage
  // 6, one copy for the product with each part of the sample.
  gain_t [Taps-1:0][1:0] gain_re;
  gain_t [Taps-1:0][1:0] gain_im;

  for (genvar q = 0; q < Taps; q++) begin : g_gain
    localparam int unsigned SumStages = (q == 0) ? CenterStages : TapStages;
    localparam int unsigned SumTerms = (q == 0) ? CenterTerms : TapTerms;
    localparam logic [GainSumWidth-1:0] SumBias = (q == 0) ? CenterBias : TapBias;

    logic  [                 SumTerms-1:0][GainSumWidth-1:0] terms_re;
    logic  [                 SumTerms-1:0][GainSumWidth-1:0] terms_im;
    logic  [    GainSumSplit+SumCarry-1:0]                   sum_low_re;
    logic  [    GainSumSplit+SumCarry-1:0]                   sum_low_im;
    logic  [GainSumWidth-GainSumSplit-1:0]                   sum_high_re;
    logic  [GainSumWidth-GainSumSplit-1:0]                   sum_high_im;
    (* keep *)gain_t [                          1:0]                   tap_gain_re;
    (* keep *)gain_t [                          1:0]                   tap_gain_im;

    if (q == 0) begin : g_center_terms
      assign terms_re = center_terms_re;
      assign terms_im = center_terms_im;
    end else begin : g_tap_terms
      for (genvar k = 0; k < MaxOrder; k++) begin : g_order
        assign terms_re[2*k+1:2*k] = extend_part(main_re[q][k], order_shift(k));
        assign terms_im[2*k+1:2*k] = extend_part(main_im[q][k], order_shift(k));
      end
    end

    tdpd_act_sum #(
        .Terms (SumTerms),
        .Width (GainSumWidth),
        .Stages(SumStages),
        .Split (GainSumSplit),
        .Carry (SumCarry),
        .Bias  (SumBias)
    ) u_sum_re (
        .clk     (clk),
        .term    (terms_re),
        .sum_low (sum_low_re),
        .sum_high(sum_high_re)
    );

    tdpd_act_sum #(
        .Terms (SumTerms),
        .Width (GainSumWidth),
        .Stages(SumStages),
        .Split (GainSumSplit),
        .Carry (SumCarry),
        .Bias  (SumBias)
    ) u_sum_im (
        .clk     (clk),
        .term    (terms_im),
        .sum_low (sum_low_im),
        .sum_high(sum_high_im)
    );

    if (q == 0) begin : g_center
      always_ff @(posedge clk) begin
        tap_gain_re <= {2{limit_gain(sum_low_re, sum_high_re)}};
        tap_gain_im <= {2{limit_gain(sum_low_im, sum_high_im)}};
      end
    end else begin : g_tap
      gain_t delay_re;
      gain_t delay_im;

      always_ff @(posedge clk) begin
        delay_re    <= limit_gain(sum_low_re, sum_high_re);
        delay_im    <= limit_gain(sum_low_im, sum_high_im);
        tap_gain_re <= {2{delay_re}};
        tap_gain_im <= {2{delay_im}};
      end
    end

    assign gain_re[q] = tap_gain_re;
    assign gain_im[q] = tap_gain_im;
  end

  // ---------------------------------------------------------------------------
  // Stage 7 : samples times gains
  // ---------------------------------------------------------------------------
  // The real part takes -x_im g_im as the product of the negated sample part,
  // which is formed before the sample registers. Each product takes the gain
  // as g + 2^23, and the sums of the samples give back the x 2^23 terms.
  (* keep *)sample_t      [Taps-1:0] x_re_q;
  (* keep *)wide_sample_t [Taps-1:0] x_im_q;
  (* keep *)wide_sample_t [Taps-1:0] x_negated_q;

  always_ff @(posedge clk) begin
    x_re_q <= x_window;
    for (int unsigned q = 0; q < Taps; q++) begin
      x_im_q[q]      <= wide_sample_t'(x_window[q].i);
      x_negated_q[q] <= -wide_sample_t'(x_window[q].q);
    end
  end

  wide_sample_t [Taps-1:0] x_re_i;
  wide_sample_t [Taps-1:0] x_re_q_part;

  for (genvar q = 0; q < Taps; q++) begin : g_sample_part
    assign x_re_i[q]      = wide_sample_t'(x_re_q[q].i);
    assign x_re_q_part[q] = wide_sample_t'(x_re_q[q].q);
  end

  tap_part_t   [Taps-1:0] product_rr;
  tap_part_t   [Taps-1:0] product_ii;
  tap_part_t   [Taps-1:0] product_ri;
  tap_part_t   [Taps-1:0] product_ir;
  sample_sum_t            sample_sum_re;
  sample_sum_t            sample_sum_im;

  for (genvar q = 0; q < Taps; q++) begin : g_tap_product
    tap_part_t part_rr;
    tap_part_t part_ii;
    tap_part_t part_ri;
    tap_part_t part_ir;

    tdpd_act_mult #(
        .ValueWidth(TapValueWidth),
        .BasisWidth(GainWidth)
    ) u_product_rr (
        .value(x_re_i[Center-q]),
        .basis(gain_re[q][0] ^ GainSign),
        .low  (part_rr.low),
        .high (part_rr.high)
    );

    tdpd_act_mult #(
        .ValueWidth(TapValueWidth),
        .BasisWidth(GainWidth)
    ) u_product_ii (
        .value(x_negated_q[Center-q]),
        .basis(gain_im[q][1] ^ GainSign),
        .low  (part_ii.low),
        .high (part_ii.high)
    );

    tdpd_act_mult #(
        .ValueWidth(TapValueWidth),
        .BasisWidth(GainWidth)
    ) u_product_ri (
        .value(x_im_q[Center-q]),
        .basis(gain_im[q][0] ^ GainSign),
        .low  (part_ri.low),
        .high (part_ri.high)
    );

    tdpd_act_mult #(
        .ValueWidth(TapValueWidth),
        .BasisWidth(GainWidth)
    ) u_product_ir (
        .value(x_re_q_part[Center-q]),
        .basis(gain_re[q][1] ^ GainSign),
        .low  (part_ir.low),
        .high (part_ir.high)
    );

    always_ff @(posedge clk) begin
      product_rr[q] <= part_rr;
      product_ii[q] <= part_ii;
      product_ri[q] <= part_ri;
      product_ir[q] <= part_ir;
    end
  end

  // x_re and -x_im of the real part, x_re and x_im of the imaginary part
  always_ff @(posedge clk) begin
    sample_sum_re <= sample_sum(x_re_i, x_negated_q);
    sample_sum_im <= sample_sum(x_re_q_part, x_im_q);
  end

  // ---------------------------------------------------------------------------
  // Stages 8 and 9 : output sums
  // ---------------------------------------------------------------------------
  // -s 2^23 enters as ~s 2^23, and GainOffset in the bias adds the 2^23.
  logic [               OutTerms-1:0][OutSumWidth-1:0] out_terms_re;
  logic [               OutTerms-1:0][OutSumWidth-1:0] out_terms_im;
  logic [   OutSumSplit+SumCarry-1:0]                  out_low_re;
  logic [   OutSumSplit+SumCarry-1:0]                  out_low_im;
  logic [OutSumWidth-OutSumSplit-1:0]                  out_high_re;
  logic [OutSumWidth-OutSumSplit-1:0]                  out_high_im;

  for (genvar q = 0; q < Taps; q++) begin : g_out_term
    assign out_terms_re[4*q+1:4*q]   = extend_tap_part(product_rr[q]);
    assign out_terms_re[4*q+3:4*q+2] = extend_tap_part(product_ii[q]);
    assign out_terms_im[4*q+1:4*q]   = extend_tap_part(product_ri[q]);
    assign out_terms_im[4*q+3:4*q+2] = extend_tap_part(product_ir[q]);
  end

  assign out_terms_re[OutTerms-1] = OutSumWidth'(~sample_sum_re) << (GainWidth - 1);
  assign out_terms_im[OutTerms-1] = OutSumWidth'(~sample_sum_im) << (GainWidth - 1);

  tdpd_act_sum #(
      .Terms (OutTerms),
      .Width (OutSumWidth),
      .Stages(OutStages),
      .Split (OutSumSplit),
      .Carry (SumCarry),
      .Bias  (OutBias)
  ) u_out_sum_re (
      .clk     (clk),
      .term    (out_terms_re),
      .sum_low (out_low_re),
      .sum_high(out_high_re)
  );

  tdpd_act_sum #(
      .Terms (OutTerms),
      .Width (OutSumWidth),
      .Stages(OutStages),
      .Split (OutSumSplit),
      .Carry (SumCarry),
      .Bias  (OutBias)
  ) u_out_sum_im (
      .clk     (clk),
      .term    (out_terms_im),
      .sum_low (out_low_im),
      .sum_high(out_high_im)
  );

  // ---------------------------------------------------------------------------
  // Stage 10 : saturate to 16 bits
  // ---------------------------------------------------------------------------
  logic [SampleWidth-1:0] y_re_next;
  logic [SampleWidth-1:0] y_im_next;
  logic                   saturated_re;
  logic                   saturated_im;

  always_comb begin
    {saturated_re, y_re_next} = limit_output(out_low_re, out_high_re);
    {saturated_im, y_im_next} = limit_output(out_low_im, out_high_im);
  end

  always_ff @(posedge clk) begin
    y.i       <= y_re_next;
    y.q       <= y_im_next;
    saturated <= saturated_re || saturated_im;
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [1:0][GainSumWidth-1:0] extend_part(input part_t part,
                                                               input int unsigned shift);
    logic [1:0][GainSumWidth-1:0] terms;
    terms[0] = GainSumWidth'(part.low) << shift;
    terms[1] = GainSumWidth'(part.high) << (shift + PartSplit);
    return terms;
  endfunction

  function automatic logic [1:0][OutSumWidth-1:0] extend_tap_part(input tap_part_t part);
    logic [1:0][OutSumWidth-1:0] terms;
    terms[0] = OutSumWidth'(part.low);
    terms[1] = OutSumWidth'(part.high) << TapPartSplit;
    return terms;
  endfunction

  // offsets of the products of orders first to last, copies times
  function automatic logic [GainSumWidth-1:0] offset_sum(
      input int unsigned first, input int unsigned last, input int unsigned copies);
    logic [GainSumWidth-1:0] sum;
    sum = '0;
    for (int unsigned copy = 0; copy < copies; copy++) begin
      for (int unsigned k = first; k <= last; k++) begin
        sum = sum + (PartOffset << order_shift(k));
      end
    end
    return sum;
  endfunction

  function automatic sample_sum_t sample_sum(input wide_sample_t [Taps-1:0] first,
                                             input wide_sample_t [Taps-1:0] second);
    sample_sum_t sum;
    sum = '0;
    for (int unsigned q = 0; q < Taps; q++) begin
      sum = sum + sample_sum_t'(first[q]) + sample_sum_t'(second[q]);
    end
    return sum;
  endfunction

  // saturated to 24 bits at weight 2^-20, the half step already added
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic gain_t limit_gain(input logic [GainSumSplit+SumCarry-1:0] low,
                                       input logic [GainSumWidth-GainSumSplit-1:0] high);
    logic  [                    GainSumWidth-1:0] sum;
    logic  [GainSumWidth-1:GainShift+GainWidth-1] top;
    gain_t                                        gain;
    sum  = {high, GainSumSplit'(0)} + GainSumWidth'(low);
    top  = sum[GainSumWidth-1:GainShift+GainWidth-1];
    gain = sum[GainShift+GainWidth-1:GainShift];
    if (top != '0 && top != '1) begin
      gain = {top[GainSumWidth-1], {(GainWidth - 1) {!top[GainSumWidth-1]}}};
    end
    return gain;
  endfunction

  // saturated to 16 bits at weight 2^-15, the half step already added, flag
  // in the top bit
  function automatic logic [SampleWidth:0] limit_output(
      input logic [OutSumSplit+SumCarry-1:0] low, input logic [OutSumWidth-OutSumSplit-1:0] high);
    logic [                     OutSumWidth-1:0] sum;
    logic [OutSumWidth-1:OutShift+SampleWidth-1] top;
    logic [                       SampleWidth:0] flagged;
    sum     = {high, OutSumSplit'(0)} + OutSumWidth'(low);
    top     = sum[OutSumWidth-1:OutShift+SampleWidth-1];
    flagged = {1'b0, sum[OutShift+SampleWidth-1:OutShift]};
    if (top != '0 && top != '1) begin
      flagged = {1'b1, top[OutSumWidth-1], {(SampleWidth - 1) {!top[OutSumWidth-1]}}};
    end
    return flagged;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
