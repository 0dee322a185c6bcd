// =============================================================================
// tdpd_align_refine.sv : delay refinement by balanced interpolated correlations
// =============================================================================

module tdpd_align_refine
  import tdpd_pkg::*;
#(
    localparam int unsigned CorrWidth  = AlignCorrWidth,
    localparam int unsigned Neighbours = AlignNeighbours,
    localparam int unsigned Taps       = AlignTaps,
    localparam int unsigned TapWidth   = AlignTapWidth
) (
    input logic clk,
    input logic rst_n,
    input logic abort,

    input  logic                                                      start,
    input  logic signed [    FracBits:0]                              start_fraction,
    input  logic                                                      start_hold,
    input  logic signed [Neighbours-1:0][         1:0][CorrWidth-1:0] neighbours,
    input  logic                                                      taps_start,
    input  logic        [  FracBits-1:0]                              taps_fraction,
    output logic                                                      done,
    output logic signed [    FracBits:0]                              fraction,
    output logic signed [      Taps-1:0][TapWidth-1:0]                taps,
    output logic signed [ CorrWidth-1:0]                              corr_re,
    output logic signed [ CorrWidth-1:0]                              corr_im
);

  localparam int unsigned MaxSteps = 16;
  localparam int unsigned HornerWidth = 42;
  localparam int unsigned ProductWidth = CorrWidth + TapWidth;
  localparam int unsigned AccWidth = ProductWidth + 4;
  localparam int unsigned SplitWidth = CorrWidth / 2;
  localparam int unsigned HighWidth = TapWidth + CorrWidth - SplitWidth + 3;
  localparam int unsigned LowWidth = TapWidth + SplitWidth + 4;
  localparam int unsigned Channels = 4;
  localparam int unsigned HornerSplit = HornerWidth / 2;
  localparam int unsigned PowerWidth = 2 * CorrWidth;
  localparam int unsigned PowerHalf = PowerWidth / 2;
  localparam int unsigned BalanceWidth = PowerWidth + 1;
  localparam int unsigned PairWidth = BalanceWidth + 1;
  localparam int unsigned IndexWidth = $clog2(Neighbours);
  localparam int unsigned NeighbourSlots = 1 << IndexWidth;

  // cubic Farrow coefficients, row d = 0..3, tap k = -3..4
  localparam logic [3:0][Taps-1:0][TapWidth-1:0] Farrow = {
    18'sd319,
    -18'sd3292,
    18'sd22970,
    -18'sd54681,
    18'sd54681,
    -18'sd22970,
    18'sd3292,
    -18'sd319,
    18'sd778,
    -18'sd3911,
    18'sd1080,
    18'sd54083,
    -18'sd109959,
    18'sd69990,
    -18'sd13786,
    18'sd1736,
    -18'sd1096,
    18'sd7188,
    -18'sd24000,
    18'sd66045,
    -18'sd10169,
    -18'sd47070,
    18'sd10508,
    -18'sd1418,
    18'sd10,
    -18'sd62,
    18'sd117,
    -18'sd39,
    18'sd65408,
    18'sd166,
    -18'sd76,
    18'sd12
  };

  typedef enum logic [4:0] {
    REFINE_IDLE,
    REFINE_HORNER_MUL,
    REFINE_HORNER_JOIN,
    REFINE_HORNER_ADD,
    REFINE_DOT,
    REFINE_DRAIN,
    REFINE_COMBINE,
    REFINE_SATURATE,
    REFINE_SQUARE,
    REFINE_SQUARE_WAIT,
    REFINE_POWER,
    REFINE_POWER_HIGH,
    REFINE_BALANCE,
    REFINE_BALANCE_HIGH,
    REFINE_COMPARE,
    REFINE_CHOOSE,
    REFINE_FINISH
  } refine_state_e;

  typedef logic signed [1:0][CorrWidth-1:0] corr_t;

  refine_state_e                                           state;
  logic                                                    final_pass;
  logic                                                    taps_only;
  logic signed   [              FracBits:0]                position;
  logic signed   [              FracBits:0]                count;
  logic                                                    downward;
  logic          [                     2:0]                tap;
  logic          [                     1:0]                degree;
  logic signed   [         HornerWidth-1:0]                horner;
  logic signed   [         HornerWidth-1:0]                horner_product;
  logic signed   [  HornerSplit+FracBits:0]                horner_high;
  logic          [HornerSplit+FracBits-1:0]                horner_low;
  logic                                                    late_carry;
  logic                                                    early_carry;
  logic                                                    borrow;
  logic          [                     3:0]                issue;
  logic                                                    select_valid;
  logic                                                    select_first;
  logic                                                    dot_valid;
  logic                                                    dot_first;
  logic          [          IndexWidth-1:0]                late_base;
  logic          [          IndexWidth-1:0]                early_base;
  corr_t                                                   late;
  corr_t                                                   early;
  logic          [          PowerWidth-1:0]                late_sq_re;
  logic          [          PowerWidth-1:0]                late_sq_im;
  logic          [          PowerWidth-1:0]                early_sq_re;
  logic          [          PowerWidth-1:0]                early_sq_im;
  logic          [          PowerWidth-1:0]                late_power;
  logic          [          PowerWidth-1:0]                early_power;
  logic signed   [        BalanceWidth-1:0]                balance;
  logic signed   [        BalanceWidth-1:0]                previous;
  logic signed   [           PairWidth-1:0]                pair;
  logic                                                    crossed;

  logic signed   [            Channels-1:0][ TapWidth-1:0] channel_tap;
  logic signed   [            Channels-1:0][CorrWidth-1:0] channel_corr;
  logic signed   [            Channels-1:0][HighWidth-1:0] product_high;
  logic signed   [            Channels-1:0][ LowWidth-1:0] product_low;
  logic signed   [            Channels-1:0][HighWidth-1:0] sum_high;
  logic signed   [            Channels-1:0][ LowWidth-1:0] sum_low;
  logic signed   [            Channels-1:0][ AccWidth-1:0] channel_sum;
  corr_t                                                   select_late;
  corr_t                                                   select_early;

  function automatic logic signed [CorrWidth-1:0] sat_corr(input logic signed [AccWidth-1:0] value);
    localparam logic signed [AccWidth-1:0] Max = (1 <<< (CorrWidth - 1)) - 1;
    localparam logic signed [AccWidth-1:0] Min = -(1 <<< (CorrWidth - 1));
    logic signed [AccWidth-1:0] shifted;
    shifted = value >>> 16;
    if (shifted > Max) return Max[CorrWidth-1:0];
    if (shifted < Min) return Min[CorrWidth-1:0];
    return shifted[CorrWidth-1:0];
  endfunction

  // Neighbour 0 is lag l_pk - 5. A position x (1/64 sample from l_pk) reads
  // its eight lags from index floor(x / 64) + 2.
  logic signed [FracBits:0] whole;

  assign whole      = position >>> FracBits;
  assign late_base  = IndexWidth'(whole + (final_pass ? 2 : 3));
  assign early_base = IndexWidth'(whole + 1);

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      state          <= REFINE_IDLE;
      final_pass     <= 1'b0;
      taps_only      <= 1'b0;
      position       <= '0;
      count          <= '0;
      downward       <= 1'b0;
      tap            <= '0;
      degree         <= 2'd3;
      horner         <= '0;
      horner_product <= '0;
      horner_high    <= '0;
      horner_low     <= '0;
      late_carry     <= 1'b0;
      early_carry    <= 1'b0;
      borrow         <= 1'b0;
      issue          <= '0;
      taps           <= '0;
      late           <= '0;
      early          <= '0;
      late_power     <= '0;
      early_power    <= '0;
      balance        <= '0;
      previous       <= '0;
      pair           <= '0;
      crossed        <= 1'b0;
      fraction       <= '0;
      corr_re        <= '0;
      corr_im        <= '0;
      done           <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        REFINE_IDLE: begin
          if (start) begin
            position   <= start_fraction;
            count      <= '0;
            final_pass <= start_hold;
            taps_only  <= 1'b0;
            tap        <= '0;
            degree     <= 2'd3;
            horner     <= HornerWidth'(signed'(Farrow[3][0]));
            state      <= REFINE_HORNER_MUL;
          end else if (taps_start) begin
            position  <= signed'({1'b0, taps_fraction});
            taps_only <= 1'b1;
            tap       <= '0;
            degree    <= 2'd3;
            horner    <= HornerWidth'(signed'(Farrow[3][0]));
            state     <= REFINE_HORNER_MUL;
          end
        end

        // taps at the fraction of the position, by Horner's rule, each product in two halves
        REFINE_HORNER_MUL: begin
          horner_high <= signed'(horner[HornerWidth-1:HornerSplit])
              * signed'({1'b0, position[FracBits-1:0]});
          horner_low <= horner[HornerSplit-1:0] * position[FracBits-1:0];
          state <= REFINE_HORNER_JOIN;
        end
        REFINE_HORNER_JOIN: begin
          horner_product <= (HornerWidth'(horner_high) <<< HornerSplit) + HornerWidth'(horner_low);
          state          <= REFINE_HORNER_ADD;
        end
        REFINE_HORNER_ADD: begin
          if (degree == 2'd1) begin
            // the rounding constant sits below the shifted A_0 term, so one add does both
            logic signed [HornerWidth-1:0] total;
            total = horner_product + ((HornerWidth'(signed'(Farrow[0][tap])) <<< 18)
                | HornerWidth'(1 << 17));
            taps[tap] <= TapWidth'(total >>> 18);
            if (tap == 3'(Taps - 1)) begin
              issue <= '0;
              state <= taps_only ? REFINE_FINISH : REFINE_DOT;
            end else begin
              tap    <= tap + 1'b1;
              degree <= 2'd3;
              horner <= HornerWidth'(signed'(Farrow[3][3'(tap+1)]));
              state  <= REFINE_HORNER_MUL;
            end
          end else begin
            horner <= horner_product
                + (HornerWidth'(signed'(Farrow[degree-2'd1][tap])) <<< (6 * (4 - degree)));
            degree <= degree - 1'b1;
            state <= REFINE_HORNER_MUL;
          end
        end

        // one product per tap and side, accumulated a cycle later
        REFINE_DOT: begin
          issue <= issue + 1'b1;
          if (issue == 4'(Taps - 1)) begin
            state <= REFINE_DRAIN;
          end
        end
        REFINE_DRAIN: begin
          if (!select_valid && !dot_valid) begin
            state <= REFINE_COMBINE;
          end
        end
        REFINE_COMBINE: begin
          state <= REFINE_SATURATE;
        end
        REFINE_SATURATE: begin
          late[0]  <= sat_corr(channel_sum[0]);
          late[1]  <= sat_corr(channel_sum[1]);
          early[0] <= sat_corr(channel_sum[2]);
          early[1] <= sat_corr(channel_sum[3]);
          state    <= final_pass ? REFINE_FINISH : REFINE_SQUARE;
        end

        // balance of the two sides
        // the squares take two cycles
        REFINE_SQUARE: begin
          state <= REFINE_SQUARE_WAIT;
        end
        REFINE_SQUARE_WAIT: begin
          state <= REFINE_POWER;
        end
        REFINE_POWER: begin
          {late_carry, late_power[PowerHalf-1:0]} <= {1'b0, late_sq_re[PowerHalf-1:0]}
              + {1'b0, late_sq_im[PowerHalf-1:0]};
          {early_carry, early_power[PowerHalf-1:0]} <= {1'b0, early_sq_re[PowerHalf-1:0]}
              + {1'b0, early_sq_im[PowerHalf-1:0]};
          state <= REFINE_POWER_HIGH;
        end
        REFINE_POWER_HIGH: begin
          late_power[PowerWidth-1:PowerHalf] <= late_sq_re[PowerWidth-1:PowerHalf]
              + late_sq_im[PowerWidth-1:PowerHalf] + PowerHalf'(late_carry);
          early_power[PowerWidth-1:PowerHalf] <= early_sq_re[PowerWidth-1:PowerHalf]
              + early_sq_im[PowerWidth-1:PowerHalf] + PowerHalf'(early_carry);
          state <= REFINE_BALANCE;
        end
        REFINE_BALANCE: begin
          {borrow, balance[PowerHalf-1:0]} <= {1'b0, late_power[PowerHalf-1:0]}
              - {1'b0, early_power[PowerHalf-1:0]};
          state <= REFINE_BALANCE_HIGH;
        end
        REFINE_BALANCE_HIGH: begin
          balance[BalanceWidth-1:PowerHalf] <= {1'b0, late_power[PowerWidth-1:PowerHalf]}
              - {1'b0, early_power[PowerWidth-1:PowerHalf]} - (PowerHalf + 1)'(borrow);
          state <= REFINE_COMPARE;
        end
        REFINE_COMPARE: begin
          pair    <= PairWidth'(previous) + PairWidth'(balance);
          crossed <= downward ? (balance >= 0) : (balance <= 0);
          state   <= REFINE_CHOOSE;
        end
        REFINE_CHOOSE: begin
          logic advance;
          logic keep_current;
          advance = 1'b0;
          keep_current = downward ? (pair < 0) : (pair > 0);
          if (count == '0) begin
            if (balance == '0) begin
              final_pass <= 1'b1;
            end else begin
              downward <= balance[BalanceWidth-1];
              advance = 1'b1;
            end
          end else if (crossed) begin
            if (!keep_current) begin
              position <= downward ? position + 1'b1 : position - 1'b1;
            end
            final_pass <= 1'b1;
          end else if (count == (FracBits + 1)'(MaxSteps)) begin
            final_pass <= 1'b1;
          end else begin
            advance = 1'b1;
          end
          if (advance) begin
            previous <= balance;
            count    <= count + 1'b1;
            if ((count == '0) ? balance[BalanceWidth-1] : downward) begin
              position <= position - 1'b1;
            end else begin
              position <= position + 1'b1;
            end
          end
          tap    <= '0;
          degree <= 2'd3;
          horner <= HornerWidth'(signed'(Farrow[3][0]));
          state  <= REFINE_HORNER_MUL;
        end

        // a taps request leaves the refined delay and its correlation alone
        REFINE_FINISH: begin
          if (!taps_only) begin
            fraction <= position;
            corr_re  <= signed'(late[0]);
            corr_im  <= signed'(late[1]);
          end
          done  <= 1'b1;
          state <= REFINE_IDLE;
        end
        default: state <= REFINE_IDLE;
      endcase
    end
  end

  tdpd_align_square #(
      .Width(CorrWidth)
  ) u_late_re (
      .clk   (clk),
      .value (late[0]),
      .square(late_sq_re)
  );

  tdpd_align_square #(
      .Width(CorrWidth)
  ) u_late_im (
      .clk   (clk),
      .value (late[1]),
      .square(late_sq_im)
  );

  tdpd_align_square #(
      .Width(CorrWidth)
  ) u_early_re (
      .clk   (clk),
      .value (early[0]),
      .square(early_sq_re)
  );

  tdpd_align_square #(
      .Width(CorrWidth)
  ) u_early_im (
      .clk   (clk),
      .value (early[1]),
      .square(early_sq_im)
  );

  // Dot products, late side at x + 64 (or x itself in the final pass), early
  // side at x - 64. Channels 0 and 1 are the late re and im, 2 and 3 the early
  // ones. Each product is split at the middle of the correlation word into two
  // shorter products that are summed apart and joined after the last tap.

  // The indices are four bits wide, so the reads see sixteen slots, of which
  // those past the last neighbour read zero.
  logic signed [NeighbourSlots-1:0][1:0][CorrWidth-1:0] neighbour_slots;

  assign neighbour_slots = {{((NeighbourSlots - Neighbours) * 2 * CorrWidth) {1'b0}}, neighbours};
  assign select_late     = neighbour_slots[late_base+IndexWidth'(issue)];
  assign select_early    = neighbour_slots[early_base+IndexWidth'(issue)];

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      select_valid <= 1'b0;
      select_first <= 1'b0;
      dot_valid    <= 1'b0;
      dot_first    <= 1'b0;
      channel_tap  <= '0;
      channel_corr <= '0;
      product_high <= '0;
      product_low  <= '0;
      sum_high     <= '0;
      sum_low      <= '0;
      channel_sum  <= '0;
    end else begin
      select_valid <= (state == REFINE_DOT);
      select_first <= (issue == '0);
      dot_valid    <= select_valid;
      dot_first    <= select_first;
      for (int c = 0; c < Channels; c++) begin
        channel_tap[c] <= taps[issue[2:0]];
        channel_corr[c] <= (c < 2) ? select_late[c%2] : select_early[c%2];

        product_high[c] <= HighWidth'(signed'(channel_tap[c])
            * signed'(channel_corr[c][CorrWidth-1:SplitWidth]));
        product_low[c] <= LowWidth'(signed'(channel_tap[c])
            * signed'({1'b0, channel_corr[c][SplitWidth-1:0]}));

        if (dot_valid) begin
          sum_high[c] <= (dot_first ? '0 : sum_high[c]) + product_high[c];
          sum_low[c]  <= (dot_first ? '0 : sum_low[c]) + product_low[c];
        end

        if (state == REFINE_COMBINE) begin
          channel_sum[c] <= (AccWidth'(signed'(sum_high[c])) <<< SplitWidth)
              + AccWidth'(signed'(sum_low[c]));
        end
      end
    end
  end

endmodule
