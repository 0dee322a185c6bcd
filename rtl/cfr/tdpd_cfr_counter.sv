// =============================================================================
// tdpd_cfr_counter.sv : saturating event counter with clear
// =============================================================================

module tdpd_cfr_counter
  import tdpd_cfr_pkg::*;
#(
    parameter int unsigned Inputs = 8
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [    Inputs-1:0] hits,
    input  logic                  clear,
    output logic [CountWidth-1:0] count,
    output logic                  grew
);

  localparam int unsigned IncrementWidth = $clog2(Inputs + 1);

  logic [IncrementWidth-1:0] increment;
  logic [CountWidth-1:0] base;
  logic [CountWidth:0] sum;

  always_comb begin
    increment = '0;
    for (int h = 0; h < Inputs; h++) increment += IncrementWidth'(hits[h]);
  end

  // a clear drops the old count and keeps the hits of its own cycle
  assign base = clear ? '0 : count;
  assign sum  = {1'b0, base} + (CountWidth + 1)'(increment);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      grew  <= 1'b0;
    end else begin
      count <= sum[CountWidth] ? '1 : sum[CountWidth-1:0];
      grew  <= increment != '0;
    end
  end

endmodule
