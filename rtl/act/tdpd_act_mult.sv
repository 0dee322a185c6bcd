// =============================================================================
// tdpd_act_mult.sv : signed by unsigned product in two halves
// =============================================================================

// Rows of value times basis are reduced to a carry-save pair, and the pair is
// added in two halves whose carries stay apart, so that no carry runs across
// the product. value basis = high 2^Split + low + Offset, where Offset is
// 2^(ValueWidth - 1) - 2^(Width - 1) and every row is non-negative: the sign
// row holds (2^BasisWidth - 1 - basis) 2^(ValueWidth - 1) for a negative value
// and (2^BasisWidth - 1) 2^(ValueWidth - 1) otherwise.
module tdpd_act_mult #(
    parameter  int unsigned ValueWidth = 18,
    parameter  int unsigned BasisWidth = 22,
    localparam int unsigned Width      = ValueWidth + BasisWidth,
    localparam int unsigned Split      = Width / 2
) (
    input  logic signed [ ValueWidth-1:0] value,
    input  logic        [ BasisWidth-1:0] basis,
    output logic        [        Split:0] low,
    output logic        [Width-Split-1:0] high
);

  logic [ValueWidth-1:0][Width-1:0] rows;
  logic [           1:0][Width-1:0] pair;
  logic [BasisWidth-1:0]            sign_row;

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < ValueWidth - 1; bit_index++) begin
      rows[bit_index] = value[bit_index] ? Width'(basis) << bit_index : '0;
    end
    sign_row           = ~(basis &{BasisWidth{value[ValueWidth-1]}});
    rows[ValueWidth-1] = Width'(sign_row) << (ValueWidth - 1);
  end

  tdpd_act_csa #(
      .Terms(ValueWidth),
      .Width(Width)
  ) u_csa (
      .term(rows),
      .pair(pair)
  );

  // The rows add up to less than 2^Width, so the high half never wraps.
  assign low  = (Split + 1)'(pair[0][Split-1:0]) + (Split + 1)'(pair[1][Split-1:0]);
  assign high = pair[0][Width-1:Split] + pair[1][Width-1:Split];

endmodule
