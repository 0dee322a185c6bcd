// =============================================================================
// tdpd_stat.sv : power meters, trip, spectrum, histogram and counters
// =============================================================================

module tdpd_stat
  import tdpd_pkg::*;
  import tdpd_stat_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic tx_ready,
    input logic obs_ready,
    tdpd_cfg_if.unit cfg,
    tdpd_stream_if.mon tx_tap,
    tdpd_stream_if.mon act_tap,
    tdpd_stream_if.mon out_tap,
    tdpd_stream_if.mon obs_tap,
    tdpd_stat_ev_if.stat events,
    tdpd_trip_if.stat trip,
    tdpd_win_if.dev win
);

  stat_cfg_t                  config_now;
  logic      [DecimWidth-1:0] decimation_now;

  assign config_now     = cfg.cfg.stat;
  assign decimation_now = cfg.cfg.cap.obs_decimation;

  // ---------------------------------------------------------------------------
  // Cycle count and window close
  // ---------------------------------------------------------------------------
  logic [CycleWidth-1:0] cycle_q;
  logic [CycleWidth-1:0] window_mask;
  logic [           3:0] window_log2;
  logic                  close;

  assign window_log2 = (config_now.power_window_log2 < 4'(MinWindowLog2)) ?
      4'(MinWindowLog2) : config_now.power_window_log2;
  assign window_mask = ~({CycleWidth{1'b1}} << (window_log2 - 4'(MinWindowLog2)));
  assign close = &(cycle_q | ~window_mask);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Taps, a group that is not valid taken as zeros
  // ---------------------------------------------------------------------------
  logic   [      Taps-1:0] tap_valid;
  logic   [      Taps-1:0] tap_valid_q;
  group_t                  tap_q         [Taps];
  logic   [           1:0] hist_select_q;
  logic   [           1:0] fft_select_q;
  logic   [           1:0] close_q;
  logic   [           3:0] window_log2_q [   2];
  logic   [DecimWidth-1:0] hist_scale;
  logic   [DecimWidth-1:0] hist_scale_q  [   2];

  assign tap_valid[TAP_INPUT]  = tx_tap.valid && tx_ready;
  assign tap_valid[TAP_CFR]    = act_tap.valid;
  assign tap_valid[TAP_OUTPUT] = out_tap.valid;
  assign tap_valid[TAP_OBS]    = obs_tap.valid && obs_ready;

  // the histogram tap meter scales a decimated observation to the ADC rate
  assign hist_scale = (config_now.hist_tap == TAP_OBS) ? decimation_now : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_q         <= '{default: '0};
      tap_valid_q   <= '0;
      hist_select_q <= '0;
      fft_select_q  <= '0;
      close_q       <= '0;
      window_log2_q <= '{default: 4'(MinWindowLog2)};
      hist_scale_q  <= '{default: '0};
    end else begin
      tap_q[TAP_INPUT]  <= tap_valid[TAP_INPUT] ? tx_tap.data : '0;
      tap_q[TAP_CFR]    <= tap_valid[TAP_CFR] ? act_tap.data : '0;
      tap_q[TAP_OUTPUT] <= tap_valid[TAP_OUTPUT] ? out_tap.data : '0;
      tap_q[TAP_OBS]    <= tap_valid[TAP_OBS] ? obs_tap.data : '0;
      tap_valid_q       <= tap_valid;
      hist_select_q     <= config_now.hist_tap;
      if (cycle_q[SnapPeriodLog2-1:0] == '0) begin
        fft_select_q <= config_now.fft_tap;
      end
      close_q          <= {close_q[0], close};
      window_log2_q[0] <= window_log2;
      window_log2_q[1] <= window_log2_q[0];
      hist_scale_q[0]  <= hist_scale;
      hist_scale_q[1]  <= hist_scale_q[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Sample powers of the output and histogram taps
  // ---------------------------------------------------------------------------
  logic   [2*Lanes-1:0][SquareWidth-1:0] out_square_q;
  logic   [2*Lanes-1:0][SquareWidth-1:0] hist_square_q;
  group_t                                hist_group;

  function automatic logic [SquareWidth-1:0] square(input logic signed [SampleWidth-1:0] value);
    return SquareWidth'(value * value);
  endfunction

  assign hist_group = tap_q[hist_select_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_square_q  <= '0;
      hist_square_q <= '0;
    end else begin
      for (int lane = 0; lane < Lanes; lane++) begin
        out_square_q[2*lane]    <= square(tap_q[TAP_OUTPUT][lane].i);
        out_square_q[2*lane+1]  <= square(tap_q[TAP_OUTPUT][lane].q);
        hist_square_q[2*lane]   <= square(hist_group[lane].i);
        hist_square_q[2*lane+1] <= square(hist_group[lane].q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Meters
  // ---------------------------------------------------------------------------
  logic [31:0] out_mean;
  logic [31:0] out_mean_next;
  logic        out_mean_load;
  logic [31:0] hist_mean;
  logic [31:0] hist_mean_next;
  logic        hist_mean_load;

  tdpd_stat_meter u_out_meter (
      .clk        (clk),
      .rst_n      (rst_n),
      .squares    (out_square_q),
      .close      (close_q[1]),
      .window_log2(window_log2_q[1]),
      .scale_log2 ('0),
      .mean_next  (out_mean_next),
      .mean_load  (out_mean_load),
      .mean       (out_mean)
  );

  tdpd_stat_meter u_hist_meter (
      .clk        (clk),
      .rst_n      (rst_n),
      .squares    (hist_square_q),
      .close      (close_q[1]),
      .window_log2(window_log2_q[1]),
      .scale_log2 (hist_scale_q[1]),
      .mean_next  (hist_mean_next),
      .mean_load  (hist_mean_load),
      .mean       (hist_mean)
  );

  // ---------------------------------------------------------------------------
  // Trip
  // ---------------------------------------------------------------------------
  logic trip_q;
  logic compare_q;
  logic trip_rise;
  logic trip_event_q;

  assign trip_rise = compare_q && (out_mean > config_now.trip_level) && !trip_q && !trip.clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trip_q       <= 1'b0;
      compare_q    <= 1'b0;
      trip_event_q <= 1'b0;
    end else begin
      compare_q    <= out_mean_load;
      trip_event_q <= trip_rise;
      if (trip.clear) begin
        trip_q <= 1'b0;
      end else if (trip_rise) begin
        trip_q <= 1'b1;
      end
    end
  end

  assign trip.trip = trip_q;

  // ---------------------------------------------------------------------------
  // Spectrum
  // ---------------------------------------------------------------------------
  logic                                   spec_start;
  logic                                   spec_stop;
  logic                                   running_q;
  logic   [            3:0]               averages;
  logic                                   fft_active;
  logic                                   pair_valid;
  fft_t                                   pair_low;
  fft_t                                   pair_high;
  logic   [    FftBits-2:0]               pair_address;
  logic                                   pair_first;
  logic                                   result_go;
  logic                                   publish;
  logic   [            3:0]               run_averages;
  logic   [            2:0]               run_carriers;
  logic   [   Carriers-1:0][        15:0] run_bins;
  logic                                   spec_read_req;
  logic                                   spec_read_ack;
  logic   [ResultWidth-1:0]               spec_read_data;
  logic   [   Carriers-1:0][SumWidth-1:0] carrier_power;
  logic   [   SumWidth-1:0]               oob_power;
  logic   [           31:0]               spectrum_count;
  logic                                   spec_valid;
  logic                                   spec_busy;
  logic                                   spectrum_event_q;
  logic   [HistBinBits-1:0]               read_bin;

  group_t                                 fft_group;
  logic                                   fft_group_valid;
  logic   [ DecimWidth-1:0]               fft_decimation;

  assign fft_group       = tap_q[fft_select_q];
  assign fft_group_valid = tap_valid_q[fft_select_q];
  assign fft_decimation  = (config_now.fft_tap == TAP_OBS) ? decimation_now : '0;

  // a stop and a start in one write start a new run
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q        <= 1'b0;
      spectrum_event_q <= 1'b0;
    end else begin
      spectrum_event_q <= publish;
      if (spec_start) begin
        running_q <= 1'b1;
      end else if (spec_stop) begin
        running_q <= 1'b0;
      end
    end
  end

  tdpd_stat_fft u_fft (
      .clk         (clk),
      .rst_n       (rst_n),
      .offset      (cycle_q[SnapPeriodLog2-1:0]),
      .running     (running_q),
      .stop        (spec_stop),
      .group       (fft_group),
      .group_valid (fft_group_valid),
      .decimation  (fft_decimation),
      .averages    (averages),
      .carriers    (config_now.carriers),
      .carrier_bins(config_now.carrier_bins),
      .active      (fft_active),
      .pair_valid  (pair_valid),
      .pair_low    (pair_low),
      .pair_high   (pair_high),
      .pair_address(pair_address),
      .pair_first  (pair_first),
      .result_go   (result_go),
      .publish     (publish),
      .run_averages(run_averages),
      .run_carriers(run_carriers),
      .run_bins    (run_bins)
  );

  tdpd_stat_spec u_spec (
      .clk          (clk),
      .rst_n        (rst_n),
      .pair_valid   (pair_valid),
      .pair_low     (pair_low),
      .pair_high    (pair_high),
      .pair_address (pair_address),
      .pair_first   (pair_first),
      .result_go    (result_go),
      .publish      (publish),
      .averages     (run_averages),
      .carriers     (run_carriers),
      .carrier_bins (run_bins),
      .read_req     (spec_read_req),
      .read_bin     (read_bin),
      .read_ack     (spec_read_ack),
      .read_data    (spec_read_data),
      .carrier_power(carrier_power),
      .oob_power    (oob_power),
      .count        (spectrum_count),
      .valid        (spec_valid),
      .busy         (spec_busy)
  );

  // ---------------------------------------------------------------------------
  // Histogram
  // ---------------------------------------------------------------------------
  logic                         hist_start;
  logic                         hist_stop;
  logic                         hist_clear;
  logic                         hist_req;
  logic                         hist_write;
  logic                         hist_total_access;
  logic                         hist_ack;
  logic                         hist_err;
  logic        [CountWidth-1:0] hist_rdata;
  hist_state_e                  hist_state;
  logic        [          31:0] hist_reference;
  logic                         hist_event;

  logic                         hist_valid;

  assign hist_valid = tap_valid[config_now.hist_tap];

  tdpd_stat_hist u_hist (
      .clk           (clk),
      .rst_n         (rst_n),
      .tap_valid     (hist_valid),
      .parity        (cycle_q[0]),
      .squares       (hist_square_q),
      .close         (close),
      .mean_next     (hist_mean_next),
      .mean_load     (hist_mean_load),
      .start         (hist_start),
      .stop          (hist_stop),
      .clear         (hist_clear),
      .host_req      (hist_req),
      .host_write    (hist_write),
      .host_total    (hist_total_access),
      .host_bin      (read_bin),
      .host_wdata    (win.wdata),
      .host_ack      (hist_ack),
      .host_err      (hist_err),
      .host_rdata    (hist_rdata),
      .state         (hist_state),
      .reference     (hist_reference),
      .counting_event(hist_event)
  );

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  logic [Counters-1:0]                 counter_events;
  logic [Counters-1:0]                 counter_clear;
  logic [Counters-1:0]                 counter_preset;
  logic [Counters-1:0][CountWidth-1:0] count;
  logic                                full_event;

  always_comb begin
    counter_events                    = '0;
    counter_events[CNT_ACT_SATURATED] = events.act_saturated;
    counter_events[CNT_CFR_CLIPPED]   = events.cfr_clipped;
    counter_events[CNT_CFR_DROPPED]   = events.cfr_dropped;
    counter_events[CNT_ENG_SATURATED] = events.eng_saturated;
    counter_events[CNT_COMMITS]       = events.commit;
    counter_events[CNT_ROLLBACKS]     = events.rollback;
    counter_events[CNT_FREEZES]       = events.frozen;
    counter_events[CNT_TRIPS]         = trip_rise;
    counter_events[CNT_ENV_CLAMPED]   = events.env_clamped;
  end

  tdpd_stat_counters u_counters (
      .clk         (clk),
      .rst_n       (rst_n),
      .events      (counter_events),
      .clear       (counter_clear),
      .preset      (counter_preset),
      .preset_value(win.wdata),
      .count       (count),
      .full_event  (full_event)
  );

  // ---------------------------------------------------------------------------
  // Register window
  // ---------------------------------------------------------------------------
  tdpd_stat_win u_win (
      .clk           (clk),
      .rst_n         (rst_n),
      .win           (win),
      .trip          (trip_q),
      .spec_running  (running_q),
      .spec_valid    (spec_valid),
      .hist_state    (hist_state),
      .power         (out_mean),
      .hist_reference(hist_reference),
      .spectrum_count(spectrum_count),
      .carrier_power (carrier_power),
      .oob_power     (oob_power),
      .count         (count),
      .spec_read_req (spec_read_req),
      .spec_read_ack (spec_read_ack),
      .spec_read_data(spec_read_data),
      .hist_req      (hist_req),
      .hist_write    (hist_write),
      .hist_total    (hist_total_access),
      .hist_ack      (hist_ack),
      .hist_err      (hist_err),
      .hist_rdata    (hist_rdata),
      .bin           (read_bin),
      .spec_start    (spec_start),
      .spec_stop     (spec_stop),
      .hist_start    (hist_start),
      .hist_stop     (hist_stop),
      .hist_clear    (hist_clear),
      .counter_clear (counter_clear),
      .counter_preset(counter_preset),
      .averages      (averages),
      .trip_event    (trip_event_q),
      .spectrum_event(spectrum_event_q),
      .hist_event    (hist_event),
      .full_event    (full_event)
  );

  logic unused;
  assign unused = ^{cfg.apply, cfg.structure_change, hist_mean, out_mean_next, fft_active,
                    spec_busy};

endmodule
