// =============================================================================
// tdpd_cap_env.sv : capture unit, streams, model and monitors
// =============================================================================

module tdpd_cap_env;
  timeunit 1ns; timeprecision 1ps;

  import tdpd_pkg::*;
  import tdpd_cap_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and edge count
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   edge_n = 0;
  int   errors = 0;
  int   checks = 0;

  always #1.356 clk = !clk;

  always @(posedge clk) begin
    if (rst_n) begin
      edge_n <= edge_n + 1;
    end else begin
      edge_n <= 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  tdpd_cfg_if cfg ();
  tdpd_stream_if u_if ();
  tdpd_stream_if y_if ();
  tdpd_stream_if obs_if ();
  tdpd_capctl_if capctl ();
  tdpd_caprd_if caprd ();
  tdpd_win_if win ();
  tdpd_win_if win_u ();
  tdpd_win_if win_y ();
  tdpd_win_if win_obs ();
  logic obs_ready;

  tdpd_cap dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .obs_ready(obs_ready),
      .cfg      (cfg.unit),
      .u_tap    (u_if.mon),
      .y_tap    (y_if.mon),
      .obs      (obs_if.snk),
      .capctl   (capctl.cap),
      .caprd    (caprd.cap),
      .win      (win.dev),
      .win_u    (win_u.dev),
      .win_y    (win_y.dev),
      .win_obs  (win_obs.dev)
  );

  // ---------------------------------------------------------------------------
  // Checking helpers
  // ---------------------------------------------------------------------------
  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%0t edge %0d: %s", $time, edge_n, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stream generation and history
  // ---------------------------------------------------------------------------
  int      u_amplitude = 1000;
  int      obs_amplitude = 20000;
  bit      u_gap                 [int];
  bit      y_gap                 [int];
  bit      obs_gap               [int];
  bit      obs_extra             [int];
  int      obs_rate = 1;
  int      obs_phase = 0;
  bit      obs_mute = 1'b0;
  bit      obs_fixed = 1'b0;
  sample_t obs_fixed_sample;
  group_t  u_hist                [int];
  bit      u_valid_hist          [int];
  group_t  y_hist                [int];
  bit      y_valid_hist          [int];
  group_t  obs_hist              [int];
  bit      obs_valid_hist        [int];


  // an ADC at 1474.56 / obs_rate Msps, whose beats fall on edges obs_phase mod obs_rate
  function automatic bit obs_beat_due(input int k);
    if (obs_mute) return 1'b0;
    return obs_rate == 1 || ((k - obs_phase) % obs_rate + obs_rate) % obs_rate == 0;
  endfunction

  always @(negedge clk) begin
    int next;
    next = edge_n;
    if (!rst_n) begin
      u_if.valid   <= 1'b0;
      u_if.data    <= '0;
      y_if.valid   <= 1'b0;
      y_if.data    <= '0;
      obs_if.valid <= 1'b0;
      obs_if.data  <= '0;
    end else begin
      u_if.valid <= !u_gap.exists(next);
      u_if.data  <= u_gap.exists(next) ? '0 : random_group(u_amplitude);
      if (u_hist.exists(next - YDelay)) begin
        y_if.valid <= u_valid_hist[next-YDelay] && !y_gap.exists(next);
        y_if.data  <= y_of(u_hist[next-YDelay]);
      end else begin
        y_if.valid <= 1'b0;
        y_if.data  <= '0;
      end
      obs_if.valid <= obs_beat_due(next) && !obs_gap.exists(next) || obs_extra.exists(next);
      obs_if.data  <= obs_fixed ? {Lanes{obs_fixed_sample}} : random_group(obs_amplitude);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      u_hist[edge_n]         = u_if.data;
      u_valid_hist[edge_n]   = u_if.valid;
      y_hist[edge_n]         = y_if.data;
      y_valid_hist[edge_n]   = y_if.valid;
      obs_hist[edge_n]       = obs_if.data;
      obs_valid_hist[edge_n] = obs_if.valid;
    end
  end

  task automatic clear_history();
    u_hist.delete();
    u_valid_hist.delete();
    y_hist.delete();
    y_valid_hist.delete();
    obs_hist.delete();
    obs_valid_hist.delete();
    u_gap.delete();
    y_gap.delete();
    obs_gap.delete();
    obs_extra.delete();
  endtask

  function automatic sample_t stream_sample(input int stream, input longint index);
    int     beat;
    int     lane;
    group_t group;
    beat = int'(index >> 2);
    lane = int'(index & 3);
    case (stream)
      0:       group = u_hist[beat];
      1:       group = y_hist[beat];
      default: group = obs_hist[beat];
    endcase
    return group[lane];
  endfunction

  // edges not yet recorded lie past any abort and count as valid
  function automatic bit valid_at(input int stream, input int k);
    case (stream)
      0:       return u_valid_hist.exists(k) ? u_valid_hist[k] : 1'b1;
      1:       return y_valid_hist.exists(k) ? y_valid_hist[k] : 1'b1;
      default: return obs_valid_hist.exists(k) ? obs_valid_hist[k] : 1'b1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Capture model
  // ---------------------------------------------------------------------------
  int      stop_edge = -1;
  sample_t exp_buf        [3][CapDepth];

  function automatic result_t model(input capture_t c);
    result_t r;
    int      p;
    int      groups;
    int      length;
    int      words;
    int      dq;
    int      lane_offset;
    int      abort_edge;
    longint  sum;
    bit      all_valid;
    int      last;
    int      stop_done;
    int      gap_edge;
    int      obs_edge;
    int      k0;
    int      k1;
    int      rate;

    p = (c.window_log2 < 2) ? 2 : c.window_log2;
    groups = 1 << (p - 2);
    length = (c.length_k == 0) ? 1024 : (c.length_k > 16 ? 16384 : 1024 * c.length_k);
    words = length / 4;
    dq = c.loop_delay / 4;
    lane_offset = c.loop_delay % 4;
    stop_done = (stop_edge >= 0) ? stop_edge + 1 : 32'h7fffffff;

    r = '{
        reason: CAP_OK,
        trigger_edge: -1,
        done_edge: -1,
        length: 0,
        overrange_count: 0,
        window_power: -1,
        evaluated: 0,
        energy: 0,
        obs_first: 0,
        obs_lead: -1,
        obs_words: 0,
        obs_case: ObsNotReached
    };

    // trigger search
    for (int j = 0;; j++) begin
      int e;
      e = c.arm_edge + (j + 1) * groups;
      if (c.timeout != 0 && longint'(e - c.arm_edge) > c.timeout) begin
        if (stop_edge < 0 || e + 8 <= stop_edge) begin
          r.reason    = CAP_TIMEOUT;
          r.done_edge = e + 9;
          return r;
        end
        break;
      end
      if ((stop_edge >= 0 && e + 7 >= stop_edge) || e > edge_n) break;
      sum = 0;
      all_valid = 1;
      for (int k = e - groups + 1; k <= e; k++) begin
        if (!valid_at(0, k)) begin
          all_valid = 0;
        end else begin
          for (int lane = 0; lane < Lanes; lane++) begin
            longint i;
            longint q;
            i = longint'(u_hist[k][lane].i);
            q = longint'(u_hist[k][lane].q);
            sum += i * i + q * q;
          end
        end
      end
      r.window_power = sum >> p;
      r.evaluated    = 1;
      if (all_valid && r.window_power >= c.power_low && r.window_power <= c.power_high) begin
        r.trigger_edge = e;
        break;
      end
    end

    if (r.trigger_edge < 0) begin
      r.reason    = CAP_STOPPED;
      r.done_edge = stop_done;
      return r;
    end

    // u and y gaps after the trigger
    gap_edge = 32'h7fffffff;
    for (int m = 0; m < words; m++) begin
      int edge_u;
      int edge_y;
      edge_u = r.trigger_edge + ULead + m;
      edge_y = r.trigger_edge + YLead + m;
      if (!valid_at(0, edge_u) && edge_u < gap_edge) gap_edge = edge_u;
      if (!valid_at(1, edge_y) && edge_y < gap_edge) gap_edge = edge_y;
    end

    // observation beats, each miss with the edge that registers it
    obs_edge = 32'h7fffffff;
    k0 = r.trigger_edge + ObsLead + dq;
    if (c.decimation == 0) begin
      for (int m = 0; m < words; m++) begin
        if ((!valid_at(
                2, k0 + m
            ) || (lane_offset != 0 && !valid_at(
                2, k0 + m + 1
            ))) && obs_edge == 32'h7fffffff) begin
          obs_edge = k0 + m + 2;
        end
      end
      last = r.trigger_edge + ((YLead > 9 + dq) ? YLead : 9 + dq) + words + 2;
    end else begin
      rate = 1 << c.decimation;
      k1   = -1;
      for (int k = k0 - rate + 1; k <= k0 && k1 < 0; k++) begin
        if (valid_at(2, k)) k1 = k;
      end
      if (k1 < 0) begin
        obs_edge   = k0 + 2;
        r.obs_case = ObsNoFirst;
      end else begin
        r.obs_lead = k0 - k1;
        for (int k = k1 + 1; k <= k1 + words && obs_edge == 32'h7fffffff; k++) begin
          bit due;
          due = (k - k1) % rate == 0;
          if (due && !valid_at(2, k)) begin
            obs_edge   = k + 2;
            r.obs_case = ObsMissing;
          end else if (!due && valid_at(2, k)) begin
            // a beat before edge e + 7 is seen only once the trigger is known
            obs_edge   = ((k > r.trigger_edge + ObsLead) ? k : r.trigger_edge + ObsLead) + 2;
            r.obs_case = (k < r.trigger_edge + ObsLead) ? ObsExtraEarly : ObsExtra;
          end
        end
      end
      last = ((r.trigger_edge + YLead + 1 > k1 + 4) ? r.trigger_edge + YLead + 1 : k1 + 4) +
          words + 1;
    end

    // a gap wins a tie, having the smaller code
    abort_edge = (gap_edge <= obs_edge) ? gap_edge : obs_edge;
    if (abort_edge != 32'h7fffffff && abort_edge + 1 <= stop_done && abort_edge + 1 <= last) begin
      r.reason    = (gap_edge <= obs_edge) ? CAP_GAP : CAP_OBS_MISS;
      r.done_edge = abort_edge + 1;
      if (r.reason == CAP_GAP) r.obs_case = ObsNotReached;
      return r;
    end
    r.obs_case = ObsComplete;
    if (stop_done <= last) begin
      r.reason    = CAP_STOPPED;
      r.done_edge = stop_done;
      r.obs_case  = ObsNotReached;
      return r;
    end

    r.reason    = CAP_OK;
    r.done_edge = last;
    r.length    = length;
    for (int n = 0; n < length; n++) begin
      exp_buf[BUF_U][n] = stream_sample(0, 4 * longint'(r.trigger_edge + ULead) + n);
      exp_buf[BUF_Y][n] = stream_sample(1, 4 * longint'(r.trigger_edge + YLead) + n);
    end
    if (c.decimation == 0) begin
      r.obs_words = words;
      for (int n = 0; n < length; n++) begin
        exp_buf[BUF_OBS][n] =
            stream_sample(2, 4 * longint'(r.trigger_edge + ObsLead) + c.loop_delay + n);
      end
    end else begin
      r.obs_words = words / rate + 1;
      r.obs_first = 4 * (k1 - k0) - lane_offset;
      for (int t = 0; t < r.obs_words; t++) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          exp_buf[BUF_OBS][4*t+lane] = obs_hist[k1+t*rate][lane];
        end
      end
    end
    for (int n = 0; n < 4 * r.obs_words; n++) begin
      sample_t s;
      s = exp_buf[BUF_OBS][n];
      r.energy += longint'(s.i) * longint'(s.i) + longint'(s.q) * longint'(s.q);
      if ((s.i >= 0 ? int'(s.i) : -int'(s.i)) >= c.overrange ||
          (s.q >= 0 ? int'(s.q) : -int'(s.q)) >= c.overrange) begin
        r.overrange_count++;
      end
    end
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Result monitor
  // ---------------------------------------------------------------------------
  int                done_edge = -1;
  cap_reason_e       done_reason;
  int                done_length;
  int                done_overrange;
  int                done_count = 0;
  logic        [7:0] events_seen;
  longint            done_energy;
  int                done_obs_first;
  int                done_decimation;

  always @(posedge clk) begin
    if (rst_n && capctl.done) begin
      done_edge       = edge_n;
      done_reason     = capctl.reason;
      done_length     = int'(capctl.length);
      done_overrange  = int'(capctl.overrange_count);
      events_seen     = win.events;
      done_energy     = longint'(capctl.energy);
      done_obs_first  = int'(capctl.obs_first);
      done_decimation = int'(capctl.decimation);
      done_count++;
    end
  end

  // ---------------------------------------------------------------------------
  // Engine reader
  // ---------------------------------------------------------------------------
  expect_t engine_queue             [$];
  int      engine_responses = 0;
  bit      engine_data_known = 1'b1;
  int      engine_accepts = 0;
  int      engine_stalls = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      engine_queue.delete();
    end else begin
      if (caprd.req_valid && caprd.req_ready) begin
        expect_t x;
        x.due   = edge_n + 3;
        x.known = engine_data_known;
        for (int lane = 0; lane < Lanes; lane++) begin
          x.data[lane] = (caprd.req_buf == 2'd3) ? '0 :
              exp_buf[caprd.req_buf][4*int'(caprd.req_word)+lane];
        end
        if (caprd.req_buf == 2'd3) x.known = 1;
        engine_queue.push_back(x);
        engine_accepts++;
      end
      if (caprd.req_valid && !caprd.req_ready && !capctl.busy && caprd.req_buf != 2'd3) begin
        engine_stalls++;
      end
      if (caprd.rsp_valid) begin
        check(engine_queue.size() > 0, "response without request");
        if (engine_queue.size() > 0) begin
          expect_t x;
          x = engine_queue.pop_front();
          check(x.due == edge_n, $sformatf("response latency, due %0d", x.due));
          if (x.known) begin
            check(caprd.rsp_data == x.data, $sformatf(
                  "engine data %h expected %h", caprd.rsp_data, x.data));
          end
          engine_responses++;
        end
      end else if (engine_queue.size() > 0) begin
        check(engine_queue[0].due != edge_n, "missing response");
      end
    end
  end

  // drives between edges and learns of acceptance from the monitor
  task automatic engine_read(input cap_buf_e buffer, input int word);
    int start;
    start = engine_accepts;
    caprd.req_valid <= 1'b1;
    caprd.req_buf   <= buffer;
    caprd.req_word  <= CapWordWidth'(word);
    do @(negedge clk); while (engine_accepts == start);
  endtask

  // valid drops only after a burst, so one edge never sees two writes of it
  task automatic engine_idle();
    caprd.req_valid <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Window hosts
  // ---------------------------------------------------------------------------
  task automatic window_access(input int index, input bit write, input logic [15:0] addr,
                               input logic [31:0] wdata, input logic [3:0] wstrb,
                               output logic [31:0] rdata, output logic err, output int latency);
    int start;
    @(negedge clk);
    start = edge_n;
    case (index)
      0: begin
        win.req   <= 1'b1;
        win.write <= write;
        win.addr  <= addr;
        win.wdata <= wdata;
        win.wstrb <= wstrb;
      end
      1: begin
        win_u.req   <= 1'b1;
        win_u.write <= write;
        win_u.addr  <= addr;
        win_u.wdata <= wdata;
        win_u.wstrb <= wstrb;
      end
      2: begin
        win_y.req   <= 1'b1;
        win_y.write <= write;
        win_y.addr  <= addr;
        win_y.wdata <= wdata;
        win_y.wstrb <= wstrb;
      end
      default: begin
        win_obs.req   <= 1'b1;
        win_obs.write <= write;
        win_obs.addr  <= addr;
        win_obs.wdata <= wdata;
        win_obs.wstrb <= wstrb;
      end
    endcase
    @(negedge clk);
    win.req     <= 1'b0;
    win_u.req   <= 1'b0;
    win_y.req   <= 1'b0;
    win_obs.req <= 1'b0;
    forever begin
      logic ack;
      case (index)
        0: begin
          ack   = win.ack;
          rdata = win.rdata;
          err   = win.err;
        end
        1: begin
          ack   = win_u.ack;
          rdata = win_u.rdata;
          err   = win_u.err;
        end
        2: begin
          ack   = win_y.ack;
          rdata = win_y.rdata;
          err   = win_y.err;
        end
        default: begin
          ack   = win_obs.ack;
          rdata = win_obs.rdata;
          err   = win_obs.err;
        end
      endcase
      if (ack) break;
      check(edge_n - start < 20, "window ack timeout");
      if (edge_n - start >= 20) break;
      @(negedge clk);
    end
    latency = edge_n - start;
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] value);
    logic err;
    int   latency;
    window_access(0, 1'b0, addr, '0, 4'h0, value, err, latency);
    check(!err, $sformatf("register read %h failed", addr));
  endtask

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] value, input bit expect_err);
    logic [31:0] rdata;
    logic        err;
    int          latency;
    window_access(0, 1'b1, addr, value, 4'hF, rdata, err, latency);
    check(err == expect_err, $sformatf("register write %h err %0b", addr, err));
  endtask

  // ---------------------------------------------------------------------------
  // Capture sequencing
  // ---------------------------------------------------------------------------
  task automatic set_config(input capture_t c);
    cfg.cfg.cap.length_k          = 5'(c.length_k);
    cfg.cfg.cap.power_window_log2 = 4'(c.window_log2);
    cfg.cfg.cap.power_low         = 32'(c.power_low);
    cfg.cfg.cap.power_high        = 32'(c.power_high);
    cfg.cfg.cap.loop_delay        = 14'(c.loop_delay);
    cfg.cfg.cap.overrange         = 16'(c.overrange);
    cfg.cfg.cap.timeout           = 32'(c.timeout);
    cfg.cfg.cap.obs_decimation    = DecimWidth'(c.decimation);
  endtask

  // A firmware arm is taken only by an idle unit, with adaptation stopped, in
  // frozen mode and with no supervisor arm at the same edge.
  function automatic bit arm_refused(input bit unit_busy, input bit running, input bit sup_arm,
                                     input adapt_mode_e mode);
    return unit_busy || running || sup_arm || mode != MODE_FROZEN;
  endfunction

  // arms by the supervisor port, or by the control register when manual
  task automatic arm(inout capture_t c, input bit manual);
    set_config(c);
    if (manual) begin
      logic [31:0] rdata;
      logic        err;
      int          latency;
      fork
        window_access(0, 1'b1, RegControl, 32'h1, 4'h1, rdata, err, latency);
        begin
          @(negedge clk);
          c.arm_edge = edge_n;
        end
      join
      check(!err, "manual arm refused");
    end else begin
      @(negedge clk);
      capctl.arm <= 1'b1;
      c.arm_edge = edge_n;
      @(negedge clk);
      capctl.arm <= 1'b0;
    end
  endtask

  task automatic wait_done(input int limit);
    int start;
    start = done_count;
    for (int cycle = 0; cycle < limit && done_count == start; cycle++) begin
      @(posedge clk);
    end
    check(done_count != start, "capture did not end");
    @(negedge clk);
  endtask

  task automatic check_result(input capture_t c, input result_t r, input string name);
    logic [31:0] value;
    check(done_edge == r.done_edge, $sformatf(
          "%s: done at edge %0d, expected %0d", name, done_edge, r.done_edge));
    check(done_reason == r.reason, $sformatf(
          "%s: reason %0d, expected %0d", name, done_reason, r.reason));
    check(done_length == r.length, $sformatf(
          "%s: length %0d, expected %0d", name, done_length, r.length));
    check(done_overrange == r.overrange_count, $sformatf(
          "%s: overrange %0d, expected %0d", name, done_overrange, r.overrange_count));
    check(events_seen == ((r.reason == CAP_OK) ? 8'h01 : 8'h02), $sformatf(
          "%s: events %h", name, events_seen));
    reg_read(RegStatus, value);
    check(value[0] == 1'b0 && value[2] == 1'b1 && value[6:4] == 3'(r.reason), $sformatf(
          "%s: status %h", name, value));
    check(value[1] == (r.trigger_edge >= 0), $sformatf("%s: triggered bit", name));
    reg_read(RegLength, value);
    check(value == 32'(r.length), $sformatf("%s: length register %0d", name, value));
    reg_read(RegOverrange, value);
    check(value == 32'(r.overrange_count), $sformatf("%s: overrange register %0d", name, value));
    if (r.evaluated) begin
      reg_read(RegWindowPower, value);
      check(longint'(value) == r.window_power, $sformatf(
            "%s: window power %0d, expected %0d", name, value, r.window_power));
    end
    if (r.trigger_edge >= 0) begin
      reg_read(RegStartCycle, value);
      check(value == 32'(r.trigger_edge + ULead), $sformatf("%s: start cycle %0d", name, value));
    end

    // observation energy, n_0 and r
    check(done_energy == r.energy, $sformatf(
          "%s: energy %0d, expected %0d", name, done_energy, r.energy));
    check(done_obs_first == r.obs_first, $sformatf(
          "%s: n_0 %0d, expected %0d", name, done_obs_first, r.obs_first));
    check(done_decimation == c.decimation && int'(capctl.decimation) == c.decimation, $sformatf(
          "%s: decimation %0d, expected %0d", name, done_decimation, c.decimation));
    reg_read(RegStatus, value);
    check(int'(value[11:10]) == c.decimation && value[31:12] == '0 && value[9] == 1'b0, $sformatf(
          "%s: status decimation %h", name, value));
    reg_read(RegEnergyLow, value);
    check(value == r.energy[31:0], $sformatf("%s: energy low register %h", name, value));
    reg_read(RegEnergyHigh, value);
    check(value == 32'(r.energy[45:32]), $sformatf("%s: energy high register %h", name, value));
    reg_read(RegObsFirst, value);
    check(value == 32'(r.obs_first), $sformatf("%s: n_0 register %h", name, value));
  endtask

  // reads every word of the captured range through the engine port
  task automatic check_engine_all(input int length, input int obs_words);
    int start;
    start = engine_responses;
    for (int b = 0; b < 3; b++) begin
      for (int w = 0; w < ((b == BUF_OBS) ? obs_words : length / 4); w++) begin
        engine_read(cap_buf_e'(b), w);
      end
    end
    engine_idle();
    repeat (5) @(negedge clk);
    check(engine_responses - start == 2 * length / 4 + obs_words, "engine response count");
  endtask

  // every accepted request answered by the end of the test
  task automatic check_engine_drained();
    engine_idle();
    repeat (5) @(negedge clk);
    check(engine_queue.size() == 0, $sformatf(
          "engine requests without a response: %0d", engine_queue.size()));
  endtask

  task automatic check_window_samples(input int length, input int obs_words, input int count);
    for (int b = 0; b < 3; b++) begin
      int samples;
      samples = (b == BUF_OBS) ? 4 * obs_words : length;
      for (int t = 0; t < count; t++) begin
        int          n;
        logic [31:0] rdata;
        logic        err;
        int          latency;
        n = (t == 0) ? 0 : (t == 1) ? samples - 1 : int'($urandom_range(samples - 1));
        window_access(b + 1, 1'b0, 16'(4 * n), '0, 4'h0, rdata, err, latency);
        check(!err && rdata == exp_buf[b][n], $sformatf(
              "window %0d sample %0d: %h expected %h err %0b", b, n, rdata, exp_buf[b][n], err));
        check(latency == 4, $sformatf("window latency %0d", latency));
      end
    end
  endtask

  // The first window triggers at the default bounds, so e = a + N / 4. The
  // ADC phase is moved after the arm, well ahead of the first-beat window,
  // and a dropped or extra beat is placed from the first beat k_1.
  task automatic place_first_beat(input capture_t c);
    int p;
    int k1;
    p         = (c.window_log2 < 2) ? 2 : c.window_log2;
    k1        = c.arm_edge + (1 << (p - 2)) + ObsLead + c.loop_delay / 4 - c.obs_lead;
    obs_rate  = 1 << c.decimation;
    obs_phase = k1;
    if (c.drop_beat >= 0) obs_gap[k1+c.drop_beat*obs_rate] = 1;
    if (c.extra_offset != 0) obs_extra[k1+c.extra_offset] = 1;
  endtask

  // ---------------------------------------------------------------------------
  // Decimation cover points
  // ---------------------------------------------------------------------------
  covergroup decimation_group with function sample (int rate_log2, int phase, int obs_case);
    rate: coverpoint rate_log2 {
      bins full_rate = {0}; bins rate_2 = {1}; bins rate_4 = {2}; bins rate_8 = {3};
    }
    first_beat_phase: coverpoint phase {
      bins rate_2_lead_0 = {8};
      bins rate_2_lead_1 = {9};
      bins rate_4_lead_0 = {16};
      bins rate_4_lead_1 = {17};
      bins rate_4_lead_2 = {18};
      bins rate_4_lead_3 = {19};
      bins rate_8_lead_0 = {24};
      bins rate_8_lead_1 = {25};
      bins rate_8_lead_2 = {26};
      bins rate_8_lead_3 = {27};
      bins rate_8_lead_4 = {28};
      bins rate_8_lead_5 = {29};
      bins rate_8_lead_6 = {30};
      bins rate_8_lead_7 = {31};
    }
    beat_outcome: coverpoint obs_case {
      bins complete = {ObsComplete};
      bins no_first_beat = {ObsNoFirst};
      bins due_beat_missing = {ObsMissing};
      bins extra_beat = {ObsExtra};
      bins extra_before_start = {ObsExtraEarly};
    }
  endgroup

  decimation_group decimation_cover = new();
  int              obs_known = 0;

  task automatic run_capture(inout capture_t c, input bit manual, input string name,
                             input bit full_read);
    result_t r;
    int      limit;
    stop_edge = -1;
    arm(c, manual);
    if (c.decimation != 0 && c.obs_lead >= 0) place_first_beat(c);
    limit = 64 + (c.timeout != 0 ? int'(c.timeout) : 200000) + 20000;
    wait_done(limit);
    r = model(c);
    check_result(c, r, name);
    if (c.decimation != 0 && c.obs_lead >= 0 && r.obs_case != ObsNoFirst) begin
      check(r.obs_lead == c.obs_lead, $sformatf(
            "%s: first beat %0d edges ahead of k_0, placed %0d", name, r.obs_lead, c.obs_lead));
    end
    if (r.trigger_edge >= 0) begin
      decimation_cover.sample(c.decimation, (c.decimation != 0) ? 8 * c.decimation + r.obs_lead : 0,
                              (c.decimation != 0) ? int'(r.obs_case) : -1);
    end
    if (r.reason == CAP_OK) begin
      obs_known = (r.obs_words > obs_known) ? r.obs_words : obs_known;
      if (full_read) check_engine_all(r.length, obs_known);
      check_window_samples(r.length, obs_known, 6);
    end else if (r.trigger_edge >= 0) begin
      obs_known = 0;
    end
    $display("%s: r %0d reason %0d trigger %0d done %0d overrange %0d energy %0d n_0 %0d", name,
             c.decimation, r.reason, r.trigger_edge, r.done_edge, r.overrange_count, r.energy,
             r.obs_first);
    $fflush();
  endtask

  // ---------------------------------------------------------------------------
  // Idle inputs
  // ---------------------------------------------------------------------------
  initial begin
    cfg.cfg              = '0;
    cfg.cfg.sup.mode     = MODE_FROZEN;
    cfg.apply            = 1'b0;
    cfg.structure_change = 1'b0;
    cfg.drain_req        = 1'b0;
    capctl.arm           = 1'b0;
    capctl.stop          = 1'b0;
    capctl.running       = 1'b0;
    caprd.req_valid      = 1'b0;
    caprd.req_buf        = BUF_U;
    caprd.req_word       = '0;
    win.req              = 1'b0;
    win_u.req            = 1'b0;
    win_y.req            = 1'b0;
    win_obs.req          = 1'b0;
    win.write            = 1'b0;
    win_u.write          = 1'b0;
    win_y.write          = 1'b0;
    win_obs.write        = 1'b0;
    win.addr             = '0;
    win_u.addr           = '0;
    win_y.addr           = '0;
    win_obs.addr         = '0;
    win.wdata            = '0;
    win_u.wdata          = '0;
    win_y.wdata          = '0;
    win_obs.wdata        = '0;
    win.wstrb            = '0;
    win_u.wstrb          = '0;
    win_y.wstrb          = '0;
    win_obs.wstrb        = '0;
  end

  tdpd_unit_watchdog u_watchdog (.clk(clk));

endmodule
