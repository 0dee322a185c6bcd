// =============================================================================
// tdpd_tb_apb_if.sv : APB4 bus between testbench master and block
// =============================================================================

interface tdpd_tb_apb_if (
    input logic clk,
    input logic rst_n
);
  import tdpd_pkg::*;

  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [ApbAddrWidth-1:0] paddr;
  logic [            31:0] pwdata;
  logic [             3:0] pstrb;
  logic [             2:0] pprot;
  logic [            31:0] prdata;
  logic                    pready;
  logic                    pslverr;
endinterface
