// =============================================================================
// tdpd_coef_tb_pkg.sv : coefficient bank testbench map and operations
// =============================================================================

package tdpd_coef_tb_pkg;

  // window offsets and the unknown NMSE
  localparam logic [15:0] NmseUnknown = 16'h7FFF;
  localparam logic [15:0] AddrControl = 16'h8000;
  localparam logic [15:0] AddrStatus  = 16'h8004;
  localparam logic [15:0] AddrFlags   = 16'h8008;

  typedef enum int {
    OP_NONE,
    OP_ROLLBACK,
    OP_COMMIT,
    OP_SWAP,
    OP_COPY,
    OP_CONFIRM,
    OP_BASELINE
  } op_e;

  // flag bits of BANK_FLAGS
  localparam int unsigned FlagActive    = 0;
  localparam int unsigned FlagProtected = 1;
  localparam int unsigned FlagRunning   = 2;
  localparam int unsigned FlagWriteback = 3;

endpackage
