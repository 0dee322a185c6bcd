// =============================================================================
// tdpd_env_pkg.sv : envelope path widths, types and reset settings
// =============================================================================

package tdpd_env_pkg;
  import tdpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Magnitude and shaping
  // ---------------------------------------------------------------------------
  localparam int unsigned MagFrac = 18;
  localparam int unsigned MagWidth = MagFrac + 1;
  localparam int unsigned SegmentBits = $clog2(EnvSegments);
  localparam int unsigned SegmentFrac = MagFrac - SegmentBits;
  localparam int unsigned FractionWidth = SegmentFrac + 1;
  localparam int unsigned ShapeShift = 8;
  localparam int unsigned ShapeFrac = 4;
  localparam int unsigned ShapedWidth = EnvCodeWidth + ShapeFrac + 2;

  localparam logic [MagWidth-1:0] MagOne = MagWidth'(1) << MagFrac;

  typedef struct packed {
    logic signed [EnvCodeWidth-1:0] slope;
    logic [EnvCodeWidth-1:0]        value;
  } segment_t;

  typedef segment_t [EnvSegments-1:0] shape_bank_t;

  localparam int unsigned Banks = 2;

  // ---------------------------------------------------------------------------
  // Filter and delay
  // ---------------------------------------------------------------------------
  localparam int unsigned FirTaps = 2 * EnvFirCoefs - 1;
  localparam int unsigned FirReach = EnvFirCoefs - 1;
  localparam int unsigned FirShift = 14;
  localparam int unsigned FilteredWidth = 24;
  localparam int unsigned WeightWidth = 18;
  localparam int unsigned DelayTaps = 4;
  localparam int unsigned PhaseBits = 6;
  localparam int unsigned LeadSamples = 16;
  localparam int unsigned LagSamples = 48;
  localparam int unsigned StartWidth = $clog2(LeadSamples + LagSamples + 1);
  localparam int unsigned RoundShift = 22;
  localparam int unsigned RoundedWidth = 21;

  typedef logic signed [ShapedWidth-1:0] shaped_t;
  typedef logic signed [FilteredWidth-1:0] filtered_t;
  typedef logic signed [RoundedWidth-1:0] rounded_t;
  typedef logic signed [EnvFirWidth-1:0] fir_coef_t;
  typedef logic signed [WeightWidth-1:0] weight_t;
  typedef logic [EnvCodeWidth-1:0] code_t;

  // ---------------------------------------------------------------------------
  // Settings after reset
  // ---------------------------------------------------------------------------
  localparam fir_coef_t FirUnity = fir_coef_t'(1 << 16);

  localparam env_cfg_t EnvCfgReset = '{
      enable: 1'b0,
      const_code: '1,
      bank: 1'b0,
      delay: '0,
      floor_code: '0,
      ceiling_code: '1,
      fir: {{(EnvFirCoefs - 1) {EnvFirWidth'(0)}}, FirUnity}
  };

endpackage
