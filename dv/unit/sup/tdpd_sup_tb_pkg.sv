// =============================================================================
// tdpd_sup_tb_pkg.sv : supervisor testbench register map and settings
// =============================================================================

package tdpd_sup_tb_pkg;

  // ---------------------------------------------------------------------------
  // Window offsets
  // ---------------------------------------------------------------------------
  localparam logic [15:0] AddrStatus      = 16'h0000;
  localparam logic [15:0] AddrPassTimeout = 16'h0004;
  localparam logic [15:0] AddrCycles      = 16'h0008;
  localparam logic [15:0] AddrAccepted    = 16'h000C;
  localparam logic [15:0] AddrCommits     = 16'h0010;
  localparam logic [15:0] AddrRollbacks   = 16'h0014;
  localparam logic [15:0] AddrFreezes     = 16'h0018;
  localparam logic [15:0] AddrTimeouts    = 16'h001C;
  localparam logic [15:0] AddrSystemNmse  = 16'h0020;
  localparam logic [15:0] AddrPaNmse      = 16'h0024;
  localparam logic [15:0] AddrBestNmse    = 16'h0028;
  localparam logic [15:0] AddrConsecutive = 16'h002C;
  localparam logic [15:0] AddrRechecks    = 16'h0030;

  // ---------------------------------------------------------------------------
  // Status fields
  // ---------------------------------------------------------------------------
  localparam int unsigned StRunning       = 8;
  localparam int unsigned StSafe          = 9;
  localparam int unsigned StFrozen        = 10;
  localparam int unsigned StTripped       = 11;
  localparam int unsigned StPaReady       = 12;
  localparam int unsigned StVerifyPending = 14;
  localparam int unsigned StRecheck       = 21;
  localparam int unsigned StFreezeReason  = 24;
  localparam int unsigned StTimeout       = 28;

  // unit codes of the TIMEOUT field
  localparam logic [2:0] TimeoutNone    = 3'd0;
  localparam logic [2:0] TimeoutCapture = 3'd1;
  localparam logic [2:0] TimeoutAlign   = 3'd2;
  localparam logic [2:0] TimeoutPachar  = 3'd3;
  localparam logic [2:0] TimeoutLearn   = 3'd4;
  localparam logic [2:0] TimeoutBank    = 3'd5;

  // ---------------------------------------------------------------------------
  // Sequencer state codes
  // ---------------------------------------------------------------------------
  localparam logic [4:0] StateStopped  = 5'd0;
  localparam logic [4:0] StateIdle     = 5'd1;
  localparam logic [4:0] StateArm      = 5'd2;
  localparam logic [4:0] StateCapture  = 5'd3;
  localparam logic [4:0] StateEvaluate = 5'd5;
  localparam logic [4:0] StateLearn    = 5'd13;
  localparam logic [4:0] StateRollback = 5'd16;
  localparam logic [4:0] StateBankWait = 5'd17;
  localparam logic [4:0] StateHalt     = 5'd18;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  localparam int unsigned EvFrozen   = 1;
  localparam int unsigned EvRollback = 2;
  localparam int unsigned EvAccepted = 3;
  localparam int unsigned EvStopped  = 4;
  localparam int unsigned EvTrip     = 5;
  localparam int unsigned EvTimeout  = 6;
  localparam int unsigned EvSaturate = 7;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam real         RefEnergy     = 1099511627776.0;  // 2^40
  localparam int unsigned RetryInterval = 600;
  localparam int unsigned DrainCycles   = 32;

  // commands of the pulse task
  typedef enum int {
    CMD_START,
    CMD_STOP,
    CMD_COLD_START,
    CMD_SWAP,
    CMD_CLEAR_TRIP
  } command_e;

endpackage
