// =============================================================================
// tdpd_pkg.sv : shared types, sizes, slot map and latency
// =============================================================================

package tdpd_pkg;

  // ---------------------------------------------------------------------------
  // Samples and streams
  // ---------------------------------------------------------------------------
  localparam int unsigned SampleWidth = 16;
  localparam int unsigned Lanes       = 4;
  localparam int unsigned BeatWidth   = 2 * SampleWidth * Lanes;

  typedef struct packed {
    logic signed [SampleWidth-1:0] q;
    logic signed [SampleWidth-1:0] i;
  } sample_t;

  typedef sample_t [Lanes-1:0] group_t;

  // ---------------------------------------------------------------------------
  // Coefficients and slot map
  // ---------------------------------------------------------------------------
  localparam int unsigned CoefWidth     = 18;
  localparam int unsigned CoefFrac      = 15;
  localparam int unsigned MaxOrder      = 13;
  localparam int unsigned MaxMemory     = 7;
  localparam int unsigned MaxCross      = 4;
  localparam int unsigned MaxCrossOrder = 7;
  localparam int unsigned MainSlots     = MaxOrder * (MaxMemory + 1);
  localparam int unsigned CrossGroups   = 2 * MaxCross;
  localparam int unsigned CrossSlots    = CrossGroups * MaxCrossOrder;
  localparam int unsigned Slots         = MainSlots + CrossSlots;
  localparam int unsigned SlotWidth     = $clog2(Slots);
  localparam int unsigned PaSlots       = MainSlots;
  localparam int unsigned PaSlotWidth   = $clog2(PaSlots);

  typedef struct packed {
    logic signed [CoefWidth-1:0] im;
    logic signed [CoefWidth-1:0] re;
  } coef_t;

  typedef coef_t [Slots-1:0]   coef_set_t;
  typedef coef_t [PaSlots-1:0] pa_set_t;

  localparam logic signed [CoefWidth-1:0] CoefOne = CoefWidth'(1 << CoefFrac);

  // per-order exponent s_k of the coefficient weight 2^(s_k - CoefFrac)
  function automatic int unsigned order_shift(input int unsigned k);
    return k / 2;
  endfunction

  function automatic int unsigned main_slot(input int unsigned k, input int unsigned q);
    return MaxOrder * q + k;
  endfunction

  // s = 0..3 lagging m = s + 1, s = 4..7 leading m = s - 3
  function automatic int unsigned cross_slot(input int unsigned s, input int unsigned k);
    return MainSlots + MaxCrossOrder * s + (k - 1);
  endfunction

  // slot enabled by the actuator structure; slot is a constant index
  function automatic logic act_slot_enabled(input int unsigned slot, input logic [3:0] order,
                                            input logic [2:0] memory, input logic [2:0] lag,
                                            input logic [2:0] lead, input logic [2:0] cross_order);
    int unsigned group;
    int unsigned k;
    int unsigned distance;
    int unsigned depth;
    if (slot < MainSlots) begin
      return (slot % MaxOrder < order) && (slot / MaxOrder <= memory);
    end
    group    = (slot - MainSlots) / MaxCrossOrder;
    k        = (slot - MainSlots) % MaxCrossOrder + 1;
    distance = (group < MaxCross) ? group + 1 : group - MaxCross + 1;
    depth    = (group < MaxCross) ? 32'(lag) : 32'(lead);
    return (distance <= depth) && (k <= cross_order) && (k < order);
  endfunction

  // PA model slot enabled by the model order and memory; slot is a constant index
  function automatic logic pa_slot_enabled(input int unsigned slot, input logic [3:0] order,
                                           input logic [2:0] memory);
    return (slot < PaSlots) && (slot % MaxOrder < order) && (slot / MaxOrder <= memory);
  endfunction

  // ---------------------------------------------------------------------------
  // Power table
  // ---------------------------------------------------------------------------
  localparam int unsigned PowOrders = MaxOrder - 1;
  localparam int unsigned PowWidth  = 18;
  localparam int unsigned MagSqWidth = 2 * SampleWidth;

  typedef logic [PowWidth-1:0] pow_t;
  typedef pow_t [PowOrders:1] pow_row_t;

  // ---------------------------------------------------------------------------
  // Latency budget in cycles
  // ---------------------------------------------------------------------------
  localparam int unsigned LatInput    = 1;
  localparam int unsigned LatCfrStage = 33;
  localparam int unsigned LatClip     = 5;
  localparam int unsigned LatAct      = 19;
  localparam int unsigned LatOutput   = 3;
  localparam int unsigned LatCfr      = LatInput + 2 * LatCfrStage + LatClip;
  localparam int unsigned LatTotal    = LatCfr + LatAct + LatOutput;

  // ---------------------------------------------------------------------------
  // Envelope path
  // ---------------------------------------------------------------------------
  localparam int unsigned EnvCodeWidth   = 16;
  localparam int unsigned EnvBeatWidth   = EnvCodeWidth * Lanes;
  localparam int unsigned EnvSegments    = 64;
  localparam int unsigned EnvFirCoefs    = 8;
  localparam int unsigned EnvFirWidth    = 18;
  localparam int unsigned EnvDelayWidth  = 13;
  localparam int          EnvDelayMin    = -1024;
  localparam int          EnvDelayMax    = 3072;
  localparam int unsigned EnvPathCycles  = 20;
  localparam int unsigned EnvLookahead   = 7;
  localparam int unsigned EnvFillCycles  = 48;
  localparam int unsigned EnvSettleEdges = 20;

  // ---------------------------------------------------------------------------
  // Capture
  // ---------------------------------------------------------------------------
  localparam int unsigned CapDepth      = 16384;
  localparam int unsigned CapWords      = CapDepth / Lanes;
  localparam int unsigned CapAddrWidth  = $clog2(CapDepth);
  localparam int unsigned CapWordWidth  = $clog2(CapWords);
  localparam int unsigned CapLeadIn     = 260;
  localparam int unsigned CapMaxLengthK = CapDepth / 1024;

  // decimated observation, R = 2^r
  localparam int unsigned DecimWidth     = 2;
  localparam int unsigned ObsEnergyWidth = 46;
  localparam int unsigned ObsFirstWidth  = 6;

  typedef enum logic [1:0] {
    BUF_U   = 2'd0,
    BUF_Y   = 2'd1,
    BUF_OBS = 2'd2
  } cap_buf_e;

  typedef enum logic [2:0] {
    CAP_OK       = 3'd0,
    CAP_GAP      = 3'd1,
    CAP_OBS_MISS = 3'd2,
    CAP_TIMEOUT  = 3'd3,
    CAP_STOPPED  = 3'd4
  } cap_reason_e;

  // ---------------------------------------------------------------------------
  // Alignment
  // ---------------------------------------------------------------------------
  localparam int unsigned AlignMaxLag      = 256;
  localparam int unsigned AlignLagLanes    = 32;
  localparam int unsigned FracBits         = 6;
  localparam int unsigned AlignLagWidth    = 10;
  localparam int unsigned AlignNeighbours  = 11;
  localparam int unsigned AlignCorrWidth   = 24;
  localparam int unsigned AlignPowerWidth  = 48;
  localparam int unsigned AlignEnergyWidth = 44;
  localparam int unsigned AlignSumWidth    = 48;
  localparam int unsigned AlignTaps        = 8;
  localparam int unsigned AlignTapWidth    = 18;
  localparam int unsigned AlignAngleWidth  = 20;

  typedef enum logic [2:0] {
    ALIGN_OK        = 3'd0,
    ALIGN_QUALITY   = 3'd1,
    ALIGN_UNIQUE    = 3'd2,
    ALIGN_CURVATURE = 3'd3,
    ALIGN_EDGE      = 3'd4,
    ALIGN_STOPPED   = 3'd5
  } align_reason_e;

  typedef enum logic [1:0] {
    PASS_EVALUATE = 2'd0,
    PASS_CHAR     = 2'd1,
    PASS_LEARN    = 2'd2
  } pass_e;

  // ---------------------------------------------------------------------------
  // Adaptation modes and supervisor reasons
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    MODE_FROZEN = 2'd0,
    MODE_CHAR   = 2'd1,
    MODE_LEARN  = 2'd2
  } adapt_mode_e;

  typedef enum logic [2:0] {
    FREEZE_NONE      = 3'd0,
    FREEZE_OVERRANGE = 3'd1,
    FREEZE_LOW_POWER = 3'd2,
    FREEZE_ALIGN     = 3'd3,
    FREEZE_ABORT     = 3'd4,
    FREEZE_TRIP      = 3'd5,
    FREEZE_ROLLBACKS = 3'd6,
    FREEZE_SATURATE  = 3'd7
  } freeze_e;

  // ---------------------------------------------------------------------------
  // Configuration applied at the safe point
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [3:0]  order;
    logic [2:0]  memory;
    logic [2:0]  lag;
    logic [2:0]  lead;
    logic [2:0]  cross_order;
    logic [16:0] gain_floor;
    logic [15:0] gain_step;
  } act_cfg_t;

  typedef struct packed {
    logic        enable;
    logic [15:0] threshold;
    logic [3:0]  generators;
  } cfr_stage_cfg_t;

  typedef struct packed {
    cfr_stage_cfg_t [1:0] stage;
    logic                 clip_enable;
    logic [15:0]          clip_level;
  } cfr_cfg_t;

  typedef struct packed {
    logic [4:0]  length_k;
    logic [3:0]  power_window_log2;
    logic [31:0] power_low;
    logic [31:0] power_high;
    logic [13:0] loop_delay;
    logic [15:0] overrange;
    logic [31:0] timeout;
    logic [DecimWidth-1:0] obs_decimation;
  } cap_cfg_t;

  typedef struct packed {
    logic [12:0] window;
    logic [15:0] quality;
    logic [7:0]  unique_ratio;
    logic [15:0] min_curvature;
    coef_t       norm;
    logic [3:0]  delay_shift;
  } align_cfg_t;

  typedef struct packed {
    logic [3:0] pa_order;
    logic [2:0] pa_memory;
  } eng_cfg_t;

  typedef struct packed {
    adapt_mode_e mode;
    logic [15:0] pa_nmse_limit;
    logic [15:0] divergence_margin;
    logic [31:0] obs_power_floor;
    logic [31:0] retry_interval;
    logic [7:0]  rollback_limit;
    logic [15:0] recheck_margin;
    logic [15:0] accept_level;
  } sup_cfg_t;

  typedef struct packed {
    logic [3:0]       power_window_log2;
    logic [31:0]      trip_level;
    logic [1:0]       fft_tap;
    logic [1:0]       hist_tap;
    logic [2:0]       carriers;
    logic [3:0][15:0] carrier_bins;
  } stat_cfg_t;

  typedef struct packed {
    logic                                         enable;
    logic [EnvCodeWidth-1:0]                      const_code;
    logic                                         bank;
    logic signed [EnvDelayWidth-1:0]              delay;
    logic [EnvCodeWidth-1:0]                      floor_code;
    logic [EnvCodeWidth-1:0]                      ceiling_code;
    logic [EnvFirCoefs-1:0][EnvFirWidth-1:0]      fir;
  } env_cfg_t;

  typedef struct packed {
    act_cfg_t   act;
    cfr_cfg_t   cfr;
    cap_cfg_t   cap;
    align_cfg_t align;
    eng_cfg_t   eng;
    sup_cfg_t   sup;
    stat_cfg_t  stat;
    env_cfg_t   env;
  } cfg_t;

  // ---------------------------------------------------------------------------
  // APB address map (byte addresses, 20 bits)
  // ---------------------------------------------------------------------------
  localparam int unsigned ApbAddrWidth = 20;
  localparam int unsigned WinAddrWidth = 16;
  localparam int unsigned WinEvents    = 8;

  // coefficient bank window registers
  localparam logic [WinAddrWidth-1:0] BankControlAddr = 16'h8000;
  localparam logic [WinAddrWidth-1:0] BankStatusAddr  = 16'h8004;
  localparam logic [WinAddrWidth-1:0] BankFlagsAddr   = 16'h8008;

  typedef enum logic [3:0] {
    WIN_REGS    = 4'd0,
    WIN_ACT     = 4'd1,
    WIN_CFR     = 4'd2,
    WIN_COEF    = 4'd3,
    WIN_PACHAR  = 4'd4,
    WIN_LEARN   = 4'd5,
    WIN_ALIGN   = 4'd6,
    WIN_SUP     = 4'd7,
    WIN_STAT    = 4'd8,
    WIN_CAP_U   = 4'd9,
    WIN_CAP_Y   = 4'd10,
    WIN_CAP_OBS = 4'd11,
    WIN_CAP     = 4'd12,
    WIN_ENV     = 4'd13,
    WIN_NONE    = 4'd15
  } win_e;

  // each window is 64 KiB at base (index << 16); capture buffers take 16K words
  function automatic win_e window_of(input logic [ApbAddrWidth-1:WinAddrWidth] index);
    case (index)
      4'h0:    return WIN_REGS;
      4'h1:    return WIN_ACT;
      4'h2:    return WIN_CFR;
      4'h3:    return WIN_COEF;
      4'h4:    return WIN_PACHAR;
      4'h5:    return WIN_LEARN;
      4'h6:    return WIN_ALIGN;
      4'h7:    return WIN_SUP;
      4'h8:    return WIN_STAT;
      4'h9:    return WIN_CAP_U;
      4'hA:    return WIN_CAP_Y;
      4'hB:    return WIN_CAP_OBS;
      4'hC:    return WIN_CAP;
      4'hD:    return WIN_ENV;
      default: return WIN_NONE;
    endcase
  endfunction

endpackage
