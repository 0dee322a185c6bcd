// =============================================================================
// tdpd_fakeram_core.sv : simulation core of the ASAP7 fakeram macros
// =============================================================================

// The macro has one port and no write mask. rd_out changes only on a read, and
// is undefined after a write, so the model drives unknowns there.
module tdpd_fakeram_core #(
    parameter int unsigned Words     = 256,
    parameter int unsigned Width     = 32,
    parameter int unsigned AddrWidth = $clog2(Words)
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic [    Width-1:0] wd_in,
    output logic [    Width-1:0] rd_out
);

  logic [Width-1:0] mem[Words];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out       <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
