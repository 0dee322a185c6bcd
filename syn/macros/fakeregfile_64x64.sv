// =============================================================================
// fakeregfile_64x64.sv : simulation model of the 64 x 64 fakeregfile
// =============================================================================

// The macro has one read and one write port. A read of the word written at
// the same edge is undefined, so the model drives unknowns there.
module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 5:0] raddr_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  logic [63:0] mem[64];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && raddr_in == waddr_in) rdata_out <= 'x;
      else rdata_out <= mem[raddr_in];
    end
  end

endmodule
