// =============================================================================
// tdpd_pow.sv : |x|^k power rows by table interpolation
// =============================================================================

module tdpd_pow
  import tdpd_pkg::*;
  import tdpd_pow_table::*;
#(
    parameter int unsigned Orders         = PowOrders,
    parameter int unsigned Width          = PowWidth,
    parameter bit          RegisterOutput = 1'b1
) (
    input  logic                          clk,
    input  logic                          enable,
    input  sample_t                       sample,
    output logic    [Orders:1][Width-1:0] pow
);

  localparam int unsigned SquareWidth = 2 * SampleWidth - 1;
  localparam int unsigned NormWidth = MagSqWidth - 2;
  localparam int unsigned PairCount = NormWidth / 2;
  localparam int unsigned ExpWidth = $clog2(PairCount);
  localparam int unsigned IndexWidth = PowIndexBits;
  localparam int unsigned FracWidth = PowFractionBits;
  localparam int unsigned LeadWidth = IndexWidth + FracWidth;
  localparam int unsigned OrderBits = 4;
  localparam int unsigned SlopeProdWidth = PowSlopeWidth + FracWidth;
  localparam int unsigned ShiftWidth = $clog2(PowValueWidth + 1);
  localparam int unsigned PowFrac = Width - 1;
  localparam int unsigned ShiftBase = PowScaleBits - PowFrac - 1;
  localparam int unsigned ShiftMax = PowValueWidth;
  localparam int unsigned ScaledWidth = PowValueWidth - ShiftBase;

  localparam logic [Width-1:0] PowOne = Width'(1) << (Width - 1);

  if (Orders < 1 || Orders > PowTableOrders) begin : g_orders_check
    $error("tdpd_pow: Orders must lie in 1 to PowTableOrders");
  end

  // rounding needs at least one table bit below the row
  if (Width < 2 || Width > PowScaleBits) begin : g_width_check
    $error("tdpd_pow: Width must lie in 2 to PowScaleBits");
  end

  // ---------------------------------------------------------------------------
  // Stage 1 : squares
  // ---------------------------------------------------------------------------
  logic [SquareWidth-1:0] square_i;
  logic [SquareWidth-1:0] square_q;

  always_ff @(posedge clk) begin
    if (enable) begin
      square_i <= square(sample.i);
      square_q <= square(sample.q);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2 : squared magnitude
  // ---------------------------------------------------------------------------
  logic [MagSqWidth-1:0] magsq;

  always_ff @(posedge clk) begin
    if (enable) begin
      magsq <= MagSqWidth'(square_i) + MagSqWidth'(square_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3 : normalization by leading zero pairs
  // ---------------------------------------------------------------------------
  logic [ ExpWidth-1:0] exponent_next;
  logic [LeadWidth-1:0] lead_next;
  logic                 zero_next;
  logic                 full_next;

  always_comb begin
    exponent_next = ExpWidth'(PairCount - 1);
    for (int unsigned pair = 0; pair < PairCount; pair++) begin
      if (magsq[2*pair+:2] != 2'b00) begin
        exponent_next = ExpWidth'(PairCount - 1 - pair);
      end
    end
    lead_next = LeadWidth'((magsq[NormWidth-1:0] << (2 * exponent_next)) >> (NormWidth - LeadWidth));
    zero_next = (magsq == '0);
    full_next = (magsq[MagSqWidth-1:NormWidth] != 2'b00);
  end

  logic [  ExpWidth-1:0] exponent_s3;
  logic [IndexWidth-1:0] index_s3;
  logic [ FracWidth-1:0] frac_s3;
  logic                  zero_s3;
  logic                  full_s3;

  always_ff @(posedge clk) begin
    if (enable) begin
      exponent_s3 <= exponent_next;
      index_s3    <= lead_next[LeadWidth-1-:IndexWidth];
      frac_s3     <= lead_next[FracWidth-1:0];
      zero_s3     <= zero_next;
      full_s3     <= full_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 4 to 8 : one row per order
  // ---------------------------------------------------------------------------
  // Flags are shared by every order. Stage 4 reads the table, stage 5 forms
  // the slope product, stage 6 interpolates, stage 7 shifts by h - 1 and
  // stage 8 rounds, so the rows leave eight enabled cycles after the sample.
  logic [FracWidth-1:0] frac_s4;
  logic [          3:0] zero_pipe;
  logic [          3:0] full_pipe;

  always_ff @(posedge clk) begin
    if (enable) begin
      frac_s4   <= frac_s3;
      zero_pipe <= {zero_pipe[2:0], zero_s3};
      full_pipe <= {full_pipe[2:0], full_s3};
    end
  end

  for (genvar order = 1; order <= Orders; order++) begin : g_order
    logic       [ PowValueWidth-1:0] value_s4;
    logic       [ PowSlopeWidth-1:0] slope_s4;
    logic       [    ShiftWidth-1:0] shift_s4;
    logic       [ PowValueWidth-1:0] value_s5;
    logic       [SlopeProdWidth-1:0] product_s5;
    logic       [    ShiftWidth-1:0] shift_s5;
    logic       [ PowValueWidth-1:0] interp_s6;
    logic       [    ShiftWidth-1:0] shift_s6;
    logic       [   ScaledWidth-1:0] scaled_s7;
    logic       [         Width-1:0] pow_s8;
    pow_entry_t                      entry;
    logic       [ PowValueWidth-1:0] interp_next;

    assign entry = pow_entry({OrderBits'(order), index_s3});

    always_ff @(posedge clk) begin
      if (enable) begin
        value_s4   <= entry.value;
        slope_s4   <= entry.slope;
        shift_s4   <= row_shift(exponent_s3, order);
        value_s5   <= value_s4;
        product_s5 <= SlopeProdWidth'(slope_s4) * SlopeProdWidth'(frac_s4);
        shift_s5   <= shift_s4;
        interp_s6  <= interp_next;
        shift_s6   <= shift_s5;
        scaled_s7  <= ScaledWidth'(interp_s6 >> shift_s6);
      end
    end

    // Without RegisterOutput the rows leave the rounding logic unregistered,
    // for a user that registers them once per reader.
    if (RegisterOutput) begin : g_register
      always_ff @(posedge clk) begin
        if (enable) begin
          pow_s8 <= round_row(scaled_s7, zero_pipe[3], full_pipe[3]);
        end
      end
    end else begin : g_direct
      assign pow_s8 = round_row(scaled_s7, zero_pipe[3], full_pipe[3]);
    end

    // the interpolated value stays below the next table entry, so no carry
    assign interp_next = value_s5 + PowValueWidth'(product_s5 >> FracWidth);

    assign pow[order]  = pow_s8;
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [SquareWidth-1:0] square(input logic signed [SampleWidth-1:0] value);
    // (-2^15)^2 = 2^30 wraps negative as a signed result, so read it unsigned
    logic [SquareWidth-1:0] product;
    product = SquareWidth'(value) * SquareWidth'(value);
    return product;
  endfunction

  // h - 1 = e k + F - Width, clipped where every interpolated value shifts out
  function automatic logic [ShiftWidth-1:0] row_shift(input logic [ExpWidth-1:0] exponent,
                                                      input int unsigned order);
    int unsigned shift;
    shift = int'(exponent) * order + ShiftBase;
    if (shift > ShiftMax) begin
      shift = ShiftMax;
    end
    return ShiftWidth'(shift);
  endfunction

  function automatic logic [Width-1:0] round_row(input logic [ScaledWidth-1:0] scaled,
                                                 input logic zero, input logic full);
    logic [ScaledWidth:0] sum;
    logic [   Width-1:0] row;
    sum = {1'b0, scaled} + 1'b1;
    row = Width'(sum >> 1);
    if (zero) begin
      row = '0;
    end else if (full) begin
      row = PowOne;
    end
    return row;
  endfunction

endmodule
