// =============================================================================
// tdpd_align_figures.sv : wide operands of the alignment checks
// =============================================================================

module tdpd_align_figures #(
    parameter  int unsigned ScaledWidth = 26,
    parameter  int unsigned PowerWidth  = 48,
    parameter  int unsigned DenWidth    = 52,
    parameter  int unsigned NumWidth    = 68,
    localparam int unsigned RatioWidth  = 8
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  load,
    input  logic        [        ScaledWidth-1:0] energy_u,
    input  logic        [        ScaledWidth-1:0] energy_obs,
    input  logic        [         PowerWidth-1:0] peak_power,
    input  logic        [         PowerWidth-1:0] side_power,
    input  logic        [         PowerWidth-1:0] minus_power,
    input  logic        [         PowerWidth-1:0] plus_power,
    input  logic        [         RatioWidth-1:0] ratio,
    output logic                                  ready,
    output logic        [           DenWidth-1:0] denominator,
    output logic        [PowerWidth+RatioWidth:0] side_scaled,
    output logic        [         PowerWidth+1:0] bend,
    output logic signed [         PowerWidth+1:0] slope,
    output logic        [           NumWidth-1:0] numerator
);

  localparam int unsigned EnergyHalf = ScaledWidth / 2;
  localparam int unsigned PowerHalf = PowerWidth / 2;
  localparam int unsigned ProductWidth = 2 * EnergyHalf;
  localparam int unsigned PartWidth = ProductWidth + EnergyHalf;
  localparam int unsigned SideWidth = PowerHalf + RatioWidth;
  localparam int unsigned NumberHalf = NumWidth / 2;
  localparam int unsigned Stages = 4;

  typedef logic [PowerHalf-1:0] half_t;

  // Every operand is split at its middle and each half goes through its own
  // register stage, so no add or multiply here spans a whole word in one
  // cycle. The results settle Stages cycles after load, and ready says so.
  logic [Stages-1:0] settle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle <= '0;
    end else begin
      settle <= {settle[Stages-2:0], load};
    end
  end

  assign ready = (settle == '0);

  // ---------------------------------------------------------------------------
  // Stage 1, on load
  // ---------------------------------------------------------------------------
  logic        [ProductWidth-1:0] energy_ll;
  logic        [ProductWidth-1:0] energy_lh;
  logic        [ProductWidth-1:0] energy_hl;
  logic        [ProductWidth-1:0] energy_hh;
  logic        [   SideWidth-1:0] side_low;
  logic        [   SideWidth-1:0] side_high;
  half_t                          bend_low;
  logic signed [             1:0] bend_carry;
  logic        [     PowerHalf:0] twice_peak_high;
  half_t                          minus_high;
  half_t                          plus_high;
  half_t                          rise_low;
  logic signed [             1:0] rise_carry;
  half_t                          fall_low;
  logic signed [             1:0] fall_carry;

  always_ff @(posedge clk) begin
    if (load) begin
      logic signed [PowerHalf+1:0] bend_part;
      logic signed [PowerHalf+1:0] rise_part;
      logic signed [PowerHalf+1:0] fall_part;

      // energies in 13-bit halves
      energy_ll <= energy_u[EnergyHalf-1:0] * energy_obs[EnergyHalf-1:0];
      energy_lh <= energy_u[EnergyHalf-1:0] * energy_obs[ScaledWidth-1:EnergyHalf];
      energy_hl <= energy_u[ScaledWidth-1:EnergyHalf] * energy_obs[EnergyHalf-1:0];
      energy_hh <= energy_u[ScaledWidth-1:EnergyHalf] * energy_obs[ScaledWidth-1:EnergyHalf];

      side_low  <= side_power[PowerHalf-1:0] * ratio;
      side_high <= side_power[PowerWidth-1:PowerHalf] * ratio;

      // low halves of 2 P - P(-1) - P(+1), P(+1) - P(-1) and P(-1) - P(+1)
      bend_part = signed'({2'b00, peak_power[PowerHalf-2:0], 1'b0})
          - signed'({2'b00, minus_power[PowerHalf-1:0]})
          - signed'({2'b00, plus_power[PowerHalf-1:0]});
      rise_part = signed'({2'b00, plus_power[PowerHalf-1:0]})
          - signed'({2'b00, minus_power[PowerHalf-1:0]});
      fall_part = signed'({2'b00, minus_power[PowerHalf-1:0]})
          - signed'({2'b00, plus_power[PowerHalf-1:0]});
      bend_low        <= bend_part[PowerHalf-1:0];
      bend_carry      <= bend_part[PowerHalf+1:PowerHalf];
      rise_low        <= rise_part[PowerHalf-1:0];
      rise_carry      <= rise_part[PowerHalf+1:PowerHalf];
      fall_low        <= fall_part[PowerHalf-1:0];
      fall_carry      <= fall_part[PowerHalf+1:PowerHalf];

      twice_peak_high <= peak_power[PowerWidth-1:PowerHalf-1];
      minus_high      <= minus_power[PowerWidth-1:PowerHalf];
      plus_high       <= plus_power[PowerWidth-1:PowerHalf];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2
  // ---------------------------------------------------------------------------
  logic        [          PartWidth-1:0] denominator_low;
  logic        [          PartWidth-1:0] denominator_high;
  logic signed [          PowerHalf+1:0] bend_high;
  logic signed [          PowerHalf+1:0] rise_high;
  logic signed [          PowerHalf+1:0] fall_high;
  logic        [PowerWidth+RatioWidth:0] side_sum;

  always_ff @(posedge clk) begin
    denominator_low <= PartWidth'(energy_ll) + (PartWidth'(energy_hl) << EnergyHalf);
    denominator_high <= PartWidth'(energy_lh) + (PartWidth'(energy_hh) << EnergyHalf);
    side_sum <= (PowerWidth + RatioWidth + 1)'(side_low)
        + ((PowerWidth + RatioWidth + 1)'(side_high) << PowerHalf);
    bend_high <= signed'({1'b0, twice_peak_high}) - signed'({2'b00, minus_high})
        - signed'({2'b00, plus_high}) + (PowerHalf + 2)'(bend_carry);
    rise_high <= signed'({2'b00, plus_high}) - signed'({2'b00, minus_high})
        + (PowerHalf + 2)'(rise_carry);
    fall_high <= signed'({2'b00, minus_high}) - signed'({2'b00, plus_high})
        + (PowerHalf + 2)'(fall_carry);
  end

  assign side_scaled = side_sum;
  assign bend        = {bend_high, bend_low};
  assign slope       = {rise_high, rise_low};

  // ---------------------------------------------------------------------------
  // Stages 3 and 4
  // ---------------------------------------------------------------------------
  // numerator of the fraction, 64 |Delta| + K, low half then high half
  logic [PowerWidth+1:0] slope_magnitude;
  logic [  NumWidth-1:0] shifted;
  logic [NumberHalf-1:0] numerator_low;
  logic                  numerator_carry;
  logic [  NumWidth-1:0] numerator_sum;

  assign slope_magnitude = rise_high[PowerHalf+1] ? {fall_high, fall_low} : {rise_high, rise_low};
  assign shifted = NumWidth'(slope_magnitude) << 6;

  always_ff @(posedge clk) begin
    denominator <= DenWidth'(denominator_low) + (DenWidth'(denominator_high) << EnergyHalf);
    {numerator_carry, numerator_low} <= {1'b0, shifted[NumberHalf-1:0]} + {1'b0, NumberHalf'(bend)};
    numerator_sum <= {
      shifted[NumWidth-1:NumberHalf] + NumberHalf'(bend >> NumberHalf)
          + NumberHalf'(numerator_carry),
      numerator_low
    };
  end

  assign numerator = numerator_sum;

endmodule
