// =============================================================================
// tdpd_learn_array.sv : 16-lane multiply array and working weights
// =============================================================================

module tdpd_learn_array
  import tdpd_pkg::*;
  import tdpd_learn_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         flush,
    input  logic                         load,
    input  logic                         keep,
    input  coef_set_t                    load_coef,
    input  logic                         issue,
    input  lane_pass_e                   issue_pass,
    input  logic       [ GroupWidth-1:0] issue_group,
    input  logic                         issue_first,
    input  logic                         issue_last,
    input  logic                         forward_on,
    input  logic                         update_on,
    input  entry_t     [WindowDepth-1:0] forward_window,
    input  entry_t     [WindowDepth-1:0] update_window,
    input  terms_t                       update_terms,
    input  rows_t      [       Taps-1:0] output_rows,
    input  rows_t      [       Taps-1:0] captured_rows,
    input  pa_set_t                      model,
    input  logic       [      Slots-1:0] weight_enable,
    input  step_t      [      Slots-1:0] steps,
    output coef_set_t                    weights,
    output logic                         saturate,
    output logic                         idle,
    output bins_t                        bins0,
    output bins_t                        bins1,
    output logic                         bins_done,
    output lane_pass_e                   bins_pass
);

  localparam int unsigned WideWidth = WorkWidth + 12;
  localparam int unsigned LaneWidth = $clog2(LearnLanes);
  localparam int unsigned SlotIndexWidth = GroupWidth + LaneWidth;

  typedef logic signed [OperandWidth-1:0] operand_t;

  typedef struct packed {
    factor_t               factor0;
    operand_t              operand0;
    factor_t               factor1;
    operand_t              operand1;
    logic [2:0]            shift;
    logic [ShiftWidth-1:0] down;
    logic [2:0]            bin;
    logic                  write;
  } operands_t;

  typedef struct packed {
    logic signed [ProductWidth-1:0] re0;
    logic signed [ProductWidth-1:0] im0;
    logic signed [ProductWidth-1:0] re1;
    logic signed [ProductWidth-1:0] im1;
    logic [2:0]                     shift;
    logic [ShiftWidth-1:0]          down;
    logic [2:0]                     bin;
    logic                           write;
  } products_t;

  // ---------------------------------------------------------------------------
  // Working weights
  // ---------------------------------------------------------------------------
  work_t [Slots-1:0] work;

  logic [LearnLanes-1:0] lane_write;
  logic [LearnLanes-1:0] lane_clamp;
  work_t [LearnLanes-1:0] lane_work;
  logic [GroupWidth-1:0] write_group;

  function automatic coef_t round_work(input work_t value);
    coef_t rounded;
    rounded.re = CoefWidth'((value.re + WorkWidth'(1 << (ExtraFrac - 1))) >>> ExtraFrac);
    rounded.im = CoefWidth'((value.im + WorkWidth'(1 << (ExtraFrac - 1))) >>> ExtraFrac);
    return rounded;
  endfunction

  always_ff @(posedge clk) begin
    if (load) begin
      if (!keep) begin
        for (int s = 0; s < Slots; s++) begin
          work[s].re <= {load_coef[s].re, ExtraFrac'(0)};
          work[s].im <= {load_coef[s].im, ExtraFrac'(0)};
        end
      end
    end else begin
      for (int l = 0; l < LearnLanes; l++) begin
        if (lane_write[l] && (int'(write_group) * LearnLanes + l < Slots)) begin
          work[int'(write_group)*LearnLanes+l] <= lane_work[l];
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      weights[s] = round_work(work[s]);
    end
  end

  // ---------------------------------------------------------------------------
  // Operand select
  // ---------------------------------------------------------------------------
  operands_t  [LearnLanes-1:0] stage_operands;
  logic                        stage1_valid;
  logic                        stage1_first;
  logic                        stage1_last;
  lane_pass_e                  stage1_pass;
  logic       [GroupWidth-1:0] stage1_group;

  function automatic factor_t widen(input coef_t value);
    factor_t result;
    result.re = FactorWidth'(value.re);
    result.im = FactorWidth'(value.im);
    return result;
  endfunction

  function automatic operand_t row_operand(input logic [RowWidth-1:0] row,
                                           input logic [3:0] factor);
    return operand_t'({1'b0, row}) * operand_t'({1'b0, factor});
  endfunction

  for (genvar lane = 0; lane < LearnLanes; lane++) begin : g_select
    operands_t next;

    always_comb begin
      logic        [SlotIndexWidth-1:0] slot;
      logic        [     SlotWidth-1:0] weight_slot;
      logic        [   PaSlotWidth-1:0] model_slot;
      logic                             in_weights;
      logic                             in_model;
      int unsigned                      position;
      term_t                            term;
      coef_t                            model_coef;
      int unsigned                      order;
      int unsigned                      tap;
      slot        = {issue_group, LaneWidth'(lane)};
      in_weights  = slot < SlotIndexWidth'(Slots);
      in_model    = slot < SlotIndexWidth'(PaSlots);
      weight_slot = in_weights ? SlotWidth'(slot) : '0;
      model_slot  = in_model ? PaSlotWidth'(slot) : '0;
      term        = SlotTerms[slot];
      position    = slot_position(term.kind, term.offset);
      order       = int'(term.order);
      tap         = int'(term.offset);

      // Every entry of the table is inside the window and the rows, so
      // neither clamp ever acts. They bound the reads for synthesis.
      position    = (position < WindowDepth) ? position : WindowDepth - 1;
      order       = (order < MaxOrder) ? order : MaxOrder - 1;
      model_coef  = in_model ? model[model_slot] : '0;
      next        = '0;
      next.shift  = 3'(order >> 1);
      case (issue_pass)
        PASS_FWD: begin
          if (in_weights && weight_enable[weight_slot]) begin
            next.bin = (term.kind == TERM_MAIN) ? 3'(tap) : 3'd0;
            if (forward_on) begin
              next.factor0  = widen(weights[weight_slot]);
              next.operand0 = row_operand(forward_window[position].rows[order], 4'd1);
            end
            if (update_on) begin
              next.factor1  = (term.kind == TERM_MAIN) ? update_terms[tap] : update_terms[0];
              next.operand1 = row_operand(update_window[position].rows[order], 4'd1);
              next.down     = ShiftWidth'(int'(steps[weight_slot]) + (order >> 1) + 6);
              next.write    = 1'b1;
            end
          end
        end
        PASS_DIFF: begin
          next.bin      = 3'(tap);
          next.factor0  = widen(model_coef);
          next.operand0 = row_operand(output_rows[tap][order], 4'd1);
          next.factor1  = widen(model_coef);
          next.operand1 = row_operand(captured_rows[tap][order], 4'd1);
        end
        default: begin
          next.bin = 3'(tap);
          if (order >= 2) begin
            next.factor0  = widen(model_coef);
            next.operand0 = row_operand(output_rows[tap][order-2], 4'(order));
          end
          next.factor1.re = FactorWidth'(model_coef.re);
          next.factor1.im = -FactorWidth'(model_coef.im);
          next.operand1   = row_operand(output_rows[tap][order], 4'(order + 2));
        end
      endcase
    end

    always_ff @(posedge clk) begin
      stage_operands[lane] <= next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      stage1_valid <= 1'b0;
    end else begin
      stage1_valid <= issue;
    end
    stage1_first <= issue_first;
    stage1_last  <= issue_last;
    stage1_pass  <= issue_pass;
    stage1_group <= issue_group;
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  products_t  [LearnLanes-1:0] stage_products;
  logic                        stage2_valid;
  logic                        stage2_first;
  logic                        stage2_last;
  lane_pass_e                  stage2_pass;
  logic       [GroupWidth-1:0] stage2_group;

  for (genvar lane = 0; lane < LearnLanes; lane++) begin : g_multiply
    always_ff @(posedge clk) begin
      stage_products[lane].re0   <= ProductWidth'(stage_operands[lane].factor0.re) *
          ProductWidth'(stage_operands[lane].operand0);
      stage_products[lane].im0   <= ProductWidth'(stage_operands[lane].factor0.im) *
          ProductWidth'(stage_operands[lane].operand0);
      stage_products[lane].re1   <= ProductWidth'(stage_operands[lane].factor1.re) *
          ProductWidth'(stage_operands[lane].operand1);
      stage_products[lane].im1   <= ProductWidth'(stage_operands[lane].factor1.im) *
          ProductWidth'(stage_operands[lane].operand1);
      stage_products[lane].shift <= stage_operands[lane].shift;
      stage_products[lane].down <= stage_operands[lane].down;
      stage_products[lane].bin <= stage_operands[lane].bin;
      stage_products[lane].write <= stage_operands[lane].write;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      stage2_valid <= 1'b0;
    end else begin
      stage2_valid <= stage1_valid;
    end
    stage2_first <= stage1_first;
    stage2_last  <= stage1_last;
    stage2_pass  <= stage1_pass;
    stage2_group <= stage1_group;
  end

  // ---------------------------------------------------------------------------
  // Order scaling and update rounding
  // ---------------------------------------------------------------------------
  // The bin of each lane is decoded here into one register per tap and per
  // tree, because a shared three-bit code fanned out to every tap mask was the
  // latest path into the first tree level.
  sum_t [LearnLanes-1:0] scaled0;
  sum_t [LearnLanes-1:0] scaled1;
  logic [LearnLanes-1:0][Taps-1:0] scaled_taps0;
  logic [LearnLanes-1:0][Taps-1:0] scaled_taps1;
  logic signed [LearnLanes-1:0][WideWidth:0] delta_re;
  logic signed [LearnLanes-1:0][WideWidth:0] delta_im;
  logic [LearnLanes-1:0] delta_write;
  logic stage3_valid;
  logic stage3_first;
  logic stage3_last;
  lane_pass_e stage3_pass;
  logic [GroupWidth-1:0] stage3_group;

  // The rounding of the update is split over two stages. This stage shifts
  // the product, with one bit below its point, right by down, and the next
  // adds that bit as the carry into the weight sum. The sum is exactly x
  // rounded half up at bit down, and x itself for a down of 0.
  function automatic logic signed [WideWidth:0] shift_down(
      input logic signed [ProductWidth-1:0] value, input logic [ShiftWidth-1:0] down);
    logic signed [WideWidth:0] doubled;
    doubled = (WideWidth + 1)'(value) <<< 1;
    return doubled >>> down;
  endfunction

  for (genvar lane = 0; lane < LearnLanes; lane++) begin : g_scale
    always_ff @(posedge clk) begin
      scaled0[lane].re <= SumWidth'(stage_products[lane].re0) <<< stage_products[lane].shift;
      scaled0[lane].im <= SumWidth'(stage_products[lane].im0) <<< stage_products[lane].shift;
      scaled1[lane].re <= SumWidth'(stage_products[lane].re1) <<< stage_products[lane].shift;
      scaled1[lane].im <= SumWidth'(stage_products[lane].im1) <<< stage_products[lane].shift;
      for (int b = 0; b < Taps; b++) begin
        scaled_taps0[lane][b] <= (stage_products[lane].bin == 3'(b));
        scaled_taps1[lane][b] <= (stage_products[lane].bin == 3'(b));
      end
      delta_re[lane] <= shift_down(stage_products[lane].re1, stage_products[lane].down);
      delta_im[lane] <= shift_down(stage_products[lane].im1, stage_products[lane].down);
      delta_write[lane] <= stage_products[lane].write;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      stage3_valid <= 1'b0;
    end else begin
      stage3_valid <= stage2_valid;
    end
    stage3_first <= stage2_first;
    stage3_last  <= stage2_last;
    stage3_pass  <= stage2_pass;
    stage3_group <= stage2_group;
  end

  // ---------------------------------------------------------------------------
  // Weight update sum
  // ---------------------------------------------------------------------------
  logic signed [LearnLanes-1:0][WideWidth-1:0] total_re;
  logic signed [LearnLanes-1:0][WideWidth-1:0] total_im;
  logic [LearnLanes-1:0] total_write;
  logic stage4_valid;
  logic [GroupWidth-1:0] stage4_group;

  for (genvar lane = 0; lane < LearnLanes; lane++) begin : g_total
    logic  [SlotIndexWidth-1:0] slot;
    work_t                      current;

    always_comb begin
      slot    = {stage3_group, LaneWidth'(lane)};
      current = (slot < SlotIndexWidth'(Slots)) ? work[SlotWidth'(slot)] : '0;
    end

    always_ff @(posedge clk) begin
      total_re[lane] <= WideWidth'(current.re) + delta_re[lane][WideWidth:1] +
          WideWidth'(delta_re[lane][0]);
      total_im[lane] <= WideWidth'(current.im) + delta_im[lane][WideWidth:1] +
          WideWidth'(delta_im[lane][0]);
      total_write[lane] <= (stage3_pass == PASS_FWD) & delta_write[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      stage4_valid <= 1'b0;
    end else begin
      stage4_valid <= stage3_valid;
    end
    stage4_group <= stage3_group;
  end

  // ---------------------------------------------------------------------------
  // Clamp and write
  // ---------------------------------------------------------------------------
  function automatic logic signed [WorkWidth-1:0] clamp(input logic signed [WideWidth-1:0] value,
                                                        output logic hit);
    hit = 1'b0;
    if (value > WideWidth'(WorkMax)) begin
      hit = 1'b1;
      return WorkMax;
    end
    if (value < WideWidth'(WorkMin)) begin
      hit = 1'b1;
      return WorkMin;
    end
    return WorkWidth'(value);
  endfunction

  for (genvar lane = 0; lane < LearnLanes; lane++) begin : g_update
    logic hit_re;
    logic hit_im;
    always_comb begin
      lane_work[lane].re = clamp(total_re[lane], hit_re);
      lane_work[lane].im = clamp(total_im[lane], hit_im);
      lane_write[lane]   = stage4_valid & total_write[lane];
      lane_clamp[lane]   = lane_write[lane] & (hit_re | hit_im);
    end
  end

  assign write_group = stage4_group;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      saturate <= 1'b0;
    end else begin
      saturate <= |lane_clamp;
    end
  end

  assign idle = ~stage1_valid & ~stage2_valid & ~stage3_valid & ~stage4_valid;

  // ---------------------------------------------------------------------------
  // Sums per tap
  // ---------------------------------------------------------------------------
  tdpd_learn_bins u_bins (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (stage3_valid),
      .in_first (stage3_first),
      .in_last  (stage3_last),
      .in_pass  (stage3_pass),
      .in_sum0  (scaled0),
      .in_sum1  (scaled1),
      .in_taps0 (scaled_taps0),
      .in_taps1 (scaled_taps1),
      .bins0    (bins0),
      .bins1    (bins1),
      .done     (bins_done),
      .done_pass(bins_pass)
  );

endmodule
