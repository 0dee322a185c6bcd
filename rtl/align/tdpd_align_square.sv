// =============================================================================
// tdpd_align_square.sv : two-stage square of a signed word
// =============================================================================

module tdpd_align_square #(
    parameter  int unsigned Width = 24,
    localparam int unsigned Split = Width / 2
) (
    input  logic                      clk,
    input  logic signed [  Width-1:0] value,
    output logic        [2*Width-1:0] square
);

  // value squared as value_high 2^Split value + value_low value, value_low unsigned
  logic signed [Width+Split-1:0] part_high;
  logic signed [  Width+Split:0] part_low;

  always_ff @(posedge clk) begin
    part_high <= signed'(value[Width-1:Split]) * value;
    part_low  <= signed'({1'b0, value[Split-1:0]}) * value;
    square    <= (2 * Width)'((2 * Width)'(part_high) <<< Split) + (2 * Width)'(part_low);
  end

endmodule
