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
  // Peak search
  // ---------------------------------------------------------------------------
  localparam int unsigned PositionWidth = $clog2(Phases);
  localparam int unsigned PeakCountWidth = $clog2(Phases / 2 + 1);
  localparam int unsigned ThresholdWidth = SampleWidth;

  typedef struct packed {
    logic                      valid;
    logic [PeakCountWidth-1:0] found;
    logic [PositionWidth-1:0]  position;
    logic [ThresholdWidth-1:0] threshold;
    mag_t                      mag;
    interp_t sample;
  } peak_t;

  // ---------------------------------------------------------------------------
  // Cancellation weight and pulse generators
  // ---------------------------------------------------------------------------
  localparam int unsigned Generators = 8;
  localparam int unsigned GeneratorWidth = 4;
  localparam int unsigned FractionWidth = 18;
  localparam int unsigned FractionBits = 17;
  localparam int unsigned TapWidth = SampleWidth;
  localparam int unsigned PulseTaps = 256;
  localparam int unsigned TapIndexWidth = $clog2(PulseTaps);
  localparam int unsigned PulseWords = PulseTaps / Lanes;
  localparam int unsigned PhaseWords = PulseWords / 2;
  localparam int unsigned PulseAddrWidth = $clog2(PulseWords);
  localparam int unsigned WordIndexWidth = $clog2(PhaseWords);
  localparam int unsigned OffsetWidth = $clog2(Lanes + 1);
  localparam int unsigned PulseWordWidth = 2 * TapWidth * Lanes;
  localparam int unsigned WeightedWidth = InterpWidth + TapWidth;
  localparam int unsigned TapSplit = TapWidth / 2;
  localparam int unsigned PartialWidth = InterpWidth + TapSplit + 1;
  localparam int unsigned CancelWidth = WeightedWidth + 1 + $clog2(Generators);

  typedef struct packed {
    logic signed [TapWidth-1:0] q;
    logic signed [TapWidth-1:0] i;
  } tap_t;

  typedef tap_t [Lanes-1:0] tap_group_t;

  // one real product of weight and tap, as partial products over the high
  // (signed) and low (unsigned) halves of the tap
  typedef struct packed {
    logic signed [PartialWidth-1:0] high;
    logic signed [PartialWidth-1:0] low;
  } partial_t;

  // real products of weight and tap, I times I, Q times Q, I times Q, Q times I
  typedef struct packed {
    partial_t ii;
    partial_t qq;
    partial_t iq;
    partial_t qi;
  } weighted_t;

  typedef weighted_t [Lanes-1:0] weighted_group_t;

  typedef struct packed {
    logic signed [CancelWidth-1:0] q;
    logic signed [CancelWidth-1:0] i;
  } cancel_t;

  typedef cancel_t [Lanes-1:0] cancel_group_t;

  // the generator sum leaves in four parts, added with the main path
  localparam int unsigned CancelParts = 4;

  typedef cancel_group_t [CancelParts-1:0] cancel_parts_t;

  // one pulse to start: tap phase, first lane and weight
  typedef struct packed {
    logic                   phase;
    logic [OffsetWidth-1:0] offset;
    interp_t                alpha;
  } pulse_t;

  // pulse-table access from the window
  typedef struct packed {
    logic                     req;
    logic                     write;
    logic [TapIndexWidth-1:0] tap;
    logic [31:0]              wdata;
    logic [3:0]               wstrb;
  } table_req_t;

  typedef struct packed {
    logic        ack;
    logic        err;
    logic [31:0] rdata;
  } table_rsp_t;

  // ---------------------------------------------------------------------------
  // Window map (byte offsets)
  // ---------------------------------------------------------------------------
  localparam logic [WinAddrWidth-1:0] AddrClipCount = 16'h0000;
  localparam logic [WinAddrWidth-1:0] AddrOverCountA = 16'h0004;
  localparam logic [WinAddrWidth-1:0] AddrOverCountB = 16'h0008;
  localparam logic [WinAddrWidth-1:0] AddrPeakCountA = 16'h000C;
  localparam logic [WinAddrWidth-1:0] AddrCancelCountA = 16'h0010;
  localparam logic [WinAddrWidth-1:0] AddrDropCountA = 16'h0014;
  localparam logic [WinAddrWidth-1:0] AddrPeakCountB = 16'h0018;
  localparam logic [WinAddrWidth-1:0] AddrCancelCountB = 16'h001C;
  localparam logic [WinAddrWidth-1:0] AddrDropCountB = 16'h0020;
  localparam logic [WinAddrWidth-1:0] AddrPulseA = 16'h1000;
  localparam logic [WinAddrWidth-1:0] AddrPulseB = 16'h2000;
  localparam int unsigned PulseRangeLsb = 10;

  localparam int unsigned EventClip = 0;
  localparam int unsigned EventOverA = 1;
  localparam int unsigned EventOverB = 2;
  localparam int unsigned EventDropA = 3;
  localparam int unsigned EventDropB = 4;

endpackage
