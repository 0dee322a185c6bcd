// =============================================================================
// tdpd_tb_apb_chk.sv : APB4 protocol checks seen from the master
// =============================================================================

module tdpd_tb_apb_chk
  import tdpd_pkg::*;
  import tdpd_tb_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [ApbAddrWidth-1:0] paddr,
    input logic [            31:0] pwdata,
    input logic [             3:0] pstrb,
    input logic [            31:0] prdata,
    input logic                    pready,
    input logic                    pslverr
);

  // ---------------------------------------------------------------------------
  // Phase tracking
  // ---------------------------------------------------------------------------
  bit                             armed = 1'b0;
  bit                             in_transfer = 1'b0;
  logic                           held_write = 1'b0;
  logic        [ApbAddrWidth-1:0] held_addr = '0;
  logic        [            31:0] held_wdata = '0;
  logic        [             3:0] held_strb = '0;
  int unsigned                    transfers = 0;

  always @(posedge clk) begin
    bit access;
    bit done;
    access = psel === 1'b1 && penable === 1'b1;
    done   = access && pready === 1'b1 && rst_n === 1'b1;

    if (armed) begin

      // slave side
      if (pready === 1'b1 && !access)
        fail($sformatf("pready high outside an access phase (psel %b penable %b)", psel, penable));
      if (pslverr === 1'b1 && !done && rst_n === 1'b1)
        fail("pslverr high outside the completing access cycle");
      if (rst_n === 1'b1 && access && $isunknown(pready)) fail($sformatf("pready is %b", pready));
      if (done && $isunknown(pslverr)) fail($sformatf("pslverr is %b", pslverr));
      if (done && !pwrite && $isunknown(prdata)) fail($sformatf("prdata is %08h", prdata));

      // master side
      if ($isunknown(psel) || $isunknown(penable)) fail("psel or penable unknown");
      if (penable === 1'b1 && psel !== 1'b1) fail("penable without psel");
      if (penable === 1'b1 && psel === 1'b1 && !in_transfer && rst_n === 1'b1)
        fail("access phase without a setup phase");
      if (psel === 1'b1 && penable !== 1'b1 && in_transfer && rst_n === 1'b1)
        fail("setup phase while an access phase waits for pready");
      if (in_transfer && psel === 1'b1 && rst_n === 1'b1 &&
          (pwrite !== held_write || paddr !== held_addr || pstrb !== held_strb ||
           (pwrite === 1'b1 && pwdata !== held_wdata)))
        fail("address, control or write data changed inside a transfer");
    end

    // A setup phase opens a transfer and the completing access closes it.
    if (rst_n !== 1'b1 || psel !== 1'b1) begin
      in_transfer <= 1'b0;
    end else if (!access) begin
      in_transfer <= 1'b1;
      held_write  <= pwrite;
      held_addr   <= paddr;
      held_wdata  <= pwdata;
      held_strb   <= pstrb;
    end else if (done) begin
      in_transfer <= 1'b0;
      transfers++;
    end
    armed <= 1'b1;
  end

endmodule
