// =============================================================================
// tdpd_cap_tb.sv : capture unit testbench
// =============================================================================

module tdpd_cap_tb;
  import tdpd_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned ULead = 72;
  localparam int unsigned YLead = 94;
  localparam int unsigned ObsLead = 7;
  localparam int unsigned YDelay = LatAct + LatOutput;

  localparam logic [15:0] RegControl = 16'h0000;
  localparam logic [15:0] RegStatus = 16'h0004;
  localparam logic [15:0] RegLength = 16'h0008;
  localparam logic [15:0] RegOverrange = 16'h000C;
  localparam logic [15:0] RegWindowPower = 16'h0010;
  localparam logic [15:0] RegStartCycle = 16'h0014;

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
  int     u_amplitude = 1000;
  int     obs_amplitude = 20000;
  bit     u_gap                 [int];
  bit     y_gap                 [int];
  bit     obs_gap               [int];
  group_t u_hist                [int];
  bit     u_valid_hist          [int];
  group_t y_hist                [int];
  bit     y_valid_hist          [int];
  group_t obs_hist              [int];
  bit     obs_valid_hist        [int];

  function automatic logic signed [15:0] random_component(input int amplitude);
    int value;
    value = int'($urandom_range(2 * amplitude)) - amplitude;
    if (value > 32767) value = 32767;
    if (value < -32768) value = -32768;
    return 16'(value);
  endfunction

  function automatic group_t random_group(input int amplitude);
    group_t group;
    for (int lane = 0; lane < Lanes; lane++) begin
      group[lane].i = random_component(amplitude);
      group[lane].q = random_component(amplitude);
    end
    return group;
  endfunction

  // y is a fixed remap of u, delayed as the actuator would
  function automatic group_t y_of(input group_t u);
    group_t y;
    for (int lane = 0; lane < Lanes; lane++) begin
      y[lane].i = u[lane].q;
      y[lane].q = ~u[lane].i;
    end
    return y;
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
      obs_if.valid <= !obs_gap.exists(next);
      obs_if.data  <= random_group(obs_amplitude);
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
  typedef struct {
    int     arm_edge;
    int     length_k;
    int     window_log2;
    longint power_low;
    longint power_high;
    int     loop_delay;
    int     overrange;
    longint timeout;
  } capture_t;

  int stop_edge = -1;

  typedef struct {
    cap_reason_e reason;
    int          trigger_edge;
    int          done_edge;
    int          length;
    int          overrange_count;
    longint      window_power;
    bit          evaluated;
  } result_t;

  sample_t exp_buf        [3][CapDepth];
  int      exp_length = 0;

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
        evaluated: 0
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

    // aborts after the trigger, in edge order
    abort_edge = 32'h7fffffff;
    for (int m = 0; m < words; m++) begin
      int edge_u;
      int edge_y;
      int edge_obs;
      edge_u   = r.trigger_edge + ULead + m;
      edge_y   = r.trigger_edge + YLead + m;
      edge_obs = r.trigger_edge + 9 + dq + m;
      if (!valid_at(0, edge_u) && edge_u < abort_edge) begin
        abort_edge = edge_u;
        r.reason   = CAP_GAP;
      end
      if (!valid_at(1, edge_y) && edge_y < abort_edge) begin
        abort_edge = edge_y;
        r.reason   = CAP_GAP;
      end
      if ((!valid_at(
              2, r.trigger_edge + ObsLead + dq + m
          ) || (lane_offset != 0 && !valid_at(
              2, r.trigger_edge + ObsLead + dq + m + 1
          ))) && edge_obs < abort_edge) begin
        abort_edge = edge_obs;
        r.reason   = CAP_OBS_MISS;
      end
    end
    last = r.trigger_edge + ((YLead > 9 + dq) ? YLead : 9 + dq) + words + 2;
    if (abort_edge != 32'h7fffffff && abort_edge + 1 <= stop_done && abort_edge + 1 <= last) begin
      r.done_edge = abort_edge + 1;
      return r;
    end
    if (stop_done <= last) begin
      r.reason    = CAP_STOPPED;
      r.done_edge = stop_done;
      return r;
    end

    r.reason    = CAP_OK;
    r.done_edge = last;
    r.length    = length;
    for (int n = 0; n < length; n++) begin
      sample_t s;
      exp_buf[BUF_U][n] = stream_sample(0, 4 * longint'(r.trigger_edge + ULead) + n);
      exp_buf[BUF_Y][n] = stream_sample(1, 4 * longint'(r.trigger_edge + YLead) + n);
      s = stream_sample(2, 4 * longint'(r.trigger_edge + ObsLead) + c.loop_delay + n);
      exp_buf[BUF_OBS][n] = s;
      if ((s.i >= 0 ? int'(s.i) : -int'(s.i)) >= c.overrange ||
          (s.q >= 0 ? int'(s.q) : -int'(s.q)) >= c.overrange) begin
        r.overrange_count++;
      end
    end
    exp_length = length;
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

  always @(posedge clk) begin
    if (rst_n && capctl.done) begin
      done_edge      = edge_n;
      done_reason    = capctl.reason;
      done_length    = int'(capctl.length);
      done_overrange = int'(capctl.overrange_count);
      events_seen    = win.events;
      done_count++;
    end
  end

  // ---------------------------------------------------------------------------
  // Engine reader
  // ---------------------------------------------------------------------------
  typedef struct {
    int     due;
    group_t data;
    bit     known;
  } expect_t;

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
  endtask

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
    if (r.reason == CAP_OK) begin
      reg_read(RegStartCycle, value);
      check(value == 32'(r.trigger_edge + ULead), $sformatf("%s: start cycle %0d", name, value));
    end
  endtask

  // reads every word of the captured range through the engine port
  task automatic check_engine_all(input int length);
    int start;
    start = engine_responses;
    for (int b = 0; b < 3; b++) begin
      for (int w = 0; w < length / 4; w++) begin
        engine_read(cap_buf_e'(b), w);
      end
    end
    engine_idle();
    repeat (5) @(negedge clk);
    check(engine_responses - start == 3 * length / 4, "engine response count");
  endtask

  task automatic check_window_samples(input int length, input int count);
    for (int b = 0; b < 3; b++) begin
      for (int t = 0; t < count; t++) begin
        int          n;
        logic [31:0] rdata;
        logic        err;
        int          latency;
        n = (t == 0) ? 0 : (t == 1) ? length - 1 : int'($urandom_range(length - 1));
        window_access(b + 1, 1'b0, 16'(4 * n), '0, 4'h0, rdata, err, latency);
        check(!err && rdata == exp_buf[b][n], $sformatf(
              "window %0d sample %0d: %h expected %h err %0b", b, n, rdata, exp_buf[b][n], err));
        check(latency == 4, $sformatf("window latency %0d", latency));
      end
    end
  endtask

  task automatic run_capture(inout capture_t c, input bit manual, input string name,
                             input bit full_read);
    result_t r;
    int      limit;
    stop_edge = -1;
    arm(c, manual);
    limit = 64 + (c.timeout != 0 ? int'(c.timeout) : 200000) + 20000;
    wait_done(limit);
    r = model(c);
    check_result(c, r, name);
    if (r.reason == CAP_OK) begin
      if (full_read) check_engine_all(r.length);
      check_window_samples(r.length, 6);
    end
    $display("%s: reason %0d trigger %0d done %0d overrange %0d", name, r.reason, r.trigger_edge,
             r.done_edge, r.overrange_count);
    $fflush();
  endtask

  function automatic capture_t default_capture();
    capture_t c;
    c.arm_edge    = 0;
    c.length_k    = 1;
    c.window_log2 = 6;
    c.power_low   = 0;
    c.power_high  = 64'hFFFF_FFFF;
    c.loop_delay  = 260;
    c.overrange   = 32767;
    c.timeout     = 0;
    return c;
  endfunction

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(negedge clk);
    clear_history();
    rst_n <= 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_basic();
    capture_t c;
    c = default_capture();
    c.length_k = 2;
    run_capture(c, 1'b0, "basic", 1'b1);
    for (int d = 0; d < 4; d++) begin
      c = default_capture();
      c.loop_delay = (d == 0) ? 0 : (d == 1) ? 261 : (d == 2) ? 3 : 1000 + d;
      c.window_log2 = 2 + 3 * d;
      run_capture(c, 1'b1, $sformatf("delay %0d", c.loop_delay), 1'b1);
    end
  endtask

  task automatic test_long();
    capture_t c;
    c = default_capture();
    c.length_k    = 16;
    c.loop_delay  = 16383;
    c.window_log2 = 15;
    run_capture(c, 1'b0, "full length", 1'b1);
  endtask

  // low power first, then a burst the window must find
  task automatic test_trigger_level();
    capture_t c;
    c = default_capture();
    c.window_log2 = 8;
    c.power_low = 4_000_000;
    c.power_high = 400_000_000;
    u_amplitude = 300;
    fork
      begin
        repeat (700) @(negedge clk);
        u_amplitude = 8000;
      end
      run_capture(c, 1'b0, "power level", 1'b0);
    join
    u_amplitude = 1000;

    // a gap inside every window until the gaps stop
    c = default_capture();
    c.window_log2 = 4;
    for (int k = 0; k < 400; k += 3) u_gap[edge_n+k] = 1;
    run_capture(c, 1'b0, "gap blocks trigger", 1'b0);
  endtask

  task automatic test_aborts();
    capture_t c;

    c = default_capture();
    c.length_k = 4;
    u_gap[edge_n+400] = 1;
    run_capture(c, 1'b0, "u gap", 1'b0);

    c = default_capture();
    y_gap[edge_n+300] = 1;
    run_capture(c, 1'b0, "y gap", 1'b0);

    c = default_capture();
    c.loop_delay = 2001;
    obs_gap[edge_n+700] = 1;
    run_capture(c, 1'b0, "observation miss", 1'b0);

    c = default_capture();
    c.power_low  = 64'hF000_0000;
    c.timeout    = 1000;
    run_capture(c, 1'b0, "timeout", 1'b0);

    c = default_capture();
    c.power_low  = 64'hF000_0000;
    c.timeout    = 3;
    c.window_log2 = 2;
    run_capture(c, 1'b1, "timeout short", 1'b0);

    // stop while waiting and while writing
    for (int t = 0; t < 3; t++) begin
      c = default_capture();
      if (t == 0) c.power_low = 64'hF000_0000;
      fork
        run_capture(c, t == 2, $sformatf("stop %0d", t), 1'b0);
        begin
          repeat (t == 0 ? 50 : 200) @(negedge clk);
          if (t == 2) begin
            logic [31:0] rdata;
            logic        err;
            int          latency;
            stop_edge = edge_n + 1;
            window_access(0, 1'b1, RegControl, 32'h2, 4'h1, rdata, err, latency);
            check(!err, "stop write");
          end else begin
            capctl.stop <= 1'b1;
            stop_edge = edge_n;
            @(negedge clk);
            capctl.stop <= 1'b0;
          end
        end
      join
    end
  endtask

  task automatic test_overrange();
    capture_t c;
    c = default_capture();
    c.overrange = 19000;
    obs_amplitude = 21000;
    run_capture(c, 1'b0, "overrange", 1'b0);
    c.overrange = 0;
    run_capture(c, 1'b0, "overrange zero", 1'b0);
    obs_amplitude = 32768;
    c.overrange   = 32768;
    run_capture(c, 1'b0, "overrange full", 1'b0);
    obs_amplitude = 20000;
  endtask

  // the engine streams one buffer while the window reads the same buffer
  task automatic test_arbitration();
    capture_t c;
    int       max_latency = 0;
    int       stalls;
    c = default_capture();
    c.length_k = 2;
    run_capture(c, 1'b0, "arbitration capture", 1'b0);
    stalls = engine_stalls;
    fork
      begin
        for (int pass = 0; pass < 2; pass++) begin
          for (int w = 0; w < 512; w++) begin
            engine_read(BUF_U, w);
          end
        end
        engine_idle();
      end
      begin
        for (int t = 0; t < 100; t++) begin
          int          n;
          logic [31:0] rdata;
          logic        err;
          int          latency;
          n = int'($urandom_range(2047));
          window_access(1, 1'b0, 16'(4 * n), '0, 4'h0, rdata, err, latency);
          check(!err && rdata == exp_buf[BUF_U][n], "contended window read");
          check(latency == 4 || latency == 5, $sformatf("contended window latency %0d", latency));
          if (latency > max_latency) max_latency = latency;
        end
      end
    join
    check(engine_stalls - stalls >= 50, $sformatf("engine stalled %0d times", engine_stalls - stalls
          ));
    engine_read(cap_buf_e'(2'd3), 0);
    engine_idle();
    repeat (5) @(negedge clk);
  endtask

  task automatic test_refusals();
    capture_t        c;
    logic     [31:0] rdata;
    logic            err;
    int              latency;

    // writes to buffers are refused
    window_access(1, 1'b1, 16'h0010, 32'h1234, 4'hF, rdata, err, latency);
    check(err && latency == 1, "buffer write not refused");
    reg_write(RegStatus, 32'h0, 1'b1);
    window_access(0, 1'b0, 16'h0040, '0, 4'h0, rdata, err, latency);
    check(err, "unmapped register read");

    // manual arm only while frozen
    cfg.cfg.sup.mode = MODE_LEARN;
    reg_write(RegControl, 32'h1, 1'b1);
    cfg.cfg.sup.mode = MODE_FROZEN;

    // reads and arms during a capture
    c = default_capture();
    c.power_low = 64'hF000_0000;
    arm(c, 1'b0);
    repeat (3) @(negedge clk);
    window_access(3, 1'b0, 16'h0000, '0, 4'h0, rdata, err, latency);
    check(err && latency == 1 && rdata == '0, "read during capture not refused");
    reg_write(RegControl, 32'h1, 1'b1);
    reg_read(RegStatus, rdata);
    check(rdata[0] == 1'b1, "busy bit");
    check(caprd.req_ready == 1'b0, "engine ready while busy");
    reg_write(RegControl, 32'h2, 1'b0);
    wait_done(100);
    check(done_reason == CAP_STOPPED, "stop after refusals");
    reg_write(RegControl, 32'h2, 1'b0);
  endtask

  // reset while writing, then accesses in the first cycle after reset
  task automatic test_reset();
    capture_t        c;
    logic     [31:0] rdata;
    logic            err;
    int              latency;
    int              count;
    int              count_accepts;
    c = default_capture();
    c.length_k = 8;
    arm(c, 1'b0);
    repeat (300) @(negedge clk);
    check(capctl.busy, "busy before reset");
    count = done_count;
    rst_n <= 1'b0;
    caprd.req_valid <= 1'b1;
    caprd.req_buf <= BUF_U;
    caprd.req_word <= '0;
    repeat (3) @(negedge clk);
    check(!capctl.busy && !obs_ready && !caprd.req_ready, "outputs in reset");
    count_accepts = engine_accepts;
    clear_history();
    engine_data_known = 1'b0;

    // a window read and an engine request both sampled by edge 0
    rst_n       <= 1'b1;
    win_u.req   <= 1'b1;
    win_u.write <= 1'b0;
    win_u.addr  <= '0;
    check(!obs_ready && !caprd.req_ready, "ready in the cycle before edge 0");
    latency = 0;
    do begin
      @(negedge clk);
      latency++;
      if (latency == 1) begin
        win_u.req <= 1'b0;
        check(obs_ready && caprd.req_ready, "ready after edge 0");
        check(engine_accepts == count_accepts, "engine request taken at edge 0");
      end
      if (latency == 2) begin
        caprd.req_valid <= 1'b0;
        check(engine_accepts == count_accepts + 1, "engine request not taken at edge 1");
      end
    end while (!win_u.ack && latency < 20);
    err = win_u.err;
    repeat (4) @(negedge clk);
    engine_data_known = 1'b1;
    // the engine request held through reset wins the first tie
    $display("first-cycle window read latency %0d", latency);
    check(!err && latency == 5, $sformatf(
          "first-cycle window read err %0b latency %0d", err, latency));
    window_access(0, 1'b0, RegStatus, '0, 4'h0, rdata, err, latency);
    check(!err && rdata == '0, "status after reset");
    check(done_count == count, "done pulse across reset");
    c = default_capture();
    run_capture(c, 1'b0, "after reset", 1'b1);
  endtask

  task automatic test_random(input int runs);
    for (int t = 0; t < runs; t++) begin
      capture_t c;
      c             = default_capture();
      c.length_k    = int'($urandom_range(4, 0));
      c.window_log2 = int'($urandom_range(9, 0));
      c.loop_delay  = int'($urandom_range(3000));
      c.overrange   = int'($urandom_range(32768, 15000));
      u_amplitude   = int'($urandom_range(3000, 200));
      // band around the expected mean 2 A^2 / 3, so some windows fall outside
      c.power_low   = longint'(u_amplitude) * u_amplitude * $urandom_range(66, 40) / 100;
      c.power_high  = longint'(u_amplitude) * u_amplitude * $urandom_range(90, 67) / 100;
      c.timeout     = $urandom_range(20000, 200);
      run_capture(c, t % 2 == 1, $sformatf("random %0d", t), 1'b1);
    end
    u_amplitude = 1000;
  endtask

  initial begin
    cfg.cfg              = '0;
    cfg.cfg.sup.mode     = MODE_FROZEN;
    cfg.apply            = 1'b0;
    cfg.structure_change = 1'b0;
    cfg.drain_req        = 1'b0;
    capctl.arm           = 1'b0;
    capctl.stop          = 1'b0;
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

    repeat (5) @(negedge clk);
    rst_n <= 1'b1;
    repeat (30) @(negedge clk);

    test_basic();
    test_trigger_level();
    test_aborts();
    test_overrange();
    test_arbitration();
    test_refusals();
    test_reset();
    test_random(6);
    test_long();

    $display("tdpd_cap_tb: %0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("1 passed, 0 failed");
    end else begin
      $display("0 passed, 1 failed");
      $error("tdpd_cap_tb failed");
    end
    $finish;
  end

  tdpd_unit_watchdog u_watchdog (.clk(clk));

endmodule
