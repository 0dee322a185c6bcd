// =============================================================================
// tdpd_sup_pkg.sv : supervisor states and wait codes
// =============================================================================

package tdpd_sup_pkg;

  // ---------------------------------------------------------------------------
  // Wait bounds in cycles
  // ---------------------------------------------------------------------------
  localparam int unsigned TimerWidth = 33;
  localparam int unsigned CaptureTail = 32768;
  localparam int unsigned CaptureOpen = 1 << 24;
  localparam int unsigned AlignBound = 1 << 17;
  localparam int unsigned BankBound = 1024;
  localparam int unsigned HaltBound = 256;

  typedef logic [TimerWidth-1:0] timer_t;

  // ---------------------------------------------------------------------------
  // States and reasons
  // ---------------------------------------------------------------------------
  typedef enum logic [4:0] {
    ST_STOPPED     = 5'd0,
    ST_IDLE        = 5'd1,
    ST_ARM         = 5'd2,
    ST_CAPTURE     = 5'd3,
    ST_ALIGN_START = 5'd4,
    ST_ALIGN       = 5'd5,
    ST_EVALUATE    = 5'd6,
    ST_VERDICT     = 5'd7,
    ST_CHAR_START  = 5'd8,
    ST_CHAR        = 5'd9,
    ST_COPY        = 5'd10,
    ST_COPY_WAIT   = 5'd11,
    ST_LEARN_START = 5'd12,
    ST_LEARN       = 5'd13,
    ST_PA_EVALUATE = 5'd14,
    ST_COMMIT      = 5'd15,
    ST_ROLLBACK    = 5'd16,
    ST_BANK_WAIT   = 5'd17,
    ST_HALT        = 5'd18,
    ST_HALT_WAIT   = 5'd19
  } state_e;

  typedef enum logic [2:0] {
    TIMEOUT_NONE    = 3'd0,
    TIMEOUT_CAPTURE = 3'd1,
    TIMEOUT_ALIGN   = 3'd2,
    TIMEOUT_PACHAR  = 3'd3,
    TIMEOUT_LEARN   = 3'd4,
    TIMEOUT_BANK    = 3'd5
  } timeout_e;

  // where a bank sequence or a halt ends
  typedef enum logic {
    FINISH_IDLE    = 1'b0,
    FINISH_STOPPED = 1'b1
  } finish_e;

endpackage
