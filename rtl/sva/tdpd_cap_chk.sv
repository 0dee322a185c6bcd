// =============================================================================
// tdpd_cap_chk.sv : capture handshake, port and result checks
// =============================================================================

module tdpd_cap_chk
  import tdpd_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             busy,
    input logic                             sup_arm,
    input logic                             running,
    input logic                             done,
    input cap_reason_e                      reason,
    input logic        [    CapAddrWidth:0] length,
    input logic        [               4:0] length_k,
    input logic                             req_valid,
    input logic                             req_ready,
    input cap_buf_e                         req_buf,
    input logic        [  CapWordWidth-1:0] req_word,
    input logic                             rsp_valid,
    input logic        [               2:0] write_enable,
    input logic        [  CapWordWidth-1:0] write_word_u,
    input logic        [  CapWordWidth-1:0] write_word_y,
    input logic        [  CapWordWidth-1:0] write_word_obs,
    input logic        [               2:0] engine_take,
    input logic        [               2:0] window_grant,
    input logic        [               2:0] window_pending,
    input logic        [               2:0] window_req,
    input logic        [               2:0] window_write,
    input logic        [               2:0] window_ack,
    input logic        [               2:0] window_err,
    input logic                             register_req,
    input logic                             register_ack,
    input logic        [               2:0] ram_enable,
    input logic        [               1:0] obs_lane,
    input group_t                           obs_older,
    input group_t                           obs_newer,
    input group_t                           obs_word,
    input logic                             obs_beat,
    input logic        [    DecimWidth-1:0] cfg_decimation,
    input logic        [              13:0] cfg_loop_delay,
    input logic        [               4:0] cfg_length_k,
    input logic                             stop,
    input logic        [  WinAddrWidth-1:0] register_addr,
    input logic                             register_write,
    input logic                             register_strobe,
    input logic                             register_stop_bit,
    input logic                             triggered,
    input logic        [              31:0] start_cycle,
    input logic        [ObsEnergyWidth-1:0] energy,
    input logic signed [ ObsFirstWidth-1:0] obs_first,
    input logic        [    DecimWidth-1:0] decimation
);

  default clocking cb @(posedge clk);
  endclocking

  // An attempt at the last reset edge is not disabled, and $past at the next
  // edge reads the state before reset, so checks across an edge take rst_n.
  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Arming
  // ---------------------------------------------------------------------------
  // environment: the supervisor arms only an idle unit
  a_supervisor_arms_idle :
  assert property (sup_arm |-> !busy);

  // while adaptation runs only the supervisor starts a capture
  a_owned_while_running :
  assert property (!busy ##1 busy && $past(running) |-> $past(sup_arm));

  // ---------------------------------------------------------------------------
  // Engine read port
  // ---------------------------------------------------------------------------
  a_request_held :
  assert property (rst_n && req_valid && !req_ready |=> req_valid);

  a_request_stable :
  assert property (rst_n && req_valid && !req_ready |=> $stable(req_buf) && $stable(req_word));

  a_response_latency :
  assert property (req_valid && req_ready |-> ##3 rsp_valid);

  a_response_requested :
  assert property (rsp_valid |-> $past(req_valid && req_ready, 3));

  a_no_engine_read_busy :
  assert property (busy |-> !(req_valid && req_ready));

  // ---------------------------------------------------------------------------
  // Shared buffer ports
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < 3; b++) begin : g_port
    a_no_read_while_writing :
    assert property (write_enable[b] |-> !engine_take[b] && !window_grant[b]);

    a_one_reader :
    assert property (!(engine_take[b] && window_grant[b]));

    a_write_only_busy :
    assert property (write_enable[b] |-> busy);

    // a pending window read is granted within two cycles
    a_window_not_starved :
    assert property (window_pending[b] && $past(
        window_pending[b]
    ) |-> !$past(
        window_pending[b], 2
    ));

    // an engine request that loses once wins the next cycle
    a_engine_not_starved :
    assert property (
      req_valid && req_buf == cap_buf_e'(b) && !busy && !req_ready
      |=> !(req_valid && req_buf == cap_buf_e'(b) && !busy && !req_ready));

    a_window_ack_pulse :
    assert property (window_ack[b] |=> !window_ack[b]);

    a_window_one_request :
    assert property (window_req[b] |-> !window_pending[b]);

    // a read is answered four cycles after the request, five when it waits
    // for an engine read, and a refused access in the next cycle
    a_window_read_answer :
    assert property (rst_n && window_req[b] && !window_write[b] && !busy |->
                     ##[4:5] window_ack[b] && !window_err[b]);

    a_window_refused_answer :
    assert property (rst_n && window_req[b] && (window_write[b] || busy) |=> window_ack[b] &&
                     window_err[b]);
  end

  // writes of one capture fill each buffer in word order
  a_u_words_in_order :
  assert property (write_enable[BUF_U] && $past(
      write_enable[BUF_U]
  ) |-> write_word_u == $past(
      write_word_u
  ) + 1'b1);

  a_y_words_in_order :
  assert property (write_enable[BUF_Y] && $past(
      write_enable[BUF_Y]
  ) |-> write_word_y == $past(
      write_word_y
  ) + 1'b1);

  a_obs_words_in_order :
  assert property (write_enable[BUF_OBS] && $past(
      write_enable[BUF_OBS]
  ) |-> write_word_obs == $past(
      write_word_obs
  ) + 1'b1);

  a_first_word_zero :
  assert property (write_enable[BUF_U] && !$past(write_enable[BUF_U]) |-> write_word_u == '0);

  // observation word is the pair of beats shifted down by the lane offset
  a_obs_word_shifted :
  assert property (obs_word === group_t'({obs_newer, obs_older} >> ($bits(sample_t) * obs_lane)));

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  a_done_pulse :
  assert property (done |=> !done);

  a_done_not_busy :
  assert property (done |-> !busy);

  a_done_ends_busy :
  assert property (done |-> $past(busy));

  a_length_ok :
  assert property (done && reason == CAP_OK |-> length == (CapAddrWidth + 1)'(length_k) << 10);

  a_length_abort :
  assert property (done && reason != CAP_OK |-> length == '0);

  a_register_ack :
  assert property (rst_n && register_req |=> register_ack);

  // no engine read is taken in reset or in the first cycle after it
  a_no_take_in_reset :
  assert property (disable iff (1'b0) !rst_n || $past(!rst_n) |-> !req_ready);

  // no buffer is touched while the unit is in reset, from the first reset edge
  // to the first cycle after reset
  a_ram_idle_in_reset :
  assert property (disable iff (1'b0) !rst_n |=> ram_enable == '0);


  // ---------------------------------------------------------------------------
  // Decimated beat rules at the observation port
  // ---------------------------------------------------------------------------
  // The trigger edge e is taken from CAP_START_CYCLE (e + 72) when TRIGGERED
  // rises, so the beats up to that edge are replayed from a short history.
  localparam int HistoryDepth = 16;
  localparam int TriggerToUStart = 72;

  typedef struct packed {
    logic        tracking;
    logic        active;
    logic        found;
    logic        complete;
    logic [1:0]  rate_log2;
    logic [31:0] trigger_edge;
    logic [31:0] last_window_edge;
    logic [31:0] first_window_edge;
    logic [31:0] first_edge;
    logic [31:0] due_edge;
    logic [31:0] last_edge;
    logic [15:0] taken;
    logic [15:0] due_count;
    logic [13:0] loop_delay;
    logic [15:0] words;
  } track_t;

  logic   [            31:0] edge_q;
  logic   [HistoryDepth-1:0] history_q;
  logic                      busy_q;
  logic                      triggered_q;
  logic                      stop_seen_q;
  logic   [  DecimWidth-1:0] cfg_decimation_q;
  logic   [            13:0] cfg_loop_delay_q;
  logic   [             4:0] cfg_length_k_q;
  track_t                    track_q;
  track_t                    track;
  logic                      arm_seen;
  logic                      no_first_beat;
  logic                      due_beat_missing;
  logic                      extra_beat;
  logic                      stop_seen;
  logic                      control_stop;

  assign arm_seen = busy && !busy_q;
  assign control_stop = register_req && register_write && register_addr == '0 && register_strobe &&
      register_stop_bit;
  assign stop_seen = stop_seen_q || ((stop || control_stop) && busy);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      edge_q           <= '0;
      history_q        <= '0;
      busy_q           <= 1'b0;
      triggered_q      <= 1'b0;
      stop_seen_q      <= 1'b0;
      cfg_decimation_q <= '0;
      cfg_loop_delay_q <= '0;
      cfg_length_k_q   <= '0;
      track_q          <= '0;
    end else begin
      edge_q           <= edge_q + 1'b1;
      history_q        <= {history_q[HistoryDepth-2:0], obs_beat};
      busy_q           <= busy;
      triggered_q      <= triggered;
      stop_seen_q      <= !arm_seen && stop_seen;
      cfg_decimation_q <= cfg_decimation;
      cfg_loop_delay_q <= cfg_loop_delay;
      cfg_length_k_q   <= cfg_length_k;
      track_q          <= track;
    end
  end

  // one beat of edge k against the rules of the tracked capture
  function automatic track_t beat_step(input track_t t, input logic [31:0] k, input logic beat,
                                       output logic missing_first, output logic missing_due,
                                       output logic extra);
    missing_first = 1'b0;
    missing_due   = 1'b0;
    extra         = 1'b0;
    if (!t.active || $signed(k - t.first_window_edge) < 0) return t;
    if (!t.found) begin
      if (beat) begin
        t.found      = 1'b1;
        t.first_edge = k;
        t.due_edge   = k + (32'd1 << t.rate_log2);
        t.last_edge  = k + 32'(t.words);
      end else if (k == t.last_window_edge) begin
        missing_first = 1'b1;
        t.active      = 1'b0;
      end
    end else if (!t.complete) begin
      if (k == t.due_edge) begin
        if (beat) begin
          t.taken    = t.taken + 1'b1;
          t.due_edge = k + (32'd1 << t.rate_log2);
          t.complete = t.taken == t.due_count;
        end else begin
          missing_due = 1'b1;
          t.active    = 1'b0;
        end
      end else if (beat) begin
        extra    = 1'b1;
        t.active = 1'b0;
      end
    end
    return t;
  endfunction

  always_comb begin
    logic       first_miss;
    logic       due_miss;
    logic       extra_seen;
    logic [4:0] clamped_length;
    first_miss = 1'b0;
    due_miss = 1'b0;
    extra_seen = 1'b0;
    clamped_length   = (cfg_length_k_q == '0) ? 5'd1 :
        (cfg_length_k_q > 5'(CapMaxLengthK)) ? 5'(CapMaxLengthK) : cfg_length_k_q;
    track = track_q;
    no_first_beat = 1'b0;
    due_beat_missing = 1'b0;
    extra_beat = 1'b0;

    if (arm_seen) begin
      track = '0;
      track.tracking = cfg_decimation_q != '0;
      track.rate_log2 = cfg_decimation_q;
      track.loop_delay = cfg_loop_delay_q;
      track.words = 16'(clamped_length) << 8;
      track.due_count = (16'(clamped_length) << 8) >> cfg_decimation_q;
    end

    if (track.tracking && triggered && !triggered_q) begin
      track.active            = 1'b1;
      track.trigger_edge      = start_cycle - 32'(TriggerToUStart);
      track.last_window_edge  = track.trigger_edge + 32'd7 + 32'(track.loop_delay >> 2);
      track.first_window_edge = track.last_window_edge + 32'd1 - (32'd1 << track.rate_log2);
      for (int i = HistoryDepth - 1; i >= 0; i--) begin
        track =
            beat_step(track, edge_q - 32'(i + 1), history_q[i], first_miss, due_miss, extra_seen);
        no_first_beat = no_first_beat || first_miss;
        due_beat_missing = due_beat_missing || due_miss;
        extra_beat = extra_beat || extra_seen;
      end
    end

    if (track.active) begin
      track            = beat_step(track, edge_q, obs_beat, first_miss, due_miss, extra_seen);
      no_first_beat    = no_first_beat || first_miss;
      due_beat_missing = due_beat_missing || due_miss;
      extra_beat       = extra_beat || extra_seen;
    end

    if (done) begin
      track.active = 1'b0;
    end
  end

  // A miss sampled at edge k ends the capture by edge k + 3, and a capture
  // has one done pulse. The report can also be a gap, whose code is smaller,
  // or a stop sampled before the miss.
  sequence s_miss_reported;
    ##[1:3] done && (reason == CAP_OBS_MISS || reason == CAP_GAP ||
                     (stop_seen && reason == CAP_STOPPED));
  endsequence

  a_obs_no_first_beat :
  assert property (rst_n && no_first_beat |-> s_miss_reported);

  a_obs_due_beat_missing :
  assert property (rst_n && due_beat_missing |-> s_miss_reported);

  a_obs_extra_beat :
  assert property (rst_n && extra_beat |-> s_miss_reported);

  a_obs_ok_every_beat :
  assert property (done && reason == CAP_OK && track_q.tracking |-> track_q.complete);

  a_obs_ok_done_edge :
  assert property (done && reason == CAP_OK && track_q.tracking |-> edge_q == 32'd1 + (($signed(
      track_q.first_edge + 32'd4 - track_q.trigger_edge - 32'd95
  ) > 0) ? track_q.first_edge + 32'd4 : track_q.trigger_edge + 32'd95) + 32'(track_q.words));

  a_obs_first_value :
  assert property (done && reason == CAP_OK && track_q.tracking |->
                   32'(obs_first) == ((track_q.first_edge - track_q.last_window_edge) << 2) -
                       32'(track_q.loop_delay[1:0]));

  a_obs_first_full_rate :
  assert property (done && decimation == '0 |-> obs_first == '0);

  a_abort_result_clear :
  assert property (done && reason != CAP_OK |-> energy == '0 && obs_first == '0);

  a_decimation_copied :
  assert property (arm_seen |-> decimation == cfg_decimation_q);

  a_decimation_held :
  assert property ($past(rst_n) && !arm_seen |-> $stable(decimation));

endmodule

bind tdpd_cap tdpd_cap_chk u_cap_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .busy             (busy),
    .sup_arm          (capctl.arm),
    .running          (capctl.running),
    .done             (done),
    .reason           (reason),
    .length           (length),
    .length_k         (length_k_q),
    .req_valid        (caprd.req_valid),
    .req_ready        (caprd.req_ready),
    .req_buf          (caprd.req_buf),
    .req_word         (caprd.req_word),
    .rsp_valid        (caprd.rsp_valid),
    .write_enable     (write_enable),
    .write_word_u     (write_word[BUF_U]),
    .write_word_y     (write_word[BUF_Y]),
    .write_word_obs   (write_word[BUF_OBS]),
    .engine_take      (engine_take),
    .window_grant     ({u_port_obs.window_grant, u_port_y.window_grant, u_port_u.window_grant}),
    .window_pending   ({u_port_obs.pending_q, u_port_y.pending_q, u_port_u.pending_q}),
    .window_req       ({win_obs.req, win_y.req, win_u.req}),
    .window_write     ({win_obs.write, win_y.write, win_u.write}),
    .window_ack       ({win_obs.ack, win_y.ack, win_u.ack}),
    .window_err       ({win_obs.err, win_y.err, win_u.err}),
    .register_req     (win.req),
    .register_ack     (win.ack),
    .ram_enable       ({u_port_obs.ram_ce_q, u_port_y.ram_ce_q, u_port_u.ram_ce_q}),
    .obs_lane         (u_seq.obs_lane),
    .obs_older        (u_seq.obs_q2),
    .obs_newer        (u_seq.obs_q),
    .obs_word         (u_seq.obs_word),
    .obs_beat         (obs.valid && obs_ready),
    .cfg_decimation   (cfg.cfg.cap.obs_decimation),
    .cfg_loop_delay   (cfg.cfg.cap.loop_delay),
    .cfg_length_k     (cfg.cfg.cap.length_k),
    .stop             (capctl.stop),
    .register_write   (win.write),
    .register_addr    (win.addr),
    .register_strobe  (win.wstrb[0]),
    .register_stop_bit(win.wdata[1]),
    .triggered        (triggered),
    .start_cycle      (start_cycle),
    .energy           (capctl.energy),
    .obs_first        (capctl.obs_first),
    .decimation       (capctl.decimation)
);
