// =============================================================================
// tdpd_cfr_pkg.sv : crest factor reduction types and constants
// =============================================================================

package tdpd_cfr_pkg;
  import tdpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Interpolated samples
  // ---------------------------------------------------------------------------
  localparam int unsigned Phases = 2 * Lanes;
  localparam int unsigned InterpWidth = SampleWidth + 1;
  localparam int unsigned MagWidth = 2 * InterpWidth;

  typedef struct packed {
    logic signed [InterpWidth-1:0] q;
    logic signed [InterpWidth-1:0] i;
  } interp_t;

  typedef interp_t [Phases-1:0] interp_group_t;
  typedef logic [MagWidth-1:0] mag_t;
  typedef mag_t [Phases-1:0] mag_group_t;

  // ---------------------------------------------------------------------------
  // Half-band interpolator, odd phase
  // ---------------------------------------------------------------------------
  localparam int unsigned HalfbandTaps = 4;
  localparam int unsigned HalfbandCoefWidth = 16;
  localparam int unsigned HalfbandFrac = 15;

  typedef logic signed [HalfbandCoefWidth-1:0] halfband_coef_t;

  localparam halfband_coef_t HalfbandCoef[HalfbandTaps] = '{
      16'sd19989,
      -16'sd4676,
      16'sd1294,
      -16'sd223
  };

  // ---------------------------------------------------------------------------
  // Hard clip and counters
  // ---------------------------------------------------------------------------
  localparam int unsigned LevelWidth = SampleWidth - 1;
  localparam int unsigned CountWidth = 32;

  typedef struct packed {
    logic   valid;
    group_t data;
  } beat_t;

  // ---------------------------------------------------------------------------
  // Window map (byte offsets)
  // ---------------------------------------------------------------------------
  localparam logic [WinAddrWidth-1:0] AddrClipCount = 16'h0000;
  localparam logic [WinAddrWidth-1:0] AddrOverCountA = 16'h0004;
  localparam logic [WinAddrWidth-1:0] AddrOverCountB = 16'h0008;

  localparam int unsigned EventClip = 0;
  localparam int unsigned EventOverA = 1;
  localparam int unsigned EventOverB = 2;

endpackage
