// =============================================================================
// tdpd_regs_cfg.sv : shadow and active configuration, apply sequence
// =============================================================================

module tdpd_regs_cfg
  import tdpd_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [WinAddrWidth-1:0] offset,
    input  logic                    write,
    input  logic [            31:0] wdata,
    input  logic [             3:0] wstrb,
    output logic                    hit,
    output logic                    refuse,
    output logic [            31:0] rdata,
    input  logic                    apply_cmd,
    input  logic                    safe,
    input  logic                    drained,
    output cfg_t                    active,
    output logic                    apply,
    output logic                    structure_change,
    output logic                    drain_req,
    output logic                    apply_pending,
    output logic                    apply_done,
    output logic                    env_shadow_bank
);

  // ---------------------------------------------------------------------------
  // Register offsets
  // ---------------------------------------------------------------------------
  localparam logic [WinAddrWidth-1:0] ActiveOffset = 16'h0200;

  // both configuration groups lie below 0x800
  localparam int unsigned ConfigSpanBits = 11;

  typedef enum logic [WinAddrWidth-1:0] {
    REG_ACT_ORDER              = 16'h0100,
    REG_ACT_MEMORY             = 16'h0104,
    REG_ACT_LAG                = 16'h0108,
    REG_ACT_LEAD               = 16'h010C,
    REG_ACT_CROSS_ORDER        = 16'h0110,
    REG_ACT_GAIN_FLOOR         = 16'h0114,
    REG_ACT_GAIN_STEP          = 16'h0118,
    REG_CFR_A_ENABLE           = 16'h0120,
    REG_CFR_A_THRESHOLD        = 16'h0124,
    REG_CFR_A_GENERATORS       = 16'h0128,
    REG_CFR_B_ENABLE           = 16'h012C,
    REG_CFR_B_THRESHOLD        = 16'h0130,
    REG_CFR_B_GENERATORS       = 16'h0134,
    REG_CLIP_ENABLE            = 16'h0138,
    REG_CLIP_LEVEL             = 16'h013C,
    REG_CAP_LENGTH_K           = 16'h0140,
    REG_CAP_POWER_WINDOW_LOG2  = 16'h0144,
    REG_CAP_POWER_LOW          = 16'h0148,
    REG_CAP_POWER_HIGH         = 16'h014C,
    REG_CAP_LOOP_DELAY         = 16'h0150,
    REG_CAP_OVERRANGE          = 16'h0154,
    REG_CAP_TIMEOUT            = 16'h0158,
    REG_OBS_DECIMATION         = 16'h015C,
    REG_ALIGN_WINDOW           = 16'h0160,
    REG_ALIGN_QUALITY          = 16'h0164,
    REG_ALIGN_UNIQUE_RATIO     = 16'h0168,
    REG_ALIGN_MIN_CURVATURE    = 16'h016C,
    REG_ALIGN_NORM_RE          = 16'h0170,
    REG_ALIGN_NORM_IM          = 16'h0174,
    REG_ALIGN_DELAY_SHIFT      = 16'h0178,
    REG_ENG_PA_ORDER           = 16'h0180,
    REG_ENG_PA_MEMORY          = 16'h0184,
    REG_SUP_MODE               = 16'h01A0,
    REG_SUP_PA_NMSE_LIMIT      = 16'h01A4,
    REG_SUP_DIVERGENCE_MARGIN  = 16'h01A8,
    REG_SUP_OBS_POWER_FLOOR    = 16'h01AC,
    REG_SUP_RETRY_INTERVAL     = 16'h01B0,
    REG_SUP_ROLLBACK_LIMIT     = 16'h01B4,
    REG_SUP_RECHECK_MARGIN     = 16'h01B8,
    REG_SUP_ACCEPT_LEVEL       = 16'h01BC,
    REG_STAT_POWER_WINDOW_LOG2 = 16'h01C0,
    REG_STAT_TRIP_LEVEL        = 16'h01C4,
    REG_STAT_FFT_TAP           = 16'h01C8,
    REG_STAT_HIST_TAP          = 16'h01CC,
    REG_STAT_CARRIERS          = 16'h01D0,
    REG_STAT_CARRIER_BIN0      = 16'h01D4,
    REG_STAT_CARRIER_BIN1      = 16'h01D8,
    REG_STAT_CARRIER_BIN2      = 16'h01DC,
    REG_STAT_CARRIER_BIN3      = 16'h01E0,
    REG_ENV_ENABLE             = 16'h0400,
    REG_ENV_CONST_CODE         = 16'h0404,
    REG_ENV_BANK               = 16'h0408,
    REG_ENV_DELAY              = 16'h040C,
    REG_ENV_FLOOR              = 16'h0410,
    REG_ENV_CEILING            = 16'h0414,
    REG_ENV_FIR0               = 16'h0420,
    REG_ENV_FIR1               = 16'h0424,
    REG_ENV_FIR2               = 16'h0428,
    REG_ENV_FIR3               = 16'h042C,
    REG_ENV_FIR4               = 16'h0430,
    REG_ENV_FIR5               = 16'h0434,
    REG_ENV_FIR6               = 16'h0438,
    REG_ENV_FIR7               = 16'h043C
  } cfg_reg_e;

  // ---------------------------------------------------------------------------
  // Envelope field limits
  // ---------------------------------------------------------------------------
  localparam int unsigned EnvFirFrac = 16;
  localparam logic [EnvFirWidth-1:0] EnvFirUnity = EnvFirWidth'(1 << EnvFirFrac);
  localparam logic signed [EnvDelayWidth-1:0] EnvDelayLow = EnvDelayWidth'(EnvDelayMin);
  localparam logic signed [EnvDelayWidth-1:0] EnvDelayHigh = EnvDelayWidth'(EnvDelayMax);
  localparam int unsigned SettleWidth = $clog2(EnvSettleEdges);

  // OBS_DECIMATION holds log2 R of R = 1 to 8 in a 3-bit field
  localparam int unsigned MaxDecimationLog2 = (1 << DecimWidth) - 1;

  // the widest field with a range
  localparam int unsigned RangeWidth = EnvDelayWidth;

  // ---------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------
  // Coverage is off because the function is evaluated once at elaboration for
  // ResetCfg and has no run-time point.
  // verilator coverage_off
  function automatic cfg_t reset_cfg();
    cfg_t c;
    c                 = '0;
    c.act.order       = 4'd1;
    c.act.memory      = 3'd0;
    c.act.lag         = 3'd0;
    c.act.lead        = 3'd0;
    c.act.cross_order = 3'd1;
    c.act.gain_floor  = 17'h04000;
    c.act.gain_step   = 16'h0010;
    for (int s = 0; s < 2; s++) begin
      c.cfr.stage[s].enable     = 1'b0;
      c.cfr.stage[s].threshold  = 16'h7FFF;
      c.cfr.stage[s].generators = 4'd8;
    end
    c.cfr.clip_enable        = 1'b0;
    c.cfr.clip_level         = 16'h7FFF;
    c.cap.length_k           = 5'(CapMaxLengthK);
    c.cap.power_window_log2  = 4'd10;
    c.cap.power_low          = 32'h0000_0000;
    c.cap.power_high         = 32'hFFFF_FFFF;
    c.cap.loop_delay         = 14'd260;
    c.cap.overrange          = 16'h7FFF;
    c.cap.timeout            = 32'h0010_0000;
    c.cap.obs_decimation     = '0;
    c.align.window           = 13'd4096;
    c.align.quality          = 16'h2000;
    c.align.unique_ratio     = 8'h40;
    c.align.min_curvature    = 16'h0100;
    c.align.norm.re          = CoefOne;
    c.align.norm.im          = '0;
    c.align.delay_shift      = 4'd0;
    c.eng.pa_order           = 4'd5;
    c.eng.pa_memory          = 3'd2;
    c.sup.mode               = MODE_FROZEN;
    c.sup.pa_nmse_limit      = 16'hE700;
    c.sup.divergence_margin  = 16'h0100;
    c.sup.obs_power_floor    = 32'h0010_0000;
    c.sup.retry_interval     = 32'h0040_0000;
    c.sup.rollback_limit     = 8'd4;
    c.sup.recheck_margin     = 16'h0600;
    c.sup.accept_level       = 16'h8000;
    c.stat.power_window_log2 = 4'd10;
    c.stat.trip_level        = 32'hFFFF_FFFF;
    c.stat.fft_tap           = 2'd0;
    c.stat.hist_tap          = 2'd0;
    c.stat.carriers          = 3'd0;
    c.stat.carrier_bins      = '0;
    c.env.enable             = 1'b0;
    c.env.const_code         = 16'hFFFF;
    c.env.bank               = 1'b0;
    c.env.delay              = '0;
    c.env.floor_code         = 16'h0000;
    c.env.ceiling_code       = 16'hFFFF;
    c.env.fir                = '0;
    c.env.fir[0]             = EnvFirUnity;
    return c;
  endfunction
  // verilator coverage_on

  localparam cfg_t ResetCfg = reset_cfg();

  // ---------------------------------------------------------------------------
  // Field access
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic        mapped;
    logic [31:0] data;
  } field_read_t;

  function automatic field_read_t read_field(input cfg_t c, input logic [WinAddrWidth-1:0] o);
    field_read_t r;
    r.mapped = 1'b1;
    r.data   = '0;
    case (o)
      REG_ACT_ORDER:              r.data = 32'(c.act.order);
      REG_ACT_MEMORY:             r.data = 32'(c.act.memory);
      REG_ACT_LAG:                r.data = 32'(c.act.lag);
      REG_ACT_LEAD:               r.data = 32'(c.act.lead);
      REG_ACT_CROSS_ORDER:        r.data = 32'(c.act.cross_order);
      REG_ACT_GAIN_FLOOR:         r.data = 32'(c.act.gain_floor);
      REG_ACT_GAIN_STEP:          r.data = 32'(c.act.gain_step);
      REG_CFR_A_ENABLE:           r.data = 32'(c.cfr.stage[0].enable);
      REG_CFR_A_THRESHOLD:        r.data = 32'(c.cfr.stage[0].threshold);
      REG_CFR_A_GENERATORS:       r.data = 32'(c.cfr.stage[0].generators);
      REG_CFR_B_ENABLE:           r.data = 32'(c.cfr.stage[1].enable);
      REG_CFR_B_THRESHOLD:        r.data = 32'(c.cfr.stage[1].threshold);
      REG_CFR_B_GENERATORS:       r.data = 32'(c.cfr.stage[1].generators);
      REG_CLIP_ENABLE:            r.data = 32'(c.cfr.clip_enable);
      REG_CLIP_LEVEL:             r.data = 32'(c.cfr.clip_level);
      REG_CAP_LENGTH_K:           r.data = 32'(c.cap.length_k);
      REG_CAP_POWER_WINDOW_LOG2:  r.data = 32'(c.cap.power_window_log2);
      REG_CAP_POWER_LOW:          r.data = c.cap.power_low;
      REG_CAP_POWER_HIGH:         r.data = c.cap.power_high;
      REG_CAP_LOOP_DELAY:         r.data = 32'(c.cap.loop_delay);
      REG_CAP_OVERRANGE:          r.data = 32'(c.cap.overrange);
      REG_CAP_TIMEOUT:            r.data = c.cap.timeout;
      REG_OBS_DECIMATION:         r.data = 32'(c.cap.obs_decimation);
      REG_ALIGN_WINDOW:           r.data = 32'(c.align.window);
      REG_ALIGN_QUALITY:          r.data = 32'(c.align.quality);
      REG_ALIGN_UNIQUE_RATIO:     r.data = 32'(c.align.unique_ratio);
      REG_ALIGN_MIN_CURVATURE:    r.data = 32'(c.align.min_curvature);
      REG_ALIGN_NORM_RE:          r.data = 32'(c.align.norm.re);
      REG_ALIGN_NORM_IM:          r.data = 32'(c.align.norm.im);
      REG_ALIGN_DELAY_SHIFT:      r.data = 32'(c.align.delay_shift);
      REG_ENG_PA_ORDER:           r.data = 32'(c.eng.pa_order);
      REG_ENG_PA_MEMORY:          r.data = 32'(c.eng.pa_memory);
      REG_SUP_MODE:               r.data = 32'(c.sup.mode);
      REG_SUP_PA_NMSE_LIMIT:      r.data = 32'(signed'(c.sup.pa_nmse_limit));
      REG_SUP_DIVERGENCE_MARGIN:  r.data = 32'(c.sup.divergence_margin);
      REG_SUP_OBS_POWER_FLOOR:    r.data = c.sup.obs_power_floor;
      REG_SUP_RETRY_INTERVAL:     r.data = c.sup.retry_interval;
      REG_SUP_ROLLBACK_LIMIT:     r.data = 32'(c.sup.rollback_limit);
      REG_SUP_RECHECK_MARGIN:     r.data = 32'(c.sup.recheck_margin);
      REG_SUP_ACCEPT_LEVEL:       r.data = 32'(signed'(c.sup.accept_level));
      REG_STAT_POWER_WINDOW_LOG2: r.data = 32'(c.stat.power_window_log2);
      REG_STAT_TRIP_LEVEL:        r.data = c.stat.trip_level;
      REG_STAT_FFT_TAP:           r.data = 32'(c.stat.fft_tap);
      REG_STAT_HIST_TAP:          r.data = 32'(c.stat.hist_tap);
      REG_STAT_CARRIERS:          r.data = 32'(c.stat.carriers);
      REG_STAT_CARRIER_BIN0:      r.data = 32'(c.stat.carrier_bins[0]);
      REG_STAT_CARRIER_BIN1:      r.data = 32'(c.stat.carrier_bins[1]);
      REG_STAT_CARRIER_BIN2:      r.data = 32'(c.stat.carrier_bins[2]);
      REG_STAT_CARRIER_BIN3:      r.data = 32'(c.stat.carrier_bins[3]);
      REG_ENV_ENABLE:             r.data = 32'(c.env.enable);
      REG_ENV_CONST_CODE:         r.data = 32'(c.env.const_code);
      REG_ENV_BANK:               r.data = 32'(c.env.bank);
      REG_ENV_DELAY:              r.data = 32'(signed'(c.env.delay));
      REG_ENV_FLOOR:              r.data = 32'(c.env.floor_code);
      REG_ENV_CEILING:            r.data = 32'(c.env.ceiling_code);
      REG_ENV_FIR0:               r.data = 32'(signed'(c.env.fir[0]));
      REG_ENV_FIR1:               r.data = 32'(signed'(c.env.fir[1]));
      REG_ENV_FIR2:               r.data = 32'(signed'(c.env.fir[2]));
      REG_ENV_FIR3:               r.data = 32'(signed'(c.env.fir[3]));
      REG_ENV_FIR4:               r.data = 32'(signed'(c.env.fir[4]));
      REG_ENV_FIR5:               r.data = 32'(signed'(c.env.fir[5]));
      REG_ENV_FIR6:               r.data = 32'(signed'(c.env.fir[6]));
      REG_ENV_FIR7:               r.data = 32'(signed'(c.env.fir[7]));
      default:                    r.mapped = 1'b0;
    endcase
    return r;
  endfunction

  // Fields with a range refuse values outside it. Coverage is off because the
  // function is called from a continuous assignment, and the coverage tool
  // counts no point in such a function body. static_reg_config_rw checks the
  // refusals.
  // verilator coverage_off
  function automatic logic delay_ok(input logic signed [EnvDelayWidth-1:0] d);
    return d >= EnvDelayLow && d <= EnvDelayHigh;
  endfunction

  function automatic logic field_ok(input logic [WinAddrWidth-1:0] o,
                                    input logic [RangeWidth-1:0] w);
    case (o)
      REG_ACT_ORDER:        return w[3:0] >= 4'd1 && w[3:0] <= 4'(MaxOrder);
      REG_ACT_LAG:          return w[2:0] <= 3'(MaxCross);
      REG_ACT_LEAD:         return w[2:0] <= 3'(MaxCross);
      REG_ACT_CROSS_ORDER:  return w[2:0] >= 3'd1;
      REG_CFR_A_GENERATORS: return w[3:0] >= 4'd1 && w[3:0] <= 4'd8;
      REG_CFR_B_GENERATORS: return w[3:0] >= 4'd1 && w[3:0] <= 4'd8;
      REG_CAP_LENGTH_K:     return w[4:0] >= 5'd1 && w[4:0] <= 5'(CapMaxLengthK);
      REG_OBS_DECIMATION:   return w[2:0] <= 3'(MaxDecimationLog2);
      REG_ENG_PA_ORDER:     return w[3:0] >= 4'd1 && w[3:0] <= 4'(MaxOrder);
      REG_SUP_MODE:         return w[1:0] <= 2'(MODE_LEARN);
      REG_STAT_CARRIERS:    return w[2:0] <= 3'd4;
      REG_ENV_DELAY:        return delay_ok(w[EnvDelayWidth-1:0]);
      default:              return 1'b1;
    endcase
  endfunction
  // verilator coverage_on

  function automatic cfg_t write_field(input cfg_t c, input logic [WinAddrWidth-1:0] o,
                                       input logic [31:0] w);
    cfg_t n;
    n = c;
    case (o)
      REG_ACT_ORDER:              n.act.order = w[3:0];
      REG_ACT_MEMORY:             n.act.memory = w[2:0];
      REG_ACT_LAG:                n.act.lag = w[2:0];
      REG_ACT_LEAD:               n.act.lead = w[2:0];
      REG_ACT_CROSS_ORDER:        n.act.cross_order = w[2:0];
      REG_ACT_GAIN_FLOOR:         n.act.gain_floor = w[16:0];
      REG_ACT_GAIN_STEP:          n.act.gain_step = w[15:0];
      REG_CFR_A_ENABLE:           n.cfr.stage[0].enable = w[0];
      REG_CFR_A_THRESHOLD:        n.cfr.stage[0].threshold = w[15:0];
      REG_CFR_A_GENERATORS:       n.cfr.stage[0].generators = w[3:0];
      REG_CFR_B_ENABLE:           n.cfr.stage[1].enable = w[0];
      REG_CFR_B_THRESHOLD:        n.cfr.stage[1].threshold = w[15:0];
      REG_CFR_B_GENERATORS:       n.cfr.stage[1].generators = w[3:0];
      REG_CLIP_ENABLE:            n.cfr.clip_enable = w[0];
      REG_CLIP_LEVEL:             n.cfr.clip_level = w[15:0];
      REG_CAP_LENGTH_K:           n.cap.length_k = w[4:0];
      REG_CAP_POWER_WINDOW_LOG2:  n.cap.power_window_log2 = w[3:0];
      REG_CAP_POWER_LOW:          n.cap.power_low = w;
      REG_CAP_POWER_HIGH:         n.cap.power_high = w;
      REG_CAP_LOOP_DELAY:         n.cap.loop_delay = w[13:0];
      REG_CAP_OVERRANGE:          n.cap.overrange = w[15:0];
      REG_CAP_TIMEOUT:            n.cap.timeout = w;
      REG_OBS_DECIMATION:         n.cap.obs_decimation = w[DecimWidth-1:0];
      REG_ALIGN_WINDOW:           n.align.window = w[12:0];
      REG_ALIGN_QUALITY:          n.align.quality = w[15:0];
      REG_ALIGN_UNIQUE_RATIO:     n.align.unique_ratio = w[7:0];
      REG_ALIGN_MIN_CURVATURE:    n.align.min_curvature = w[15:0];
      REG_ALIGN_NORM_RE:          n.align.norm.re = w[CoefWidth-1:0];
      REG_ALIGN_NORM_IM:          n.align.norm.im = w[CoefWidth-1:0];
      REG_ALIGN_DELAY_SHIFT:      n.align.delay_shift = w[3:0];
      REG_ENG_PA_ORDER:           n.eng.pa_order = w[3:0];
      REG_ENG_PA_MEMORY:          n.eng.pa_memory = w[2:0];
      REG_SUP_MODE:               n.sup.mode = adapt_mode_e'(w[1:0]);
      REG_SUP_PA_NMSE_LIMIT:      n.sup.pa_nmse_limit = w[15:0];
      REG_SUP_DIVERGENCE_MARGIN:  n.sup.divergence_margin = w[15:0];
      REG_SUP_OBS_POWER_FLOOR:    n.sup.obs_power_floor = w;
      REG_SUP_RETRY_INTERVAL:     n.sup.retry_interval = w;
      REG_SUP_ROLLBACK_LIMIT:     n.sup.rollback_limit = w[7:0];
      REG_SUP_RECHECK_MARGIN:     n.sup.recheck_margin = w[15:0];
      REG_SUP_ACCEPT_LEVEL:       n.sup.accept_level = w[15:0];
      REG_STAT_POWER_WINDOW_LOG2: n.stat.power_window_log2 = w[3:0];
      REG_STAT_TRIP_LEVEL:        n.stat.trip_level = w;
      REG_STAT_FFT_TAP:           n.stat.fft_tap = w[1:0];
      REG_STAT_HIST_TAP:          n.stat.hist_tap = w[1:0];
      REG_STAT_CARRIERS:          n.stat.carriers = w[2:0];
      REG_STAT_CARRIER_BIN0:      n.stat.carrier_bins[0] = w[15:0];
      REG_STAT_CARRIER_BIN1:      n.stat.carrier_bins[1] = w[15:0];
      REG_STAT_CARRIER_BIN2:      n.stat.carrier_bins[2] = w[15:0];
      REG_STAT_CARRIER_BIN3:      n.stat.carrier_bins[3] = w[15:0];
      REG_ENV_ENABLE:             n.env.enable = w[0];
      REG_ENV_CONST_CODE:         n.env.const_code = w[EnvCodeWidth-1:0];
      REG_ENV_BANK:               n.env.bank = w[0];
      REG_ENV_DELAY:              n.env.delay = w[EnvDelayWidth-1:0];
      REG_ENV_FLOOR:              n.env.floor_code = w[EnvCodeWidth-1:0];
      REG_ENV_CEILING:            n.env.ceiling_code = w[EnvCodeWidth-1:0];
      REG_ENV_FIR0:               n.env.fir[0] = w[EnvFirWidth-1:0];
      REG_ENV_FIR1:               n.env.fir[1] = w[EnvFirWidth-1:0];
      REG_ENV_FIR2:               n.env.fir[2] = w[EnvFirWidth-1:0];
      REG_ENV_FIR3:               n.env.fir[3] = w[EnvFirWidth-1:0];
      REG_ENV_FIR4:               n.env.fir[4] = w[EnvFirWidth-1:0];
      REG_ENV_FIR5:               n.env.fir[5] = w[EnvFirWidth-1:0];
      REG_ENV_FIR6:               n.env.fir[6] = w[EnvFirWidth-1:0];
      REG_ENV_FIR7:               n.env.fir[7] = w[EnvFirWidth-1:0];
      default: begin
      end
    endcase
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Decode and shadow write
  // ---------------------------------------------------------------------------
  cfg_t                           shadow_q;
  cfg_t                           active_q;
  logic                           is_active;
  logic        [WinAddrWidth-1:0] shadow_offset;
  field_read_t                    shadow_read;
  field_read_t                    active_read;
  logic        [            31:0] current;
  logic        [            31:0] merged;
  logic                           shadow_write;

  assign is_active     = offset[9];
  assign shadow_offset = offset & ~ActiveOffset;
  assign shadow_read   = read_field(shadow_q, shadow_offset);
  assign active_read   = read_field(active_q, shadow_offset);
  assign hit           = shadow_read.mapped && (offset[WinAddrWidth-1:ConfigSpanBits] == '0);
  assign current       = shadow_read.data;
  assign rdata         = is_active ? active_read.data : current;

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      merged[8*i+:8] = wstrb[i] ? wdata[8*i+:8] : current[8*i+:8];
    end
  end

  assign refuse = hit & write & (is_active | ~field_ok(shadow_offset, merged[RangeWidth-1:0]));
  assign shadow_write = hit & write & ~refuse;

  // ---------------------------------------------------------------------------
  // Apply sequence
  // ---------------------------------------------------------------------------
  logic                   pending_q;
  logic                   drain_q;
  logic                   do_apply;
  logic                   structure_differs;
  logic [SettleWidth-1:0] settle_q;
  logic                   settled;

  assign structure_differs = (shadow_q.act.order != active_q.act.order) ||
      (shadow_q.act.memory != active_q.act.memory) || (shadow_q.act.lag != active_q.act.lag) ||
      (shadow_q.act.lead != active_q.act.lead) ||
      (shadow_q.act.cross_order != active_q.act.cross_order);

  // The envelope path carries the settings of a group for 20 edges, so an
  // apply edge waits until the previous one is at least that far back.
  assign settled = (settle_q == '0);
  assign do_apply = drain_q & drained & safe & settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_q         <= ResetCfg;
      active_q         <= ResetCfg;
      pending_q        <= 1'b0;
      drain_q          <= 1'b0;
      apply            <= 1'b0;
      structure_change <= 1'b0;
      settle_q         <= '0;
    end else begin
      if (shadow_write) begin
        shadow_q <= write_field(shadow_q, shadow_offset, merged);
      end

      if (do_apply) begin
        active_q  <= shadow_q;
        pending_q <= 1'b0;
      end else if (apply_cmd) begin
        pending_q <= 1'b1;
      end
      drain_q          <= pending_q & safe & ~do_apply;
      apply            <= do_apply;
      structure_change <= do_apply & structure_differs;

      if (do_apply) begin
        settle_q <= SettleWidth'(EnvSettleEdges - 1);
      end else if (!settled) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  assign active          = active_q;
  assign drain_req       = drain_q;
  assign apply_pending   = pending_q;
  assign apply_done      = do_apply;

  assign env_shadow_bank = shadow_q.env.bank;

  logic unused;
  assign unused = active_read.mapped;

endmodule
