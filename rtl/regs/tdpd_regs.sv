// =============================================================================
// tdpd_regs.sv : APB4 register file
// =============================================================================

module tdpd_regs
  import tdpd_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic psel,
    input  logic penable,
    input  logic pwrite,
    input  logic [ApbAddrWidth-1:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [3:0] pstrb,
    input  logic [2:0] pprot,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,
    output logic irq,
    tdpd_cfg_if.regs cfg,
    tdpd_ctl_if.regs ctl,
    tdpd_win_if.host win_act,
    tdpd_win_if.host win_cfr,
    tdpd_win_if.host win_coef,
    tdpd_win_if.host win_pachar,
    tdpd_win_if.host win_learn,
    tdpd_win_if.host win_align,
    tdpd_win_if.host win_sup,
    tdpd_win_if.host win_stat,
    tdpd_win_if.host win_cap,
    tdpd_win_if.host win_cap_u,
    tdpd_win_if.host win_cap_y,
    tdpd_win_if.host win_cap_obs
);

  // placeholder until the unit is written
  assign prdata  = '0;
  assign pready  = 1'b0;
  assign pslverr = 1'b0;
  assign irq     = 1'b0;

endmodule
