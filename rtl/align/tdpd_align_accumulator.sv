// =============================================================================
// tdpd_align_accumulator.sv : wide accumulator with a registered mid carry
// =============================================================================

module tdpd_align_accumulator #(
    parameter  int unsigned Width     = 48,
    parameter  int unsigned LowWidth  = Width / 2,
    localparam int unsigned HighWidth = Width - LowWidth
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic             enable,
    input  logic [Width-1:0] addend,
    output logic [Width-1:0] sum
);

  logic [ LowWidth-1:0] low;
  logic [HighWidth-1:0] high;
  logic                 carry;

  // The carry out of the low half reaches the high half one cycle later, so
  // the sum is exact one cycle after the last enable. The caller extends a
  // signed or unsigned addend to the full width.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      low   <= '0;
      high  <= '0;
      carry <= 1'b0;
    end else begin
      if (enable) begin
        {carry, low} <= {1'b0, low} + {1'b0, addend[LowWidth-1:0]};
      end else begin
        carry <= 1'b0;
      end
      high <= high + (enable ? addend[Width-1:LowWidth] : '0) + HighWidth'(carry);
    end
  end

  assign sum = {high, low};

endmodule
