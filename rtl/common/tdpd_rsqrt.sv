// =============================================================================
// tdpd_rsqrt.sv : reciprocal square root by table and interpolation
// =============================================================================

module tdpd_rsqrt #(
    parameter  int unsigned MagWidth   = 32,
    localparam int unsigned ShiftWidth = $clog2(MagWidth / 2),
    localparam int unsigned RootWidth  = 18
) (
    input  logic                  clk,
    input  logic [  MagWidth-1:0] mag,
    output logic [ShiftWidth-1:0] shift,
    output logic [ RootWidth-1:0] root
);

  localparam int unsigned Pairs = MagWidth / 2;
  localparam int unsigned IndexBits = 9;
  localparam int unsigned FracBits = 8;
  localparam int unsigned SlopeWidth = 9;

  logic [ShiftWidth-1:0] lead;
  logic [IndexBits-1:0] index;
  logic [RootWidth-1:0] value;
  logic [SlopeWidth-1:0] slope;
  logic [RootWidth-1:0] value_q;
  logic [SlopeWidth-1:0] slope_q;
  logic [FracBits-1:0] fraction_q;

  logic [SlopeWidth+FracBits-1:0] step;

  // The bits below the interpolation fraction do not affect the root, and the
  // fraction bits of the interpolated root are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MagWidth-1:0] normalized;
  logic [RootWidth+FracBits-1:0] root_scaled;
  /* verilator lint_on UNUSEDSIGNAL */

  // normalize by pairs of leading zeros
  always_comb begin
    lead = '0;
    for (int p = 0; p < Pairs; p++) begin
      if (mag[2*p+:2] != 2'b00) begin
        lead = ShiftWidth'(Pairs - 1 - p);
      end
    end
  end

  assign normalized = mag << (2 * lead);
  assign index      = normalized[MagWidth-1-:IndexBits];

  tdpd_rsqrt_table u_table (
      .index(index),
      .value(value),
      .slope(slope)
  );

  // Shift leaves a cycle ahead of the root, so a caller can scale its operand
  // by 2^shift while the interpolation completes.
  always_ff @(posedge clk) begin
    shift      <= lead;
    value_q    <= value;
    slope_q    <= slope;
    fraction_q <= normalized[MagWidth-IndexBits-1-:FracBits];
  end

  // interpolate toward the next entry
  assign step        = slope_q * fraction_q;
  assign root_scaled = {value_q, FracBits'(0)} - (RootWidth + FracBits)'(step);

  always_ff @(posedge clk) begin
    root <= root_scaled[RootWidth+FracBits-1-:RootWidth];
  end

endmodule
