// =============================================================================
// tdpd_obs_path.sv : PA, coupler and observation ADC model
// =============================================================================

module tdpd_obs_path
  import tdpd_pkg::*;
  import tdpd_pa_model::*;
  import tdpd_et_plant::et_modulator_c;
#(
    parameter int unsigned Seed = 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    tx_tvalid,
    input  logic [   BeatWidth-1:0] tx_tdata,
    input  logic                    env_tvalid,
    input  logic [EnvBeatWidth-1:0] env_tdata,
    output logic                    obs_tvalid,
    output logic [   BeatWidth-1:0] obs_tdata,
    output logic                    active
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int HistBits = 15;
  localparam int HistDepth = 1 << HistBits;
  localparam int BeatBits = HistBits - 2;
  localparam int InterpHalf = 16;
  localparam int InterpTaps = 2 * InterpHalf;
  localparam real KaiserBeta = 8.0;
  localparam real FullScale = 32768.0;

  // a fractional delay reads InterpHalf - 1 samples past its centre, and the
  // output is one cycle behind the block output
  localparam int MinDelay = Lanes;
  localparam int MinFracDelay = Lanes + InterpHalf - 1;
  localparam int MaxDelay = HistDepth - InterpTaps - 2 * Lanes;

  // ADC samples of the decimated stream, after quantization
  localparam int AdcBits = 6;
  localparam int AdcDepth = 1 << AdcBits;
  localparam int MaxDecimation = 8;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  int              enable = 0;
  int              pa_kind = 0;
  real             delay_cycles = 0.0;
  real             delay_samples = 4.0;
  real             fraction = 0.0;
  real             gain = 1.0;
  real             phase_deg = 0.0;
  real             noise_dbfs = -2000.0;
  real             signal_dbfs = -15.0;
  real             snr_db = -2000.0;
  int              adc_bits = 14;
  int              dead = 0;
  int              valid_mode = 0;
  int              drop_left;
  int              decimation = 1;
  int              beat_phase = 0;
  int              start_line = -1;
  int              miss_line = -1;
  int              extra_line = -1;
  int              silent = 0;
  pa_model_c       pa = new();
  et_modulator_c   modulator = new();

  int              delay_int;
  int              lookahead;
  real             delay_frac;
  real             interp                                          [InterpTaps];
  real             gain_re;
  real             gain_im;
  real             noise_sigma;

  // ---------------------------------------------------------------------------
  // Noise source
  // ---------------------------------------------------------------------------
  // xorshift64* and Box-Muller, so that the model package can draw the same
  // sequence
  longint unsigned rng_state = 64'h9e37_79b9_7f4a_7c15 ^ 64'(Seed);

  function automatic longint unsigned rng_next();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return rng_state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  // uniform in (0, 1]
  function automatic real rng_uniform();
    longint unsigned bits;
    bits = rng_next() >> 11;
    return (real'(bits) + 1.0) / 9007199254740992.0;
  endfunction

  function automatic void rng_seed(input longint unsigned seed);
    rng_state = seed ^ 64'h9e37_79b9_7f4a_7c15;
    if (rng_state == 0) rng_state = 64'h1;
  endfunction

  // ---------------------------------------------------------------------------
  // Derived settings
  // ---------------------------------------------------------------------------
  function automatic real bessel_i0(input real x);
    real sum;
    real term;
    sum  = 1.0;
    term = 1.0;
    for (int k = 1; k < 40; k++) begin
      term = term * (x / (2.0 * k)) * (x / (2.0 * k));
      sum  = sum + term;
    end
    return sum;
  endfunction

  function automatic real interp_kernel(input real s);
    real r;
    real w;
    r = s / InterpHalf;
    if (r <= -1.0 || r >= 1.0) return 0.0;
    w = bessel_i0(KaiserBeta * $sqrt(1.0 - r * r)) / bessel_i0(KaiserBeta);
    if (s == 0.0) return w;
    return w * $sin(Pi * s) / (Pi * s);
  endfunction

  function automatic void update_derived();
    real total;
    real offset;
    real sum;

    // At R > 1 the samples of a beat span 3R + 1 full-rate samples, so the
    // path runs R - 1 cycles ahead of the beats and the beat is picked out
    // of the ADC ring. The delay seen at the beats is still the setting.
    lookahead  = (decimation > 1) ? decimation - 1 : 0;
    total      = real'(Lanes) * delay_cycles + delay_samples + fraction;
    delay_int  = int'($floor(total)) - Lanes * lookahead;
    delay_frac = total - $floor(total);
    // taps for x(base + 1 - frac), base = p - delay_int - 1, j = -15..16
    offset     = 1.0 - delay_frac;
    sum        = 0.0;
    for (int t = 0; t < InterpTaps; t++) begin
      interp[t] = interp_kernel(offset - real'(t - InterpHalf + 1));
      sum       = sum + interp[t];
    end
    for (int t = 0; t < InterpTaps; t++) interp[t] = interp[t] / sum;

    gain_re = gain * $cos(phase_deg * Pi / 180.0);
    gain_im = gain * $sin(phase_deg * Pi / 180.0);

    if (snr_db > -1000.0) noise_sigma = $sqrt($pow(10.0, (signal_dbfs - snr_db) / 10.0) / 2.0);
    else if (noise_dbfs > -1000.0) noise_sigma = $sqrt($pow(10.0, noise_dbfs / 10.0) / 2.0);
    else noise_sigma = 0.0;

    pa.kind = pa_kind_e'(pa_kind);
    modulator.update();
  endfunction

  // Settings change one key at a time, so they are checked at the next edge
  // and not in between.
  bit check_pending = 1'b1;

  function automatic void check_settings();
    real total;
    total = real'(Lanes) * delay_cycles + delay_samples + fraction;
    if (delay_frac > 0.0 && delay_int < MinFracDelay)
      $error(
          "obs path: fractional delay %f below %0d samples at R = %0d",
          total,
          MinFracDelay + Lanes * lookahead,
          decimation
      );
    else if (delay_int < MinDelay)
      $error(
          "obs path: delay %f below %0d samples at R = %0d",
          total,
          MinDelay + Lanes * lookahead,
          decimation
      );
    if (delay_int > MaxDelay) $error("obs path: delay %f above %0d samples", total, MaxDelay);
    if (decimation != 1 && decimation != 2 && decimation != 4 && decimation != MaxDecimation)
      $error("obs path: decimation %0d", decimation);
    if (beat_phase < 0 || beat_phase >= decimation)
      $error("obs path: beat phase %0d at R = %0d", beat_phase, decimation);

    if (pa_kind < 0 || pa_kind > 3) $error("obs path: unknown PA %0d", pa_kind);
    if (!modulator.settings_ok()) $error("obs path: modulator settings out of range");
    if (pa.supply_nominal <= 0.0) $error("obs path: PA nominal supply %f", pa.supply_nominal);
    if (adc_bits < 2 || adc_bits > SampleWidth) $error("obs path: ADC width %0d", adc_bits);
  endfunction

  // ---------------------------------------------------------------------------
  // Run-time control
  // ---------------------------------------------------------------------------
  function automatic void set_param(input string key, input real value);
    case (key)
      "enable":          enable = int'(value);
      "pa":              pa_kind = int'(value);
      "pa_drive":        pa.drive = value;
      "pa_gain":         pa.out_gain = value;
      "pa_phase":        pa.out_phase_deg = value;
      "pa_nominal":      pa.supply_nominal = value;
      "pa_supply_phase": pa.supply_phase_deg = value;
      "et_vmin":         modulator.vmin = value;
      "et_vmax":         modulator.vmax = value;
      "et_bandwidth":    modulator.bandwidth = value;
      "et_delay":        modulator.delay = value;
      "delay_cycles":    delay_cycles = value;
      "delay_samples":   delay_samples = value;
      "fraction":        fraction = value;
      "gain":            gain = value;
      "phase":           phase_deg = value;
      "noise_dbfs":      noise_dbfs = value;
      "signal_dbfs":     signal_dbfs = value;
      "snr":             snr_db = value;
      "adc_bits":        adc_bits = int'(value);
      "dead":            dead = int'(value);
      "valid_mode":      valid_mode = int'(value);
      "drop":            drop_left = int'(value);
      "decimation":      decimation = int'(value);
      "beat_phase":      beat_phase = int'(value);
      "start_line":      start_line = int'(value);
      "miss_line":       miss_line = int'(value);
      "extra_line":      extra_line = int'(value);
      "silent":          silent = int'(value);
      "seed":            rng_seed(longint'(value));
      "clear": begin
        pa.clear();
        modulator.clear();
      end
      default:           $error("obs path: unknown setting %s", key);
    endcase
    check_pending = 1'b1;
    update_derived();
  endfunction

  string keys[$] = '{
      "enable",
      "pa",
      "pa_drive",
      "pa_gain",
      "pa_phase",
      "pa_nominal",
      "pa_supply_phase",
      "et_vmin",
      "et_vmax",
      "et_bandwidth",
      "et_delay",
      "delay_cycles",
      "delay_samples",
      "fraction",
      "gain",
      "phase",
      "noise_dbfs",
      "signal_dbfs",
      "snr",
      "adc_bits",
      "dead",
      "valid_mode",
      "decimation",
      "beat_phase",
      "start_line",
      "miss_line",
      "extra_line",
      "silent",
      "seed"
  };

  // +obspath_KEY=VALUE
  initial begin
    real value;
    foreach (keys[k]) begin
      if ($value$plusargs({"obspath_", keys[k], "=%f"}, value)) set_param(keys[k], value);
    end
    update_derived();
  end

  // ---------------------------------------------------------------------------
  // Sample history and output
  // ---------------------------------------------------------------------------
  real                    hist_i         [        HistDepth];
  real                    hist_q         [        HistDepth];
  int                     position;
  logic                   tvalid_hist    [HistDepth / Lanes];
  logic [SampleWidth-1:0] adc_i          [         AdcDepth];
  logic [SampleWidth-1:0] adc_q          [         AdcDepth];

  // edges counted as the testbench counts cycles, and the edge that samples
  // transmit line 0, from which the beat lines are numbered
  int                     edge_count = 0;
  int                     origin = 0;

  function automatic void set_origin(input int first_edge);
    origin = first_edge;
  endfunction

  // the history is a ring, so only the low bits of a position are used
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [HistBits-1:0] slot(input int n);
    return HistBits'(n);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [BeatBits-1:0] beat_slot(input int n);
    return BeatBits'(n / Lanes);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [AdcBits-1:0] adc_slot(input int n);
    return AdcBits'(n);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  initial begin
    position = 0;
    for (int n = 0; n < HistDepth; n++) begin
      hist_i[n] = 0.0;
      hist_q[n] = 0.0;
    end
    for (int n = 0; n < HistDepth / Lanes; n++) tvalid_hist[n] = 1'b0;
    for (int n = 0; n < AdcDepth; n++) begin
      adc_i[n] = '0;
      adc_q[n] = '0;
    end
  end

  function automatic int adc(input real value);
    real scaled;
    int  code;
    int  top;
    top    = 1 << (adc_bits - 1);
    scaled = $floor(value * real'(top) + 0.5);
    if (scaled >= real'(top - 1)) code = top - 1;
    else if (scaled <= -real'(top)) code = -top;
    else code = int'(scaled);
    return code << (SampleWidth - adc_bits);
  endfunction

  // one cycle of the path: the block output in, the next observation beat out
  function automatic void advance(output logic beat_valid, output logic [BeatWidth-1:0] beat);
    real in_i;
    real in_q;
    real pa_i;
    real pa_q;
    real x_i;
    real x_q;
    real y_i;
    real y_q;
    int  src;
    int  p;
    int  line;

    if (check_pending) begin
      check_settings();
      check_pending = 1'b0;
    end

    // block output through the PA into the history, the tracked PA on the
    // supply of the code that leaves with the sample
    for (int l = 0; l < Lanes; l++) begin
      in_i = real'($signed(tx_tdata[2*SampleWidth*l+:SampleWidth])) / FullScale;
      in_q = real'($signed(tx_tdata[2*SampleWidth*l+SampleWidth+:SampleWidth])) / FullScale;
      if (pa.kind == PA_WH_ET)
        pa.supply = modulator.step(env_tvalid, env_tdata[EnvCodeWidth*l+:EnvCodeWidth]);
      pa.step(in_i, in_q, pa_i, pa_q);
      hist_i[slot(position+l)] = pa_i;
      hist_q[slot(position+l)] = pa_q;
    end
    tvalid_hist[beat_slot(position)] = tx_tvalid;
    position = position + Lanes;

    // observation beat sampled at the next edge
    for (int l = 0; l < Lanes; l++) begin
      p = position + l;
      if (delay_frac == 0.0) begin
        src = p - delay_int;
        if (src < 0) begin
          x_i = 0.0;
          x_q = 0.0;
        end else begin
          x_i = hist_i[slot(src)];
          x_q = hist_q[slot(src)];
        end
      end else begin
        x_i = 0.0;
        x_q = 0.0;
        for (int t = 0; t < InterpTaps; t++) begin
          src = p - delay_int - 1 + t - InterpHalf + 1;
          if (src >= 0) begin
            x_i = x_i + interp[t] * hist_i[slot(src)];
            x_q = x_q + interp[t] * hist_q[slot(src)];
          end
        end
      end

      y_i = gain_re * x_i - gain_im * x_q;
      y_q = gain_re * x_q + gain_im * x_i;
      if (silent != 0) begin
        y_i = 0.0;
        y_q = 0.0;
      end

      if (noise_sigma > 0.0) begin
        real u1;
        real u2;
        real r;
        u1  = rng_uniform();
        u2  = rng_uniform();
        r   = noise_sigma * $sqrt(-2.0 * $ln(u1));
        y_i = y_i + r * $cos(2.0 * Pi * u2);
        y_q = y_q + r * $sin(2.0 * Pi * u2);
      end

      beat[2*SampleWidth*l+:SampleWidth] = SampleWidth'(adc(y_i));
      beat[2*SampleWidth*l+SampleWidth+:SampleWidth] = SampleWidth'(adc(y_q));
      adc_i[adc_slot(p)] = beat[2*SampleWidth*l+:SampleWidth];
      adc_q[adc_slot(p)] = beat[2*SampleWidth*l+SampleWidth+:SampleWidth];
    end

    // decimated beat, ADC sample l at 4k + lR
    if (decimation > 1) begin
      for (int l = 0; l < Lanes; l++) begin
        p = position - Lanes * lookahead + l * decimation;
        beat[2*SampleWidth*l+:SampleWidth] = adc_i[adc_slot(p)];
        beat[2*SampleWidth*l+SampleWidth+:SampleWidth] = adc_q[adc_slot(p)];
      end
    end

    // valid follows the delayed block output valid in valid_mode 1
    if (valid_mode == 1) begin
      src = position - delay_int;
      beat_valid = (src >= 0) ? tvalid_hist[beat_slot(src)] : 1'b0;
    end else begin
      beat_valid = 1'b1;
    end

    // beat schedule of the link, by the line of the edge that samples it
    line = edge_count + 1 - origin;
    if (decimation > 1 && ((line - beat_phase) % decimation) != 0) beat_valid = 1'b0;
    if (start_line >= 0 && line < start_line) beat_valid = 1'b0;
    if (line == miss_line) beat_valid = 1'b0;
    if (line == extra_line) beat_valid = 1'b1;

    if (dead == 1) beat = '0;
    if (dead == 2) beat_valid = 1'b0;
    if (drop_left > 0) begin
      beat_valid = 1'b0;
      drop_left  = drop_left - 1;
    end
    if (!beat_valid) beat = '0;
  endfunction

  always @(posedge clk) begin
    logic                 beat_valid;
    logic [BeatWidth-1:0] beat;

    advance(beat_valid, beat);
    edge_count = edge_count + 1;
    if (!rst_n) begin
      obs_tvalid <= 1'b0;
      obs_tdata  <= '0;
    end else begin
      obs_tvalid <= beat_valid;
      obs_tdata  <= beat;
    end
  end

  assign active = (enable != 0);

endmodule
