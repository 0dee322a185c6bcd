// =============================================================================
// tdpd_stat_chk.sv : statistics window, trip, FFT schedule and RAM checks
// =============================================================================

module tdpd_stat_chk
  import tdpd_pkg::*;
  import tdpd_stat_pkg::*;
#(
    parameter int unsigned AckBound = 400
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             win_req,
    input logic                                             win_ack,
    input logic                                             win_err,
    input logic        [              31:0]                 win_rdata,
    input logic                                             trip,
    input logic                                             trip_clear,
    input logic                                             out_valid,
    input group_t                                           out_group,
    input logic        [               3:0]                 window_log2,
    input logic        [              31:0]                 trip_level,
    input logic        [SnapPeriodLog2-1:0]                 offset,
    input logic        [               1:0]                 fft_tap,
    input logic        [    DecimWidth-1:0]                 obs_decimation,
    input logic                                             obs_valid,
    input group_t                                           obs_group,
    input logic                                             snap_start,
    input logic                                             snap_abort,
    input logic                                             snap_we,
    input logic        [               5:0]                 snap_addr,
    input group_t                                           snap_wdata,
    input logic        [               2:0]                 fft_state,
    input logic                                             fft_active,
    input logic                                             result_go,
    input logic                                             publish,
    input logic                                             pass_busy,
    input logic        [               3:0]                 bank_write,
    input logic        [               3:0]                 bank_read,
    input logic                                             acc_read,
    input logic                                             acc_write,
    input logic                                             pass_read,
    input logic        [      Carriers-1:0][  SumWidth-1:0] carrier_power,
    input logic        [              31:0]                 spectrum_count,
    input hist_state_e                                      hist_state,
    input logic                                             hist_count_read,
    input logic                                             hist_count_write,
    input logic                                             hist_read_parity,
    input logic                                             hist_write_parity,
    input logic                                             hist_host_read,
    input logic                                             hist_clear,
    input logic        [      Counters-1:0]                 counter_clear,
    input logic        [      Counters-1:0]                 counter_preset,
    input logic        [      Counters-1:0][CountWidth-1:0] count
);

  default clocking cb @(posedge clk);
  endclocking

  // Values of the previous edge, as the flops saw them. A reset driven just
  // after a clock edge reaches the flops one edge before the sampled values,
  // so checks across an edge hold only when the previous edge was out of reset.
  logic                                reset_q;
  logic                                live_q;
  logic                                trip_q;
  logic                                trip_clear_q;
  logic                                publish_q;
  logic [Carriers-1:0][  SumWidth-1:0] carrier_power_q;
  logic [        31:0]                 spectrum_count_q;
  logic [Counters-1:0]                 counter_touch_q;
  logic [Counters-1:0][CountWidth-1:0] count_q;

  always_ff @(posedge clk) begin
    reset_q          <= !rst_n;
    live_q           <= rst_n;
    trip_q           <= trip;
    trip_clear_q     <= trip_clear;
    publish_q        <= publish;
    carrier_power_q  <= carrier_power;
    spectrum_count_q <= spectrum_count;
    counter_touch_q  <= counter_clear | counter_preset;
    count_q          <= count;
  end

  default disable iff (!rst_n || reset_q);

  // ---------------------------------------------------------------------------
  // Window handshake: one request at a time, one ack each
  // ---------------------------------------------------------------------------
  logic open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else if (win_req) begin
      open_q <= 1'b1;
    end else if (win_ack) begin
      open_q <= 1'b0;
    end
  end

  a_ack_requested :
  assert property (win_ack |-> open_q);

  a_ack_pulse :
  assert property (win_ack && !win_req |=> !win_ack);

  a_ack_bound :
  assert property (win_req |-> ##[1:AckBound] win_ack);

  a_no_data_without_ack :
  assert property (!win_ack |-> win_rdata == '0 && !win_err);

  // ---------------------------------------------------------------------------
  // Reference output power meter
  // ---------------------------------------------------------------------------
  localparam int unsigned TripDelay = 4;

  logic [         31:0] edge_q;
  logic [         63:0] window_sum_q;
  logic [         63:0] window_sum;
  logic [         63:0] window_mean;
  logic [          3:0] window_shift;
  logic [         31:0] window_groups;
  logic                 window_close;
  logic [TripDelay-1:0] closed_q;
  logic [         31:0] closed_mean_q [TripDelay];
  logic                 trip_due;

  // a group that is not valid adds four zero samples
  always_comb begin
    window_sum = window_sum_q;
    if (out_valid) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        window_sum += 64'(int'(out_group[lane].i) * int'(out_group[lane].i));
        window_sum += 64'(int'(out_group[lane].q) * int'(out_group[lane].q));
      end
    end
  end

  assign window_shift  = (window_log2 < 4'd2) ? 4'd2 : window_log2;
  assign window_groups = 32'd1 << (window_shift - 4'd2);
  assign window_close  = (edge_q & (window_groups - 1)) == window_groups - 1;
  assign window_mean   = window_sum >> window_shift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      edge_q       <= '0;
      window_sum_q <= '0;
      closed_q     <= '0;
      for (int i = 0; i < TripDelay; i++) closed_mean_q[i] <= '0;
    end else begin
      edge_q           <= edge_q + 1;
      window_sum_q     <= window_close ? '0 : window_sum;
      closed_q         <= {closed_q[TripDelay-2:0], window_close};
      closed_mean_q[0] <= (window_mean > 64'hFFFF_FFFF) ? '1 : window_mean[31:0];
      for (int i = 1; i < TripDelay; i++) closed_mean_q[i] <= closed_mean_q[i-1];
    end
  end

  // the window that closed four edges ago meets the level of this edge
  assign trip_due = closed_q[TripDelay-1] && (closed_mean_q[TripDelay-1] > trip_level);

  // ---------------------------------------------------------------------------
  // Trip flag
  // ---------------------------------------------------------------------------
  a_trip_set_by_window :
  assert property (trip_due && !trip_clear |=> trip);

  a_trip_set_cause :
  assert property (!trip ##1 trip |-> $past(trip_due && !trip_clear));

  a_trip_clear :
  assert property (trip_clear |=> !trip);

  a_trip_held :
  assert property (live_q && trip_q && !trip_clear_q |-> trip);

  // ---------------------------------------------------------------------------
  // Spectrum schedule: the engine is idle when a snapshot can start
  // ---------------------------------------------------------------------------
  localparam int unsigned BeatCountWidth = $clog2(SnapWords) + 1;

  logic                      decimated_start;
  logic [SnapPeriodLog2-1:0] span_now;
  logic [SnapPeriodLog2-1:0] delta_q;

  assign decimated_start = snap_start && fft_tap == TAP_OBS && obs_decimation != '0;
  assign span_now = decimated_start ? SnapPeriodLog2'(SnapWords) << obs_decimation :
      SnapPeriodLog2'(SnapWords);

  // every edge after the groups moves by 64 (R - 1) on a decimated snapshot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delta_q <= '0;
    end else if (snap_start) begin
      delta_q <= span_now - SnapPeriodLog2'(SnapWords);
    end
  end

  a_engine_idle_at_start :
  assert property (offset == '0 |-> fft_state == '0);

  a_done_before_result :
  assert property (offset == SnapPeriodLog2'(ResultStart) + delta_q |->
                   fft_state == '0 && !fft_active);

  a_snapshot_bound :
  assert property (acc_write |-> offset <= SnapPeriodLog2'(SnapshotDone) + delta_q);

  a_snapshot_last_write :
  assert property (fft_active && offset == SnapPeriodLog2'(SnapshotDone) + delta_q |-> acc_write);

  // ---------------------------------------------------------------------------
  // Observation snapshot at R > 1: the first 64 valid beats of the span
  // ---------------------------------------------------------------------------
  logic                        span_q;
  logic   [SnapPeriodLog2-1:0] span_left_q;
  logic                        span_sample;
  logic                        beat_take;
  logic   [BeatCountWidth-1:0] beats;
  logic   [BeatCountWidth-1:0] beats_q;
  logic   [BeatCountWidth-1:0] writes_q;
  logic                        due_q;
  group_t                      due_group_q;

  assign span_sample = decimated_start || (span_q && span_left_q != '0);
  assign beats       = decimated_start ? '0 : beats_q;
  assign beat_take   = span_sample && obs_valid && beats < BeatCountWidth'(SnapWords);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      span_q      <= 1'b0;
      span_left_q <= '0;
      beats_q     <= '0;
      writes_q    <= '0;
      due_q       <= 1'b0;
      due_group_q <= '0;
    end else begin
      due_q       <= beat_take;
      due_group_q <= obs_group;
      beats_q     <= beats + BeatCountWidth'(beat_take);
      if (decimated_start) begin
        span_q      <= 1'b1;
        span_left_q <= span_now - 1'b1;
        writes_q    <= '0;
      end else if (span_q) begin
        writes_q <= writes_q + BeatCountWidth'(snap_we);
        if (span_left_q == '0 || snap_abort) begin
          span_q <= 1'b0;
        end else begin
          span_left_q <= span_left_q - 1'b1;
        end
      end
    end
  end

  // each write is the next valid beat, written one edge after it was sampled
  a_obs_write_is_beat :
  assert property (span_q && snap_we |->
                   due_q && snap_wdata == due_group_q && 6'(writes_q) == snap_addr);

  a_obs_beat_written :
  assert property (span_q && due_q && !snap_abort |-> snap_we);

  a_obs_span_count :
  assert property (span_q && span_left_q == '0 && !snap_abort |->
                   writes_q + BeatCountWidth'(snap_we) == beats_q);

  c_obs_span_full :
  cover property (span_q && span_left_q == '0 && beats_q == BeatCountWidth'(SnapWords));

  c_obs_span_short :
  cover property (span_q && span_left_q == '0 && beats_q < BeatCountWidth'(SnapWords));

  a_pass_before_publish :
  assert property (publish |-> !pass_busy);

  a_publish_after_go :
  assert property (result_go |-> ##(PublishEdge-ResultStart) publish);

  a_results_change_at_publish :
  assert property (live_q && !publish_q |->
                   carrier_power == carrier_power_q && spectrum_count == spectrum_count_q);

  // ---------------------------------------------------------------------------
  // Single-port RAMs never read and write in one cycle
  // ---------------------------------------------------------------------------
  a_bank_ports :
  assert property ((bank_write & bank_read) == '0);

  a_acc_ports :
  assert property ($onehot0({acc_read, acc_write, pass_read}));

  // reads and writes of one group pair go to the copies of opposite parity
  a_hist_copy_ports :
  assert property (hist_count_read && hist_count_write |-> hist_read_parity != hist_write_parity);

  a_hist_host_port :
  assert property (hist_host_read |-> !hist_count_read && !hist_count_write);

  a_hist_clearing_quiet :
  assert property (hist_state == HIST_CLEARING |-> !hist_count_read && !hist_count_write);

  a_hist_host_stopped :
  assert property (hist_host_read |-> hist_state == HIST_STOPPED);

  a_hist_clear_state :
  assert property (hist_clear |=> hist_state == HIST_CLEARING);

  // ---------------------------------------------------------------------------
  // Counters only grow, by at most one, until a clear or preset
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < Counters; i++) begin : g_counter
    a_counter_step :
    assert property (live_q && !counter_touch_q[i] |->
                     count[i] == count_q[i] || count[i] == count_q[i] + 1'b1);

    a_counter_clear :
    assert property (counter_clear[i] |=> count[i] <= 32'd1);
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_trip_set :
  cover property (!trip ##1 trip);

  c_clear_meets_compare :
  cover property (trip_clear && trip_due);

  c_publish :
  cover property (publish);

  c_hist_clear_in_counting :
  cover property (hist_clear && hist_state == HIST_COUNTING);

  c_counter_full :
  cover property (count[0] == '1);

endmodule

bind tdpd_stat tdpd_stat_chk u_stat_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .win_req          (win.req),
    .win_ack          (win.ack),
    .win_err          (win.err),
    .win_rdata        (win.rdata),
    .trip             (trip_q),
    .trip_clear       (trip.clear),
    .out_valid        (out_tap.valid),
    .out_group        (out_tap.data),
    .window_log2      (config_now.power_window_log2),
    .trip_level       (config_now.trip_level),
    .offset           (cycle_q[tdpd_stat_pkg::SnapPeriodLog2-1:0]),
    .fft_tap          (config_now.fft_tap),
    .obs_decimation   (cfg.cfg.cap.obs_decimation),
    .obs_valid        (obs_tap.valid && obs_ready),
    .obs_group        (obs_tap.data),
    .snap_start       (u_fft.snap_start),
    .snap_abort       (u_fft.abort),
    .snap_we          (u_fft.snap_we),
    .snap_addr        (u_fft.snap_addr),
    .snap_wdata       (u_fft.group),
    .fft_state        (u_fft.state_q),
    .fft_active       (u_fft.active),
    .result_go        (result_go),
    .publish          (publish),
    .pass_busy        (u_spec.pass_q),
    .bank_write       (u_fft.bank_write),
    .bank_read        (u_fft.bank_read),
    .acc_read         (u_spec.acc_read),
    .acc_write        (u_spec.acc_write_q),
    .pass_read        (u_spec.pass_read),
    .carrier_power    (carrier_power),
    .spectrum_count   (spectrum_count),
    .hist_state       (hist_state),
    .hist_count_read  (u_hist.count_read),
    .hist_count_write (u_hist.count_write),
    .hist_read_parity (u_hist.parity_q[tdpd_stat_pkg::HistDelay-2]),
    .hist_write_parity(u_hist.parity_q[tdpd_stat_pkg::HistDelay-1]),
    .hist_host_read   (u_hist.host_bin_access),
    .hist_clear       (hist_clear),
    .counter_clear    (counter_clear),
    .counter_preset   (counter_preset),
    .count            (count)
);
