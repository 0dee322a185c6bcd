// =============================================================================
// tdpd_align_solve.sv : checks, fraction, Farrow taps, phase and gain
// =============================================================================

module tdpd_align_solve
  import tdpd_pkg::*;
#(
    localparam int unsigned CorrWidth   = AlignCorrWidth,
    localparam int unsigned PowerWidth  = AlignPowerWidth,
    localparam int unsigned ScaledWidth = 26,
    localparam int unsigned SumWidth    = AlignSumWidth,
    localparam int unsigned LagWidth    = AlignLagWidth,
    localparam int unsigned DelayWidth  = LagWidth + FracBits,
    localparam int unsigned Neighbours  = AlignNeighbours,
    localparam int unsigned Taps        = AlignTaps,
    localparam int unsigned TapWidth    = AlignTapWidth,
    localparam int unsigned AngleWidth  = AlignAngleWidth,
    localparam int unsigned GainWidth   = 16
) (
    input logic clk,
    input logic rst_n,
    input logic abort,

    // checks and phase after the scan
    input logic                                              solve_start,
    input logic        [ScaledWidth-1:0]                     energy_u,
    input logic        [ScaledWidth-1:0]                     energy_obs,
    input logic signed [   LagWidth-1:0]                     peak_lag,
    input logic        [ PowerWidth-1:0]                     peak_power,
    input logic        [ PowerWidth-1:0]                     side_power,
    input logic        [ PowerWidth-1:0]                     minus_power,
    input logic        [ PowerWidth-1:0]                     plus_power,
    input logic signed [ Neighbours-1:0][1:0][CorrWidth-1:0] neighbours,
    input logic        [           15:0]                     quality_limit,
    input logic        [            7:0]                     unique_ratio,
    input logic        [           15:0]                     curvature_limit,
    input coef_t                                             programmed,
    input logic                                              hold,
    input logic                                              delay_hold,
    input logic signed [ DelayWidth-1:0]                     applied,
    input logic        [            3:0]                     delay_shift,
    input logic                                              decimated,

    // residual gain after the evaluate stream
    input logic                       gain_start,
    input logic signed [  SumWidth:0] cross_re,
    input logic signed [  SumWidth:0] cross_im,
    input logic        [SumWidth-1:0] ref_energy,

    output logic                                         busy,
    output logic                                         done,
    output logic                                         fail,
    output align_reason_e                                reason,
    output logic          [          15:0]               quality,
    output logic          [          15:0]               curvature,
    output logic signed   [    FracBits:0]               fraction,
    output logic signed   [    FracBits:0]               refined,
    output logic signed   [DelayWidth-1:0]               delay,
    output logic signed   [  LagWidth-1:0]               tap_lag,
    output logic signed   [      Taps-1:0][TapWidth-1:0] taps,
    output logic          [AngleWidth-1:0]               phase,
    output logic                                         norm_update,
    output coef_t                                        norm,
    output logic signed   [ GainWidth-1:0]               gain_re,
    output logic signed   [ GainWidth-1:0]               gain_im
);

  localparam int unsigned DenWidth = 52;
  localparam int unsigned NumWidth = 68;
  localparam int unsigned QuotWidth = 16;
  localparam int unsigned VectorWidth = CorrWidth + CoefWidth + 1;
  localparam int unsigned CorrHalf = CorrWidth / 2;
  localparam int unsigned PartWidth = CoefWidth + CorrHalf + 1;
  localparam int unsigned CordicWidth = 48;
  localparam int unsigned CordicHalf = CordicWidth / 2;
  localparam int unsigned InverseGain = 79594;
  localparam logic signed [LagWidth-1:0] EdgeLag = LagWidth'(AlignMaxLag + 1);
  // the balance reads five lags either side, all within the correlated range
  localparam logic signed [LagWidth-1:0] RefineLag = LagWidth'(AlignMaxLag - 4);
  localparam int unsigned StepWidth = DelayWidth + 1;
  localparam logic signed [StepWidth-1:0] OneSample = StepWidth'(1 << FracBits);
  localparam logic signed [StepWidth-1:0] DelayMax = StepWidth'((AlignMaxLag + 1) * 64 - 1);
  localparam logic signed [StepWidth-1:0] DelayMin = -StepWidth'((AlignMaxLag + 1) * 64);

  typedef enum logic [4:0] {
    SOLVE_IDLE,
    SOLVE_DENOMINATOR,
    SOLVE_QUALITY,
    SOLVE_RATIO,
    SOLVE_CHECK,
    SOLVE_CURVATURE,
    SOLVE_CURVATURE_CHECK,
    SOLVE_FRACTION,
    SOLVE_REFINE,
    SOLVE_DELAY_DIFF,
    SOLVE_DELAY_STEP,
    SOLVE_DELAY_CLAMP,
    SOLVE_TAPS,
    SOLVE_VECTOR_MUL,
    SOLVE_VECTOR_JOIN,
    SOLVE_VECTOR_ADD,
    SOLVE_VECTOR_HIGH,
    SOLVE_VECTORING,
    SOLVE_SCALE_MUL,
    SOLVE_SCALE_ROUND,
    SOLVE_ROTATING,
    SOLVE_FINISH,
    SOLVE_GAIN_RE,
    SOLVE_GAIN_IM
  } solve_state_e;

  solve_state_e                 state;

  // divider
  logic                         div_start;
  logic         [ NumWidth-1:0] div_numerator;
  logic         [ DenWidth-1:0] div_denominator;
  logic         [          4:0] div_bits;
  logic                         div_busy_unused;
  logic                         div_done;
  logic         [QuotWidth-1:0] div_quotient;

  tdpd_align_divider #(
      .NumWidth (NumWidth),
      .DenWidth (DenWidth),
      .QuotWidth(QuotWidth)
  ) u_divider (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (div_start),
      .numerator  (div_numerator),
      .denominator(div_denominator),
      .bits       (div_bits),
      .busy       (div_busy_unused),
      .done       (div_done),
      .quotient   (div_quotient)
  );

  // refinement
  logic                                      refine_start;
  logic                                      refine_done;
  logic signed [   FracBits:0]               refine_fraction;
  logic signed [     Taps-1:0][TapWidth-1:0] refine_taps;
  logic signed [CorrWidth-1:0]               refine_re;
  logic signed [CorrWidth-1:0]               refine_im;

  logic                                      taps_start;
  logic        [ FracBits-1:0]               taps_fraction;

  // At R > 1 the taps move u and y by -m / 64, at the fraction 64 - m
  assign taps_fraction = decimated ? -delay[FracBits-1:0] : delay[FracBits-1:0];

  tdpd_align_refine u_refine (
      .clk           (clk),
      .rst_n         (rst_n),
      .abort         (abort),
      .start         (refine_start),
      .start_fraction(fraction),
      .start_hold    ((peak_lag < -RefineLag) || (peak_lag > RefineLag)),
      .neighbours    (neighbours),
      .taps_start    (taps_start),
      .taps_fraction (taps_fraction),
      .done          (refine_done),
      .fraction      (refine_fraction),
      .taps          (refine_taps),
      .corr_re       (refine_re),
      .corr_im       (refine_im)
  );

  // CORDIC
  logic                          cordic_start;
  logic                          cordic_rotate;
  logic signed [CordicWidth-1:0] cordic_x;
  logic signed [CordicWidth-1:0] cordic_y;
  logic        [ AngleWidth-1:0] cordic_angle;
  logic                          cordic_busy;
  logic                          cordic_done;
  logic signed [CordicWidth-1:0] cordic_x_out;
  logic signed [CordicWidth-1:0] cordic_y_out;
  logic        [ AngleWidth-1:0] cordic_angle_out;

  tdpd_align_cordic #(
      .Width(CordicWidth)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (cordic_start),
      .rotate   (cordic_rotate),
      .x_in     (cordic_x),
      .y_in     (cordic_y),
      .angle_in (cordic_angle),
      .busy     (cordic_busy),
      .done     (cordic_done),
      .x_out    (cordic_x_out),
      .y_out    (cordic_y_out),
      .angle_out(cordic_angle_out)
  );

  // working registers
  logic                                         div_pending;
  logic signed [  CorrWidth-1:0]                cs_re;
  logic signed [  CorrWidth-1:0]                cs_im;
  logic signed [VectorWidth-1:0]                vector_rr;
  logic signed [VectorWidth-1:0]                vector_ii;
  logic signed [VectorWidth-1:0]                vector_ri;
  logic signed [VectorWidth-1:0]                vector_ir;
  logic signed [ CoefWidth+18:0]                scale_re;
  logic signed [ CoefWidth+18:0]                scale_im;
  logic signed [CordicWidth-1:0]                scaled_re;
  logic signed [CordicWidth-1:0]                scaled_im;
  logic signed [  StepWidth-1:0]                measured;
  logic signed [  StepWidth-1:0]                difference;
  logic signed [  StepWidth-1:0]                step;
  logic                                         follow;
  logic                                         jump;

  // products of the programmed factor with the halves of c_s, in the order rr, ii, ri, ir
  logic signed [            3:0][PartWidth-1:0] part_high;
  logic signed [            3:0][PartWidth-1:0] part_low;
  logic                                         x_carry;
  logic                                         y_carry;

  // phasor v = c_s n sign-extended for the CORDIC, ii inverted for the subtract
  logic        [CordicWidth-1:0]                rr_wide;
  logic        [CordicWidth-1:0]                ii_inverse;
  logic        [CordicWidth-1:0]                ri_wide;
  logic        [CordicWidth-1:0]                ir_wide;

  assign rr_wide    = CordicWidth'(vector_rr);
  assign ii_inverse = ~CordicWidth'(vector_ii);
  assign ri_wide    = CordicWidth'(vector_ri);
  assign ir_wide    = CordicWidth'(vector_ir);

  function automatic logic signed [CoefWidth-1:0] sat_coef(
      input logic signed [CordicWidth-1:0] value);
    localparam logic signed [CordicWidth-1:0] Max = (1 <<< (CoefWidth - 1)) - 1;
    localparam logic signed [CordicWidth-1:0] Min = -(1 <<< (CoefWidth - 1));
    if (value > Max) return Max[CoefWidth-1:0];
    if (value < Min) return Min[CoefWidth-1:0];
    return value[CoefWidth-1:0];
  endfunction

  // The clamp is kept as a guard on the applied delay, although no input
  // reaches it. The peak lies within AlignMaxLag lags and the fraction within
  // -64 to 63, so measured and every step toward it stay inside DelayMin to
  // DelayMax. Its two limits are left out of coverage for that reason.
  function automatic logic signed [DelayWidth-1:0] clamp_delay(
      input logic signed [StepWidth-1:0] value);
    /* verilator coverage_off */
    if (value > DelayMax) return DelayMax[DelayWidth-1:0];
    if (value < DelayMin) return DelayMin[DelayWidth-1:0];
    /* verilator coverage_on */
    return value[DelayWidth-1:0];
  endfunction

  // c times n as c_high 2^12 n + c_low n, with c_low taken unsigned
  function automatic logic signed [PartWidth-1:0] split_high(
      input logic signed [CorrHalf-1:0] high, input logic signed [CoefWidth-1:0] factor);
    return PartWidth'(high * factor);
  endfunction

  function automatic logic signed [PartWidth-1:0] split_low(
      input logic [CorrHalf-1:0] low, input logic signed [CoefWidth-1:0] factor);
    return PartWidth'(signed'({1'b0, low}) * factor);
  endfunction

  function automatic logic signed [VectorWidth-1:0] join_parts(
      input logic signed [PartWidth-1:0] high, input logic signed [PartWidth-1:0] low);
    return (VectorWidth'(high) <<< CorrHalf) + VectorWidth'(low);
  endfunction

  function automatic logic [SumWidth:0] magnitude(input logic signed [SumWidth:0] value);
    return value[SumWidth] ? unsigned'(-value) : unsigned'(value);
  endfunction

  // The programmed factor and ratio are registered here because they arrive
  // from the register file on nets of high fan-out, ahead of multiplies.
  coef_t       factor_q;
  logic  [7:0] ratio_q;

  always_ff @(posedge clk) begin
    factor_q <= programmed;
    ratio_q  <= unique_ratio;
  end

  assign busy = (state != SOLVE_IDLE);

  // wide operands of the checks, formed over several cycles from the start
  logic                         figures_ready;
  logic        [  DenWidth-1:0] denominator;
  logic        [PowerWidth+8:0] side_scaled;
  logic        [PowerWidth+1:0] bend;
  logic signed [PowerWidth+1:0] slope;
  logic        [  NumWidth-1:0] fraction_numerator;

  tdpd_align_figures #(
      .ScaledWidth(ScaledWidth),
      .PowerWidth (PowerWidth),
      .DenWidth   (DenWidth),
      .NumWidth   (NumWidth)
  ) u_figures (
      .clk        (clk),
      .rst_n      (rst_n),
      .load       (solve_start && (state == SOLVE_IDLE)),
      .energy_u   (energy_u),
      .energy_obs (energy_obs),
      .peak_power (peak_power),
      .side_power (side_power),
      .minus_power(minus_power),
      .plus_power (plus_power),
      .ratio      (ratio_q),
      .ready      (figures_ready),
      .denominator(denominator),
      .side_scaled(side_scaled),
      .bend       (bend),
      .slope      (slope),
      .numerator  (fraction_numerator)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      state           <= SOLVE_IDLE;
      done            <= 1'b0;
      fail            <= 1'b0;
      reason          <= ALIGN_OK;
      quality         <= '0;
      curvature       <= '0;
      fraction        <= '0;
      delay           <= '0;
      tap_lag         <= '0;
      taps            <= '0;
      phase           <= '0;
      norm_update     <= 1'b0;
      norm            <= '0;
      gain_re         <= '0;
      gain_im         <= '0;
      div_start       <= 1'b0;
      div_numerator   <= '0;
      div_denominator <= '0;
      div_bits        <= '0;
      div_pending     <= 1'b0;
      cordic_start    <= 1'b0;
      cordic_rotate   <= 1'b0;
      cordic_x        <= '0;
      cordic_y        <= '0;
      cordic_angle    <= '0;
      refine_start    <= 1'b0;
      taps_start      <= 1'b0;
      refined         <= '0;
      measured        <= '0;
      difference      <= '0;
      step            <= '0;
      follow          <= 1'b0;
      jump            <= 1'b0;
      cs_re           <= '0;
      cs_im           <= '0;
      vector_rr       <= '0;
      vector_ii       <= '0;
      vector_ri       <= '0;
      vector_ir       <= '0;
      part_high       <= '0;
      part_low        <= '0;
      x_carry         <= 1'b0;
      y_carry         <= 1'b0;
      scale_re        <= '0;
      scale_im        <= '0;
      scaled_re       <= '0;
      scaled_im       <= '0;
    end else begin
      done         <= 1'b0;
      div_start    <= 1'b0;
      refine_start <= 1'b0;
      taps_start   <= 1'b0;
      cordic_start <= 1'b0;
      norm_update  <= 1'b0;
      case (state)
        SOLVE_IDLE: begin
          if (solve_start) begin
            fail      <= 1'b0;
            reason    <= ALIGN_OK;
            curvature <= '0;
            fraction  <= '0;
            refined   <= '0;
            phase     <= '0;
            state     <= SOLVE_DENOMINATOR;
          end else if (gain_start) begin
            div_start       <= 1'b1;
            div_numerator   <= NumWidth'(magnitude(cross_re)) << 14;
            div_denominator <= DenWidth'(ref_energy);
            div_bits        <= 5'd15;
            div_pending     <= 1'b1;
            state           <= SOLVE_GAIN_RE;
          end
        end

        // normalized peak
        SOLVE_DENOMINATOR: begin
          if (figures_ready) begin
            div_start       <= 1'b1;
            div_numerator   <= NumWidth'(peak_power) << 16;
            div_denominator <= denominator;
            div_bits        <= 5'd16;
            div_pending     <= 1'b1;
            state           <= SOLVE_QUALITY;
          end
        end
        SOLVE_QUALITY: begin
          div_pending <= 1'b0;
          if (div_done) begin
            quality <= div_quotient;
            state   <= SOLVE_RATIO;
          end
        end
        SOLVE_RATIO: begin
          state <= SOLVE_CHECK;
        end
        SOLVE_CHECK: begin
          if (quality < quality_limit) begin
            reason <= ALIGN_QUALITY;
            fail   <= 1'b1;
            state  <= SOLVE_FINISH;
          end else if ((peak_lag == EdgeLag) || (peak_lag == -EdgeLag)) begin
            reason <= ALIGN_EDGE;
            fail   <= 1'b1;
            state  <= SOLVE_FINISH;
          end else if ((PowerWidth + 9)'({peak_power, 4'b0}) <= side_scaled) begin
            reason <= ALIGN_UNIQUE;
            fail   <= 1'b1;
            state  <= SOLVE_FINISH;
          end else begin
            div_start       <= 1'b1;
            div_numerator   <= NumWidth'(bend) << 16;
            div_denominator <= DenWidth'(peak_power);
            div_bits        <= 5'd16;
            div_pending     <= 1'b1;
            state           <= SOLVE_CURVATURE;
          end
        end

        // curvature and fraction
        SOLVE_CURVATURE: begin
          div_pending <= 1'b0;
          if (div_done) begin
            curvature <= div_quotient;
            state     <= SOLVE_CURVATURE_CHECK;
          end
        end
        SOLVE_CURVATURE_CHECK: begin
          if (curvature < curvature_limit) begin
            reason <= ALIGN_CURVATURE;
            fail   <= 1'b1;
            state  <= SOLVE_FINISH;
          end else begin
            div_start       <= (bend != '0);
            div_numerator   <= fraction_numerator;
            div_denominator <= DenWidth'({bend, 1'b0});
            div_bits        <= 5'd6;
            div_pending     <= (bend != '0);
            state           <= SOLVE_FRACTION;
          end
        end
        SOLVE_FRACTION: begin
          div_pending <= 1'b0;
          if (bend == '0) begin
            fraction     <= '0;
            refine_start <= 1'b1;
            state        <= SOLVE_REFINE;
          end else if (div_done) begin
            fraction <= slope[PowerWidth+1] ? -(FracBits + 1)'(div_quotient)
                                            : (FracBits + 1)'(div_quotient);
            refine_start <= 1'b1;
            state <= SOLVE_REFINE;
          end
        end
        SOLVE_REFINE: begin
          if (refine_done) begin
            refined  <= refine_fraction;
            measured <= (StepWidth'(peak_lag) <<< FracBits) + StepWidth'(refine_fraction);
            cs_re    <= refine_re;
            cs_im    <= refine_im;
            state    <= SOLVE_DELAY_DIFF;
          end
        end

        // applied delay from the refined one
        SOLVE_DELAY_DIFF: begin
          difference <= measured - StepWidth'(applied);
          state      <= SOLVE_DELAY_STEP;
        end
        SOLVE_DELAY_STEP: begin
          jump <= delay_hold && ((difference > OneSample) || (difference < -OneSample));
          follow <= !delay_hold || (difference > OneSample) || (difference < -OneSample)
              || (delay_shift == '0);
          step <= (difference + ((StepWidth'(1) <<< delay_shift) >>> 1)) >>> delay_shift;
          state <= SOLVE_DELAY_CLAMP;
        end
        SOLVE_DELAY_CLAMP: begin
          delay      <= clamp_delay(follow ? measured : StepWidth'(applied) + step);
          taps_start <= 1'b1;
          state      <= SOLVE_TAPS;
        end
        SOLVE_TAPS: begin
          if (refine_done) begin
            tap_lag <= LagWidth'(delay >>> FracBits);
            taps    <= refine_taps;
            state   <= SOLVE_VECTOR_MUL;
          end
        end

        // residual phase after the programmed factor
        SOLVE_VECTOR_MUL: begin
          part_high[0] <= split_high(cs_re[CorrWidth-1:CorrHalf], factor_q.re);
          part_high[1] <= split_high(cs_im[CorrWidth-1:CorrHalf], factor_q.im);
          part_high[2] <= split_high(cs_re[CorrWidth-1:CorrHalf], factor_q.im);
          part_high[3] <= split_high(cs_im[CorrWidth-1:CorrHalf], factor_q.re);
          part_low[0]  <= split_low(cs_re[CorrHalf-1:0], factor_q.re);
          part_low[1]  <= split_low(cs_im[CorrHalf-1:0], factor_q.im);
          part_low[2]  <= split_low(cs_re[CorrHalf-1:0], factor_q.im);
          part_low[3]  <= split_low(cs_im[CorrHalf-1:0], factor_q.re);
          state        <= SOLVE_VECTOR_JOIN;
        end
        SOLVE_VECTOR_JOIN: begin
          vector_rr <= join_parts(part_high[0], part_low[0]);
          vector_ii <= join_parts(part_high[1], part_low[1]);
          vector_ri <= join_parts(part_high[2], part_low[2]);
          vector_ir <= join_parts(part_high[3], part_low[3]);
          state     <= SOLVE_VECTOR_ADD;
        end
        SOLVE_VECTOR_ADD: begin
          {x_carry, cordic_x[CordicHalf-1:0]} <= {1'b0, rr_wide[CordicHalf-1:0]}
              + {1'b0, ii_inverse[CordicHalf-1:0]} + (CordicHalf + 1)'(1);
          {y_carry, cordic_y[CordicHalf-1:0]} <= {1'b0, ri_wide[CordicHalf-1:0]}
              + {1'b0, ir_wide[CordicHalf-1:0]};
          state <= SOLVE_VECTOR_HIGH;
        end
        SOLVE_VECTOR_HIGH: begin
          cordic_x[CordicWidth-1:CordicHalf] <= rr_wide[CordicWidth-1:CordicHalf]
              + ii_inverse[CordicWidth-1:CordicHalf] + CordicHalf'(x_carry);
          cordic_y[CordicWidth-1:CordicHalf] <= ri_wide[CordicWidth-1:CordicHalf]
              + ir_wide[CordicWidth-1:CordicHalf] + CordicHalf'(y_carry);
          cordic_start <= 1'b1;
          cordic_rotate <= 1'b0;
          cordic_angle <= '0;
          state <= SOLVE_VECTORING;
        end
        SOLVE_VECTORING: begin
          if (cordic_done) begin
            phase <= cordic_angle_out;
            state <= (hold && !jump) ? SOLVE_FINISH : SOLVE_SCALE_MUL;
          end
        end

        // programmed magnitude, measured phase
        SOLVE_SCALE_MUL: begin
          scale_re <= factor_q.re * signed'(18'(InverseGain));
          scale_im <= factor_q.im * signed'(18'(InverseGain));
          state    <= SOLVE_SCALE_ROUND;
        end
        SOLVE_SCALE_ROUND: begin
          scaled_re <= ((CordicWidth'(scale_re) + (1 <<< 16)) >>> 17) <<< 4;
          scaled_im <= ((CordicWidth'(scale_im) + (1 <<< 16)) >>> 17) <<< 4;
          state     <= SOLVE_ROTATING;
        end
        SOLVE_ROTATING: begin
          if (!cordic_busy && !cordic_start && !cordic_done) begin
            cordic_start  <= 1'b1;
            cordic_rotate <= 1'b1;
            cordic_x      <= scaled_re;
            cordic_y      <= scaled_im;
            cordic_angle  <= -phase;
          end
          if (cordic_done) begin
            norm.re     <= sat_coef((cordic_x_out + 8) >>> 4);
            norm.im     <= sat_coef((cordic_y_out + 8) >>> 4);
            norm_update <= 1'b1;
            state       <= SOLVE_FINISH;
          end
        end

        SOLVE_FINISH: begin
          done  <= 1'b1;
          state <= SOLVE_IDLE;
        end

        // residual gain
        SOLVE_GAIN_RE: begin
          div_pending <= 1'b0;
          if (div_done) begin
            gain_re <= cross_re[SumWidth] ? -GainWidth'(div_quotient) : GainWidth'(div_quotient);
            div_start <= 1'b1;
            div_numerator <= NumWidth'(magnitude(cross_im)) << 14;
            div_denominator <= DenWidth'(ref_energy);
            div_bits <= 5'd15;
            div_pending <= 1'b1;
            state <= SOLVE_GAIN_IM;
          end
        end
        SOLVE_GAIN_IM: begin
          div_pending <= 1'b0;
          if (div_done && !div_pending) begin
            gain_im <= cross_im[SumWidth] ? -GainWidth'(div_quotient) : GainWidth'(div_quotient);
            done    <= 1'b1;
            state   <= SOLVE_IDLE;
          end
        end
        default: state <= SOLVE_IDLE;
      endcase
    end
  end

endmodule
