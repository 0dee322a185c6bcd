// =============================================================================
// tdpd_tb_cover.sv : functional cover points at the ports
// =============================================================================

module tdpd_tb_cover
  import tdpd_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    s_axis_tx_tvalid,
    input logic                    m_axis_env_tvalid,
    input logic [EnvBeatWidth-1:0] m_axis_env_tdata,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [ApbAddrWidth-1:0] paddr,
    input logic [            31:0] pwdata,
    input logic [             3:0] pstrb,
    input logic [            31:0] prdata,
    input logic                    pready,
    input logic                    pslverr,
    input logic                    irq
);

  // ---------------------------------------------------------------------------
  // Register addresses
  // ---------------------------------------------------------------------------
  localparam logic [19:0] AddrCommand      = 20'h0000C;
  localparam logic [19:0] AddrStatus       = 20'h00010;
  localparam logic [19:0] AddrIrqStatus0   = 20'h00020;
  localparam logic [19:0] AddrIrqStatus3   = 20'h0002C;
  localparam logic [19:0] AddrBankStatus   = 20'h38004;
  localparam logic [19:0] AddrAlignStatus  = 20'h60008;
  localparam logic [19:0] AddrSupStatus    = 20'h70000;
  localparam logic [19:0] AddrSupAccepted  = 20'h7000C;
  localparam logic [19:0] AddrSupCommits   = 20'h70010;
  localparam logic [19:0] AddrSupRollbacks = 20'h70014;
  localparam logic [19:0] AddrSupFreezes   = 20'h70018;
  localparam logic [19:0] AddrSupTimeouts  = 20'h7001C;
  localparam logic [19:0] AddrCapControl   = 20'hC0000;
  localparam logic [19:0] AddrCapStatus    = 20'hC0004;

  // shadow configuration words, (offset - 0x100) / 4
  localparam int ShadowWords    = 57;
  localparam int IdxOrder       = 0;
  localparam int IdxMemory      = 1;
  localparam int IdxLag         = 2;
  localparam int IdxLead        = 3;
  localparam int IdxCross       = 4;
  localparam int IdxAEnable     = 8;
  localparam int IdxAThreshold  = 9;
  localparam int IdxAGenerators = 10;
  localparam int IdxBEnable     = 11;
  localparam int IdxBThreshold  = 12;
  localparam int IdxBGenerators = 13;
  localparam int IdxClipLevel   = 15;
  localparam int IdxMode        = 40;
  localparam int IdxCarriers    = 52;

  // shadow envelope words, (offset - 0x400) / 4
  localparam int EnvWords       = 16;
  localparam int EnvIdxEnable   = 0;
  localparam int EnvIdxConst    = 1;
  localparam int EnvIdxBank     = 2;
  localparam int EnvIdxDelay    = 3;
  localparam int EnvIdxFloor    = 4;
  localparam int EnvIdxCeiling  = 5;
  localparam int EnvIdxFir      = 8;
  localparam int EnvShadowBase  = 'h400;
  localparam int EnvActiveBase  = 'h600;
  localparam int EnvTableWords  = 'h200;
  localparam int EnvFirUnity    = 'h10000;
  localparam int EnvFirMask     = (1 << EnvFirWidth) - 1;
  localparam int EnvCodeMax     = 'hFFFF;

  // a transmit beat this recent counts as traffic in the pipeline
  localparam int TrafficSpan = 128;

  // Supply codes are judged against the active settings only this long after
  // an apply was seen, because the apply edge comes before software sees it
  // and the envelope path takes 20 edges to carry the new settings out.
  localparam int EnvSettleSpan = 64;

  // ---------------------------------------------------------------------------
  // Cover groups
  // ---------------------------------------------------------------------------
  // Configuration that an apply put on air, sampled when software sees it done
  covergroup apply_group with function sample (
      int order, int memory, int lag, int lead, int cross_order, int stages, int generators_a,
      int generators_b, int carriers, int transition, int change
  );
    act_order: coverpoint order {
      bins p1  = {1};
      bins p2  = {2};
      bins p3  = {3};
      bins p4  = {4};
      bins p5  = {5};
      bins p6  = {6};
      bins p7  = {7};
      bins p8  = {8};
      bins p9  = {9};
      bins p10 = {10};
      bins p11 = {11};
      bins p12 = {12};
      bins p13 = {13};
    }
    act_memory: coverpoint memory {bins m[] = {[0 : 7]};}
    act_lag: coverpoint lag {bins lag[] = {[0 : 4]};}
    act_lead: coverpoint lead {bins lead[] = {[0 : 4]};}
    act_cross_order: coverpoint cross_order {
      bins k1 = {1};
      bins k2 = {2};
      bins k3 = {3};
      bins k4 = {4};
      bins k5 = {5};
      bins k6 = {6};
      bins k7 = {7};
    }
    cfr_stages: coverpoint stages {bins enabled[] = {[0 : 2]};}
    cfr_a_generators: coverpoint generators_a {
      bins g1 = {1};
      bins g2 = {2};
      bins g3 = {3};
      bins g4 = {4};
      bins g5 = {5};
      bins g6 = {6};
      bins g7 = {7};
      bins g8 = {8};
    }
    cfr_b_generators: coverpoint generators_b {
      bins g1 = {1};
      bins g2 = {2};
      bins g3 = {3};
      bins g4 = {4};
      bins g5 = {5};
      bins g6 = {6};
      bins g7 = {7};
      bins g8 = {8};
    }
    stat_carriers: coverpoint carriers {
      bins c1 = {1};
      bins c2 = {2};
      bins c3 = {3};
      bins c4 = {4};
    }
    mode_transition: coverpoint transition {
      bins frozen_to_characterize = {1};
      bins frozen_to_learn        = {2};
      bins characterize_to_frozen = {3};
      bins characterize_to_learn  = {5};
      bins learn_to_frozen        = {6};
      bins learn_to_characterize  = {7};
    }
    apply_kind: coverpoint change {
      bins structure_while_learning = {1};
      bins structure_while_stopped  = {2};
      bins cfr_under_traffic        = {3};
      bins no_change                = {4};
    }
  endgroup

  // Adaptation started by a start or cold start command, with the applied mode
  covergroup start_group with function sample (int mode, int cold);
    start_mode: coverpoint mode {
      bins frozen       = {0};
      bins characterize = {1};
      bins learn        = {2};
    }
    start_kind: coverpoint cold {
      bins start_command = {0};
      bins cold_start    = {1};
    }
  endgroup

  // Supervisor and bank events, as registers and interrupt status show them
  typedef enum int {
    EventCommit,
    EventAccepted,
    EventBaseline,
    EventRolledBack,
    EventFrozen,
    EventRetry,
    EventLearningStopped,
    EventTrip,
    EventTimeout,
    EventSaturated,
    EventStartRefused,
    EventSwapRefused
  } event_e;

  covergroup event_group with function sample (int code);
    supervisor_event: coverpoint code {
      bins commit           = {EventCommit};
      bins accepted         = {EventAccepted};
      bins baseline         = {EventBaseline};
      bins rolled_back      = {EventRolledBack};
      bins frozen           = {EventFrozen};
      bins retry            = {EventRetry};
      bins learning_stopped = {EventLearningStopped};
      bins trip             = {EventTrip};
      bins timeout          = {EventTimeout};
      bins saturated        = {EventSaturated};
      bins start_refused    = {EventStartRefused};
      bins swap_refused     = {EventSwapRefused};
    }
  endgroup

  covergroup freeze_group with function sample (int reason);
    freeze_reason: coverpoint reason {
      bins overrange = {FREEZE_OVERRANGE};
      bins low_power = {FREEZE_LOW_POWER};
      bins align     = {FREEZE_ALIGN};
      bins abort     = {FREEZE_ABORT};
      bins trip      = {FREEZE_TRIP};
      bins rollbacks = {FREEZE_ROLLBACKS};
    }
  endgroup

  covergroup align_group with function sample (int reason);
    align_result: coverpoint reason {
      bins ok         = {ALIGN_OK};
      bins quality    = {ALIGN_QUALITY};
      bins uniqueness = {ALIGN_UNIQUE};
      bins curvature  = {ALIGN_CURVATURE};
      bins lag_edge   = {ALIGN_EDGE};
      bins stopped    = {ALIGN_STOPPED};
    }
  endgroup

  covergroup capture_group with function sample (int reason);
    capture_result: coverpoint reason {
      bins ok       = {CAP_OK};
      bins gap      = {CAP_GAP};
      bins obs_miss = {CAP_OBS_MISS};
      bins timeout  = {CAP_TIMEOUT};
      bins stopped  = {CAP_STOPPED};
    }
  endgroup

  // Active bank changes by command or commit
  covergroup bank_group with function sample (int kind);
    bank_change: coverpoint kind {
      bins swap_under_traffic   = {1};
      bins swap_without_traffic = {2};
      bins swap_while_running   = {3};
      bins commit_under_traffic = {4};
    }
  endgroup

  typedef enum int {
    ResponseReadOk,
    ResponseWriteOk,
    ResponseUnaligned,
    ResponseNoWindow,
    ResponseNoWord,
    ResponseReadOnly,
    ResponseRange,
    ResponseUnit,
    ResponseOther
  } response_e;

  covergroup response_group with function sample (int kind, int window);
    response: coverpoint kind {
      bins read_ok         = {ResponseReadOk};
      bins write_ok        = {ResponseWriteOk};
      bins unaligned       = {ResponseUnaligned};
      bins unmapped_window = {ResponseNoWindow};
      bins unmapped_word   = {ResponseNoWord};
      bins read_only       = {ResponseReadOnly};
      bins out_of_range    = {ResponseRange};
      bins unit_refusal    = {ResponseUnit};
    }
    error_window: coverpoint window {
      bins act          = {WIN_ACT};
      bins cfr          = {WIN_CFR};
      bins coef         = {WIN_COEF};
      bins pachar       = {WIN_PACHAR};
      bins learn        = {WIN_LEARN};
      bins align        = {WIN_ALIGN};
      bins sup          = {WIN_SUP};
      bins stat         = {WIN_STAT};
      bins buffer_u     = {WIN_CAP_U};
      bins buffer_y     = {WIN_CAP_Y};
      bins buffer_obs   = {WIN_CAP_OBS};
      bins cap          = {WIN_CAP};
      bins env          = {WIN_ENV};
    }
  endgroup

  typedef enum int {
    ResetTraffic,
    ResetTransfer,
    ResetRunning,
    ResetApplyPending,
    ResetCaptureArmed,
    ResetQuiet
  } reset_e;

  covergroup reset_group with function sample (int context_code, int length, int first_access);
    reset_context: coverpoint context_code {
      bins traffic       = {ResetTraffic};
      bins apb_transfer  = {ResetTransfer};
      bins running       = {ResetRunning};
      bins apply_pending = {ResetApplyPending};
      bins capture_armed = {ResetCaptureArmed};
      bins quiet         = {ResetQuiet};
    }
    reset_length: coverpoint length {
      bins one  = {1};
      bins few  = {[2 : 4]};
      bins many = {[5 : $]};
    }
    after_reset: coverpoint first_access {
      bins read  = {1};
      bins write = {2};
      bins beat  = {3};
    }
  endgroup

  covergroup irq_group with function sample (int window, int edge_kind);
    event_window: coverpoint window {
      bins regs   = {WIN_REGS};
      bins act    = {WIN_ACT};
      bins cfr    = {WIN_CFR};
      bins coef   = {WIN_COEF};
      bins pachar = {WIN_PACHAR};
      bins learn  = {WIN_LEARN};
      bins align  = {WIN_ALIGN};
      bins sup    = {WIN_SUP};
      bins stat   = {WIN_STAT};
      bins cap    = {WIN_CAP};
    }
    irq_edge: coverpoint edge_kind {
      bins rise = {1};
      bins fall = {2};
    }
  endgroup

  // Envelope settings that an apply put on air
  typedef enum int {
    EnvChangeNone,
    EnvChangeTraffic,
    EnvChangeQuiet
  } env_change_e;

  covergroup env_apply_group with function sample (
      int enable, int bank, int delay, int fraction, int fir_reset, int change
  );
    env_enable: coverpoint enable {
      bins off = {0};
      bins on  = {1};
    }
    env_bank: coverpoint bank {
      bins bank0 = {0};
      bins bank1 = {1};
    }
    env_delay: coverpoint delay {
      bins lead_max = {-1024};
      bins zero     = {0};
      bins lag_max  = {3072};
    }
    env_fraction: coverpoint fraction {
      bins f0  = {0};
      bins f1  = {1};
      bins f63 = {63};
    }
    env_fir: coverpoint fir_reset {
      bins reset = {1};
      bins other = {0};
    }
    env_apply_kind: coverpoint change {
      bins under_traffic   = {EnvChangeTraffic};
      bins without_traffic = {EnvChangeQuiet};
    }
  endgroup

  // Supply codes at the port under settled settings
  typedef enum int {
    EnvCodeConstant,
    EnvCodeFloor,
    EnvCodeCeiling
  } env_code_e;

  covergroup env_code_group with function sample (int kind);
    env_code: coverpoint kind {
      bins constant      = {EnvCodeConstant};
      bins floor_clamp   = {EnvCodeFloor};
      bins ceiling_clamp = {EnvCodeCeiling};
    }
  endgroup

  covergroup env_table_group with function sample (int refused);
    env_table_write: coverpoint refused {
      bins accepted = {0};
      bins refused  = {1};
    }
  endgroup

  apply_group     apply_cover = new();
  start_group     start_cover = new();
  event_group     event_cover = new();
  freeze_group    freeze_cover = new();
  align_group     align_cover = new();
  capture_group   capture_cover = new();
  bank_group      bank_cover = new();
  response_group  response_cover = new();
  reset_group     reset_cover = new();
  irq_group       irq_cover = new();
  env_apply_group env_apply_cover = new();
  env_code_group  env_code_cover = new();
  env_table_group env_table_cover = new();

  // ---------------------------------------------------------------------------
  // Register model
  // ---------------------------------------------------------------------------
  int          shadow         [ShadowWords];
  int          snapshot       [ShadowWords];
  int          active         [ShadowWords];
  int          env_shadow     [EnvWords];
  int          env_snapshot   [EnvWords];
  int          env_active     [EnvWords];
  int          env_applied;
  bit          apply_pending;
  bit          done_bit_clear;
  bit          running;
  bit          capture_armed;
  int          last_commits;
  int          last_accepted;
  int          last_rollbacks;
  int          last_freezes;
  int          last_timeouts;
  int          last_traffic;
  int          cycle;
  int          reset_start;
  bit          released;
  bit          rst_prev;
  logic        irq_prev;

  function automatic int reset_value(input int index);
    case (index)
      IdxOrder, IdxCross:                          return 1;
      IdxAGenerators, IdxBGenerators:              return 8;
      IdxAThreshold, IdxBThreshold, IdxClipLevel:  return 'h7FFF;
      default:                                     return 0;
    endcase
  endfunction

  function automatic int env_reset_value(input int index);
    case (index)
      EnvIdxConst, EnvIdxCeiling: return EnvCodeMax;
      EnvIdxFir:                  return EnvFirUnity;
      default:                    return 0;
    endcase
  endfunction

  function automatic void reset_model();
    foreach (shadow[i]) begin
      shadow[i] = reset_value(i);
      snapshot[i] = reset_value(i);
      active[i] = reset_value(i);
    end
    foreach (env_shadow[i]) begin
      env_shadow[i] = env_reset_value(i);
      env_snapshot[i] = env_reset_value(i);
      env_active[i] = env_reset_value(i);
    end
    env_applied    = cycle;
    apply_pending  = 1'b0;
    done_bit_clear = 1'b1;
    running        = 1'b0;
    capture_armed  = 1'b0;
    last_commits   = 0;
    last_accepted  = 0;
    last_rollbacks = 0;
    last_freezes   = 0;
    last_timeouts  = 0;
  endfunction

  initial begin
    cycle        = 0;
    reset_model();
    last_traffic = -TrafficSpan - 1;
    reset_start  = 0;
    released     = 1'b0;
    rst_prev     = 1'b0;
    irq_prev     = 1'b0;
  end

  function automatic bit traffic();
    return cycle - last_traffic <= TrafficSpan;
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strobe);
    logic [31:0] mask;
    for (int i = 0; i < 4; i++) mask[8*i+:8] = {8{strobe[i]}};
    return (old & ~mask) | (data & mask);
  endfunction

  // ---------------------------------------------------------------------------
  // Apply
  // ---------------------------------------------------------------------------
  function automatic void apply_seen();
    int  stages;
    int  change;
    bit  structure;
    bit  cfr_changed;
    structure = 1'b0;
    for (int i = IdxOrder; i <= IdxCross; i++) if (snapshot[i] != active[i]) structure = 1'b1;
    cfr_changed = 1'b0;
    for (int i = IdxAEnable; i <= IdxClipLevel; i++) if (snapshot[i] != active[i]) cfr_changed = 1'b1;

    if (structure && running && active[IdxMode] == 2 && traffic()) change = 1;
    else if (structure && !running) change = 2;
    else if (!structure && cfr_changed && traffic()) change = 3;
    else if (!structure && !cfr_changed) change = 4;
    else change = 0;

    stages = int'(snapshot[IdxAEnable] != 0) + int'(snapshot[IdxBEnable] != 0);
    apply_cover.sample(snapshot[IdxOrder], snapshot[IdxMemory], snapshot[IdxLag],
                       snapshot[IdxLead], snapshot[IdxCross], stages,
                       snapshot[IdxAEnable] != 0 ? snapshot[IdxAGenerators] : 0,
                       snapshot[IdxBEnable] != 0 ? snapshot[IdxBGenerators] : 0,
                       snapshot[IdxCarriers], 3 * active[IdxMode] + snapshot[IdxMode], change);
    active         = snapshot;
    apply_pending  = 1'b0;
    done_bit_clear = 1'b0;
    env_apply_seen();
  endfunction

  // ---------------------------------------------------------------------------
  // Envelope settings
  // ---------------------------------------------------------------------------
  function automatic int env_code(input int word);
    return word & EnvCodeMax;
  endfunction

  function automatic int env_delay(input int word);
    return int'(signed'(word[EnvDelayWidth-1:0]));
  endfunction

  function automatic bit env_fir_at_reset(input int words[EnvWords]);
    for (int t = 0; t < EnvFirCoefs; t++)
      if ((words[EnvIdxFir+t] & EnvFirMask) != (t == 0 ? EnvFirUnity : 0)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void env_apply_seen();
    env_change_e change;
    int          delay;
    change = EnvChangeNone;
    foreach (env_snapshot[i])
      if (env_snapshot[i] != env_active[i]) change = traffic() ? EnvChangeTraffic : EnvChangeQuiet;
    delay = env_delay(env_snapshot[EnvIdxDelay]);
    env_apply_cover.sample(env_snapshot[EnvIdxEnable] & 1, env_snapshot[EnvIdxBank] & 1, delay,
                           delay & 63, int'(env_fir_at_reset(env_snapshot)), change);
    env_active  = env_snapshot;
    env_applied = cycle;
  endfunction

  // A code equal to an active bound counts as clamped there, since the port
  // cannot tell a clamped code from a computed one of the same value.
  function automatic void env_beat_seen(input logic [EnvBeatWidth-1:0] data);
    int floor_code;
    int ceiling_code;
    int const_code;
    int code;
    if (apply_pending || cycle - env_applied < EnvSettleSpan) return;
    floor_code   = env_code(env_active[EnvIdxFloor]);
    ceiling_code = env_code(env_active[EnvIdxCeiling]);
    const_code   = env_code(env_active[EnvIdxConst]);
    for (int l = 0; l < Lanes; l++) begin
      code = int'(data[EnvCodeWidth*l+:EnvCodeWidth]);
      if ((env_active[EnvIdxEnable] & 1) == 0) begin
        if (const_code != EnvCodeMax && code == const_code) env_code_cover.sample(EnvCodeConstant);
      end else begin
        if (floor_code > 0 && floor_code < ceiling_code && code == floor_code)
          env_code_cover.sample(EnvCodeFloor);
        if (ceiling_code < EnvCodeMax && code == ceiling_code) env_code_cover.sample(EnvCodeCeiling);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Transfers
  // ---------------------------------------------------------------------------
  function automatic bit global_read_only(input int offset);
    if (offset inside {'h000, 'h004, 'h008, 'h010, 'h040}) return 1'b1;
    if (offset >= EnvActiveBase && offset < EnvActiveBase + 4 * EnvWords) return 1'b1;
    return offset >= 'h300 && offset <= 'h3E0;
  endfunction

  function automatic bit global_mapped(input int offset);
    if (offset inside {'h000, 'h004, 'h008, 'h00C, 'h010, 'h040}) return 1'b1;
    if (offset >= 'h020 && offset <= 'h03C) return 1'b1;
    if (offset >= 'h100 && offset <= 'h1E0) return config_listed(offset - 'h100);
    if (offset >= 'h300 && offset <= 'h3E0) return config_listed(offset - 'h300);
    if (offset >= EnvShadowBase && offset < EnvShadowBase + 4 * EnvWords)
      return env_listed(offset - EnvShadowBase);
    if (offset >= EnvActiveBase && offset < EnvActiveBase + 4 * EnvWords)
      return env_listed(offset - EnvActiveBase);
    return 1'b0;
  endfunction

  // words of the envelope configuration table
  function automatic bit env_listed(input int offset);
    int index = offset / 4;
    return index <= EnvIdxCeiling || index >= EnvIdxFir;
  endfunction

  function automatic bit shadow_word(input int offset);
    if (offset >= 'h100 && offset <= 'h1E0) return 1'b1;
    return offset >= EnvShadowBase && offset < EnvShadowBase + 4 * EnvWords;
  endfunction

  // words of the configuration table
  function automatic bit config_listed(input int offset);
    int index = offset / 4;
    if (index <= 6 || (index >= 8 && index <= 22)) return 1'b1;
    if ((index >= 24 && index <= 30) || index == 32 || index == 33) return 1'b1;
    if (index >= 40 && index <= 45) return 1'b1;
    return index >= 48 && index <= 56;
  endfunction

  function automatic void classify(input logic [19:0] addr, input bit write, input bit error);
    int window = int'(addr[19:16]);
    int offset = int'(addr[15:0]);
    response_e kind;
    if (!error) kind = write ? ResponseWriteOk : ResponseReadOk;
    else if (addr[1:0] != 2'b00) kind = ResponseUnaligned;
    else if (window > int'(WIN_ENV)) kind = ResponseNoWindow;
    else if (window != 0) kind = ResponseUnit;
    else if (!global_mapped(offset)) kind = ResponseNoWord;
    else if (write && global_read_only(offset)) kind = ResponseReadOnly;
    else if (write && shadow_word(offset)) kind = ResponseRange;
    else kind = ResponseOther;
    response_cover.sample(kind, kind == ResponseUnit ? window : -1);
    if (write && window == int'(WIN_ENV) && addr[1:0] == 2'b00 && offset < EnvTableWords)
      env_table_cover.sample(int'(error));
  endfunction

  function automatic void write_seen(input logic [19:0] addr, input logic [31:0] data,
                                     input logic [3:0] strobe);
    int index;
    if (addr >= 20'h00100 && addr <= 20'h001E0) begin
      index = (int'(addr) - 'h100) / 4;
      shadow[index] = int'(merge(32'(shadow[index]), data, strobe));
      return;
    end
    if (addr >= 20'(EnvShadowBase) && addr < 20'(EnvShadowBase + 4 * EnvWords)) begin
      index = (int'(addr) - EnvShadowBase) / 4;
      env_shadow[index] = int'(merge(32'(env_shadow[index]), data, strobe));
      return;
    end
    if (addr == AddrCommand && strobe[0]) begin
      // a start while running is refused, so only one from the stopped state counts
      if ((data[0] || data[2]) && !running) begin
        start_cover.sample(active[IdxMode], int'(data[2]));
        running = 1'b1;
      end
      if (data[1]) running = 1'b0;
      if (data[3]) bank_cover.sample(running ? 3 : traffic() ? 1 : 2);
      if (data[5]) begin
        snapshot      = shadow;
        env_snapshot  = env_shadow;
        apply_pending = 1'b1;
      end
      return;
    end
    if (addr == AddrIrqStatus0 && strobe[0] && data[0]) done_bit_clear = 1'b1;
    if (addr == AddrCapControl && strobe[0] && data[0] && !data[1]) capture_armed = 1'b1;
  endfunction

  // A counter that moved since its last read marks its event. Returns the
  // value to keep as the last read.
  function automatic int counter_seen(input int value, input int last, input event_e code);
    if (value != last) begin
      event_cover.sample(code);
      if (code == EventCommit && traffic()) bank_cover.sample(4);
    end
    return value;
  endfunction

  function automatic void read_seen(input logic [19:0] addr, input logic [31:0] data);
    int state;
    case (addr)
      AddrStatus: begin
        if (apply_pending && !data[0]) apply_seen();
        if (data[11] && !data[10]) event_cover.sample(EventCommit);
      end
      AddrBankStatus: if (data[3] && !data[2]) event_cover.sample(EventCommit);
      AddrSupStatus: begin
        state   = int'(data[20:16]);
        running = data[8];
        if (data[0]) event_cover.sample(EventStartRefused);
        if (data[1]) event_cover.sample(EventSwapRefused);
        if (data[2]) event_cover.sample(EventSaturated);
        if (data[11]) event_cover.sample(EventTrip);
        if (!data[13]) event_cover.sample(EventBaseline);
        if (data[10] && data[8] && state >= 2 && state <= 7) event_cover.sample(EventRetry);
        if (data[30:28] != 0) event_cover.sample(EventTimeout);
        if (data[26:24] != 0) freeze_cover.sample(int'(data[26:24]));
        if (data[26:24] == FREEZE_ROLLBACKS) event_cover.sample(EventLearningStopped);
      end
      AddrSupAccepted:  last_accepted = counter_seen(int'(data), last_accepted, EventAccepted);
      AddrSupCommits: last_commits = counter_seen(int'(data), last_commits, EventCommit);
      AddrSupRollbacks:  last_rollbacks = counter_seen(int'(data), last_rollbacks, EventRolledBack);
      AddrSupFreezes: last_freezes = counter_seen(int'(data), last_freezes, EventFrozen);
      AddrSupTimeouts: last_timeouts = counter_seen(int'(data), last_timeouts, EventTimeout);
      AddrAlignStatus: if (data[1]) align_cover.sample(data[2] ? int'(data[6:4]) : int'(ALIGN_OK));
      AddrCapStatus: begin
        if (data[2]) capture_cover.sample(int'(data[6:4]));
        if (!data[0]) capture_armed = 1'b0;
      end
      default: ;
    endcase

    // interrupt status, one byte per window
    if (addr >= AddrIrqStatus0 && addr <= AddrIrqStatus3) begin
      for (int i = 0; i < 4; i++)
        if (data[8*i+:8] != 0) irq_cover.sample(4 * int'(addr[3:2]) + i, 0);
      if (addr == AddrIrqStatus0 && apply_pending && done_bit_clear && data[0]) apply_seen();
      if (addr == AddrIrqStatus0) begin
        if (data[26]) event_cover.sample(EventRolledBack);
        if (data[27]) event_cover.sample(EventAccepted);
      end
      if (addr == AddrIrqStatus0 + 4) begin
        if (data[25]) event_cover.sample(EventFrozen);
        if (data[26]) event_cover.sample(EventRolledBack);
        if (data[27]) event_cover.sample(EventAccepted);
        if (data[28]) event_cover.sample(EventLearningStopped);
        if (data[29]) event_cover.sample(EventTrip);
        if (data[30]) event_cover.sample(EventTimeout);
        if (data[31]) event_cover.sample(EventSaturated);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    int first_access;

    if (rst_n === 1'b1 && s_axis_tx_tvalid === 1'b1) last_traffic = cycle;

    // reset entry and its context
    if (rst_n !== 1'b1 && rst_prev && released) begin
      reset_start = cycle;
      if (traffic()) reset_cover.sample(ResetTraffic, 0, 0);
      if (psel === 1'b1) reset_cover.sample(ResetTransfer, 0, 0);
      if (running) reset_cover.sample(ResetRunning, 0, 0);
      if (apply_pending) reset_cover.sample(ResetApplyPending, 0, 0);
      if (capture_armed) reset_cover.sample(ResetCaptureArmed, 0, 0);
      if (!traffic() && psel !== 1'b1 && !running && !apply_pending && !capture_armed)
        reset_cover.sample(ResetQuiet, 0, 0);
    end
    if (rst_n !== 1'b1) reset_model();

    // first edge after a reset other than the initial one
    if (rst_n === 1'b1 && !rst_prev) begin
      if (released) begin
        first_access = 0;
        if (psel === 1'b1 && penable !== 1'b1) first_access = pwrite === 1'b1 ? 2 : 1;
        reset_cover.sample(-1, cycle - reset_start, first_access);
        if (s_axis_tx_tvalid === 1'b1) reset_cover.sample(-1, 0, 3);
      end
      released = 1'b1;
    end

    // completed transfers
    if (rst_n === 1'b1 && psel === 1'b1 && penable === 1'b1 && pready === 1'b1) begin
      classify(paddr, pwrite === 1'b1, pslverr === 1'b1);
      if (pslverr !== 1'b1) begin
        if (pwrite === 1'b1) write_seen(paddr, pwdata, pstrb);
        else read_seen(paddr, prdata);
      end
    end

    // supply codes
    if (rst_n === 1'b1 && m_axis_env_tvalid === 1'b1) env_beat_seen(m_axis_env_tdata);

    // interrupt line
    if (rst_n === 1'b1 && irq === 1'b1 && irq_prev !== 1'b1) irq_cover.sample(-1, 1);
    if (rst_n === 1'b1 && irq !== 1'b1 && irq_prev === 1'b1) irq_cover.sample(-1, 2);
    irq_prev = irq;

    rst_prev = rst_n === 1'b1;
    cycle++;
  end

endmodule
