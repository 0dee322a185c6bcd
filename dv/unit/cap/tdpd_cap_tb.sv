// =============================================================================
// tdpd_cap_tb.sv : capture unit testbench
// =============================================================================

module tdpd_cap_tb;
  import tdpd_pkg::*;
  import tdpd_cap_tb_pkg::*;

  tdpd_cap_env env ();

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_basic();
    capture_t c;
    c = default_capture();
    c.length_k = 2;
    env.run_capture(c, 1'b0, "basic", 1'b1);
    for (int d = 0; d < 4; d++) begin
      c = default_capture();
      c.loop_delay = (d == 0) ? 0 : (d == 1) ? 261 : (d == 2) ? 3 : 1000 + d;
      c.window_log2 = 2 + 3 * d;
      env.run_capture(c, 1'b1, $sformatf("delay %0d", c.loop_delay), 1'b1);
    end
  endtask

  task automatic test_long();
    capture_t c;
    c = default_capture();
    c.length_k    = 16;
    c.loop_delay  = 16383;
    c.window_log2 = 15;
    env.run_capture(c, 1'b0, "full length", 1'b1);
  endtask

  // low power first, then a burst the window must find
  task automatic test_trigger_level();
    capture_t c;
    c = default_capture();
    c.window_log2 = 8;
    c.power_low = 4_000_000;
    c.power_high = 400_000_000;
    env.u_amplitude = 300;
    fork
      begin
        repeat (700) @(negedge env.clk);
        env.u_amplitude = 8000;
      end
      env.run_capture(c, 1'b0, "power level", 1'b0);
    join
    env.u_amplitude = 1000;

    // a gap inside every window until the gaps stop
    c = default_capture();
    c.window_log2 = 4;
    for (int k = 0; k < 400; k += 3) env.u_gap[env.edge_n+k] = 1;
    env.run_capture(c, 1'b0, "gap blocks trigger", 1'b0);
  endtask

  task automatic test_aborts();
    capture_t c;

    c = default_capture();
    c.length_k = 4;
    env.u_gap[env.edge_n+400] = 1;
    env.run_capture(c, 1'b0, "u gap", 1'b0);

    c = default_capture();
    env.y_gap[env.edge_n+300] = 1;
    env.run_capture(c, 1'b0, "y gap", 1'b0);

    c = default_capture();
    c.loop_delay = 2001;
    env.obs_gap[env.edge_n+700] = 1;
    env.run_capture(c, 1'b0, "observation miss", 1'b0);

    c = default_capture();
    c.power_low  = 64'hF000_0000;
    c.timeout    = 1000;
    env.run_capture(c, 1'b0, "timeout", 1'b0);

    c = default_capture();
    c.power_low  = 64'hF000_0000;
    c.timeout    = 3;
    c.window_log2 = 2;
    env.run_capture(c, 1'b1, "timeout short", 1'b0);

    // stop while waiting and while writing
    for (int t = 0; t < 3; t++) begin
      c = default_capture();
      if (t == 0) c.power_low = 64'hF000_0000;
      fork
        env.run_capture(c, t == 2, $sformatf("stop %0d", t), 1'b0);
        begin
          repeat (t == 0 ? 50 : 200) @(negedge env.clk);
          if (t == 2) begin
            logic [31:0] rdata;
            logic        err;
            int          latency;
            env.stop_edge = env.edge_n + 1;
            env.window_access(0, 1'b1, RegControl, 32'h2, 4'h1, rdata, err, latency);
            env.check(!err, "stop write");
          end else begin
            env.capctl.stop <= 1'b1;
            env.stop_edge = env.edge_n;
            @(negedge env.clk);
            env.capctl.stop <= 1'b0;
          end
        end
      join
    end

    // stop after the trigger and before u(0), which still sets the start cycle
    c = default_capture();
    fork
      env.run_capture(c, 1'b0, "stop before u(0)", 1'b0);
      begin
        repeat (40) @(negedge env.clk);
        env.capctl.stop <= 1'b1;
        env.stop_edge = env.edge_n;
        @(negedge env.clk);
        env.capctl.stop <= 1'b0;
      end
    join
  endtask

  task automatic test_overrange();
    capture_t c;
    c = default_capture();
    c.overrange = 19000;
    env.obs_amplitude = 21000;
    env.run_capture(c, 1'b0, "overrange", 1'b0);
    c.overrange = 0;
    env.run_capture(c, 1'b0, "overrange zero", 1'b0);
    env.obs_amplitude = 32768;
    c.overrange = 32768;
    env.run_capture(c, 1'b0, "overrange full", 1'b0);
    env.obs_amplitude = 20000;
  endtask

  // the engine streams one buffer while the window reads the same buffer
  task automatic test_arbitration();
    capture_t c;
    int       max_latency = 0;
    int       stalls;
    c = default_capture();
    c.length_k = 2;
    env.run_capture(c, 1'b0, "arbitration capture", 1'b0);
    stalls = env.engine_stalls;
    fork
      begin
        for (int pass = 0; pass < 2; pass++) begin
          for (int w = 0; w < 512; w++) begin
            env.engine_read(BUF_U, w);
          end
        end
        env.engine_idle();
      end
      begin
        for (int t = 0; t < 100; t++) begin
          int          n;
          logic [31:0] rdata;
          logic        err;
          int          latency;
          n = int'($urandom_range(2047));
          env.window_access(1, 1'b0, 16'(4 * n), '0, 4'h0, rdata, err, latency);
          env.check(!err && rdata == env.exp_buf[BUF_U][n], "contended window read");
          env.check(latency == 4 || latency == 5, $sformatf("contended window latency %0d", latency
                    ));
          if (latency > max_latency) max_latency = latency;
        end
      end
    join
    env.check(env.engine_stalls - stalls >= 50, $sformatf(
              "engine stalled %0d times", env.engine_stalls - stalls));
    env.engine_read(cap_buf_e'(2'd3), 0);
    env.engine_idle();
    repeat (5) @(negedge env.clk);
  endtask

  task automatic test_refusals();
    capture_t        c;
    logic     [31:0] rdata;
    logic            err;
    int              latency;

    // writes to buffers are refused
    env.window_access(1, 1'b1, 16'h0010, 32'h1234, 4'hF, rdata, err, latency);
    env.check(err && latency == 1, "buffer write not refused");
    env.reg_write(RegStatus, 32'h0, 1'b1);
    env.window_access(0, 1'b0, 16'h0040, '0, 4'h0, rdata, err, latency);
    env.check(err, "unmapped register read");

    // manual arm only while frozen
    env.cfg.cfg.sup.mode = MODE_LEARN;
    env.reg_write(RegControl, 32'h1, env.arm_refused(1'b0, 1'b0, 1'b0, MODE_LEARN));
    env.cfg.cfg.sup.mode = MODE_FROZEN;

    // reads and arms during a capture
    c = default_capture();
    c.power_low = 64'hF000_0000;
    env.arm(c, 1'b0);
    repeat (3) @(negedge env.clk);
    env.window_access(3, 1'b0, 16'h0000, '0, 4'h0, rdata, err, latency);
    env.check(err && latency == 1 && rdata == '0, "read during capture not refused");
    env.reg_write(RegControl, 32'h1, env.arm_refused(1'b1, 1'b0, 1'b0, MODE_FROZEN));
    env.reg_read(RegStatus, rdata);
    env.check(rdata[0] == 1'b1, "busy bit");
    env.check(env.caprd.req_ready == 1'b0, "engine ready while busy");
    env.reg_write(RegControl, 32'h2, 1'b0);
    env.wait_done(100);
    env.check(env.done_reason == CAP_STOPPED, "stop after refusals");
    env.reg_write(RegControl, 32'h2, 1'b0);
  endtask

  // While adaptation runs the supervisor owns the unit, so firmware arms are
  // refused in every mode and the buffers keep the supervisor's capture.
  task automatic test_ownership();
    capture_t        c;
    logic     [31:0] status;
    int              count;

    // an idle unit refuses a firmware arm in every mode while adaptation runs
    env.capctl.running = 1'b1;
    for (int m = 0; m < 3; m++) begin
      env.cfg.cfg.sup.mode = adapt_mode_e'(m);
      count = env.done_count;
      env.reg_write(RegControl, 32'h1, env.arm_refused(1'b0, 1'b1, 1'b0, adapt_mode_e'(m)));
      repeat (4) @(negedge env.clk);
      env.reg_read(RegStatus, status);
      env.check(status[0] == 1'b0 && env.done_count == count, $sformatf(
                "firmware arm taken in mode %0d while adaptation runs", m));
    end
    env.cfg.cfg.sup.mode = MODE_FROZEN;

    // the supervisor arms while running, and a firmware arm during its capture
    // or after its end is refused
    c = default_capture();
    c.length_k = 1;
    fork
      env.run_capture(c, 1'b0, "supervisor capture while running", 1'b1);
      begin
        repeat (20) @(negedge env.clk);
        env.reg_write(RegControl, 32'h1, env.arm_refused(1'b1, 1'b1, 1'b0, MODE_FROZEN));
      end
    join
    count = env.done_count;
    env.reg_write(RegControl, 32'h1, env.arm_refused(1'b0, 1'b1, 1'b0, MODE_FROZEN));
    repeat (300) @(negedge env.clk);
    env.reg_read(RegStatus, status);
    env.check(status[0] == 1'b0 && status[2] == 1'b1 && status[8] == 1'b0 &&
              env.done_count == count, $sformatf(
              "supervisor capture not kept after a refused arm, status %h", status));
    env.check_window_samples(1024, env.obs_known, 32);

    // with adaptation stopped, a firmware capture is taken again
    env.capctl.running = 1'b0;
    c = default_capture();
    c.length_k = 1;
    env.run_capture(c, 1'b1, "firmware capture after adaptation stops", 1'b1);
    env.reg_read(RegStatus, status);
    env.check(status[8] == 1'b1, "firmware capture not marked manual");

    // a firmware capture that is busy when adaptation starts is left to end
    c = default_capture();
    c.length_k = 1;
    fork
      env.run_capture(c, 1'b1, "firmware capture across a start", 1'b1);
      begin
        repeat (10) @(negedge env.clk);
        env.capctl.running <= 1'b1;
      end
    join
    env.reg_read(RegStatus, status);
    env.check(status[8] == 1'b1, "firmware capture across a start not marked manual");

    // the supervisor's first arm after it is taken and overwrites the buffers
    c = default_capture();
    c.length_k = 2;
    env.run_capture(c, 1'b0, "supervisor capture after the firmware capture", 1'b1);
    env.capctl.running = 1'b0;

    // a firmware arm at the edge of a supervisor arm is refused
    c = default_capture();
    fork
      env.run_capture(c, 1'b0, "supervisor arm at the edge of a firmware arm", 1'b0);
      env.reg_write(RegControl, 32'h1, env.arm_refused(1'b0, 1'b0, 1'b1, MODE_FROZEN));
    join
    env.reg_read(RegStatus, status);
    env.check(status[8] == 1'b0, "firmware arm taken with a supervisor arm");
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
    c.decimation = 1;
    env.obs_rate = 2;
    env.arm(c, 1'b0);
    repeat (300) @(negedge env.clk);
    env.check(env.capctl.decimation == 2'd1, "r before reset");
    env.check(env.capctl.busy, "busy before reset");
    count = env.done_count;
    env.rst_n <= 1'b0;
    env.caprd.req_valid <= 1'b1;
    env.caprd.req_buf <= BUF_U;
    env.caprd.req_word <= '0;
    repeat (3) @(negedge env.clk);
    env.check(!env.capctl.busy && !env.obs_ready && !env.caprd.req_ready, "outputs in reset");
    count_accepts = env.engine_accepts;
    env.clear_history();
    env.engine_data_known = 1'b0;
    env.obs_known = 0;
    env.obs_rate = 1;

    // a window read and an engine request both sampled by edge 0
    env.rst_n       <= 1'b1;
    env.win_u.req   <= 1'b1;
    env.win_u.write <= 1'b0;
    env.win_u.addr  <= '0;
    env.check(!env.obs_ready && !env.caprd.req_ready, "ready in the cycle before edge 0");
    latency = 0;
    do begin
      @(negedge env.clk);
      latency++;
      if (latency == 1) begin
        env.win_u.req <= 1'b0;
        env.check(env.obs_ready && env.caprd.req_ready, "ready after edge 0");
        env.check(env.engine_accepts == count_accepts, "engine request taken at edge 0");
      end
      if (latency == 2) begin
        env.caprd.req_valid <= 1'b0;
        env.check(env.engine_accepts == count_accepts + 1, "engine request not taken at edge 1");
      end
    end while (!env.win_u.ack && latency < 20);
    err = env.win_u.err;
    repeat (4) @(negedge env.clk);
    env.engine_data_known = 1'b1;
    // the engine request held through reset wins the first tie
    $display("first-cycle window read latency %0d", latency);
    env.check(!err && latency == 5, $sformatf(
              "first-cycle window read err %0b latency %0d", err, latency));
    env.window_access(0, 1'b0, RegStatus, '0, 4'h0, rdata, err, latency);
    env.check(!err && rdata == '0 && env.capctl.decimation == '0, "status after reset");
    env.check(env.done_count == count, "done pulse across reset");
    c = default_capture();
    env.run_capture(c, 1'b0, "after reset", 1'b1);
  endtask

  // one reset edge with the unit idle and the read port ready
  task automatic test_idle_reset();
    repeat (10) @(negedge env.clk);
    env.check(!env.capctl.busy && env.caprd.req_ready, "engine ready while idle");
    env.rst_n <= 1'b0;
    @(negedge env.clk);
    env.clear_history();
    env.rst_n <= 1'b1;
    repeat (30) @(negedge env.clk);
  endtask

  task automatic test_random(input int runs);
    for (int t = 0; t < runs; t++) begin
      capture_t c;
      c               = default_capture();
      c.length_k      = int'($urandom_range(4, 0));
      c.window_log2   = int'($urandom_range(9, 0));
      c.loop_delay    = int'($urandom_range(3000));
      c.overrange     = int'($urandom_range(32768, 15000));
      env.u_amplitude = int'($urandom_range(3000, 200));
      // band around the expected mean 2 A^2 / 3, so some windows fall outside
      c.power_low     = longint'(env.u_amplitude) * env.u_amplitude * $urandom_range(66, 40) / 100;
      c.power_high    = longint'(env.u_amplitude) * env.u_amplitude * $urandom_range(90, 67) / 100;
      c.timeout       = $urandom_range(20000, 200);
      env.run_capture(c, t % 2 == 1, $sformatf("random %0d", t), 1'b1);
    end
    env.u_amplitude = 1000;
  endtask

  // ---------------------------------------------------------------------------
  // Decimated observation
  // ---------------------------------------------------------------------------
  // The first beat at each edge of the window, once with the window before
  // the trigger is known (D below 4) and once long after it.
  task automatic test_decimated_phases();
    capture_t c;
    for (int d = 1; d <= 3; d++) begin
      for (int lead = 0; lead < (1 << d); lead++) begin
        for (int pass = 0; pass < 2; pass++) begin
          c            = default_capture();
          c.decimation = d;
          c.obs_lead   = lead;
          c.loop_delay = (pass == 0) ? lead % 4 : 1000 + 4 * lead + (3 - lead % 4);
          c.length_k   = pass + 1;
          env.run_capture(c, 1'b0, $sformatf(
                          "rate %0d lead %0d delay %0d", 1 << d, lead, c.loop_delay),
                          pass == 1 || lead == 0);
        end
      end
    end
    env.obs_rate = 1;
  endtask

  task automatic test_decimated_aborts();
    capture_t c;

    // the beat of the window is missing and the next comes one edge after it
    c            = default_capture();
    c.decimation = 2;
    c.loop_delay = 301;
    c.obs_lead   = 3;
    c.drop_beat  = 0;
    env.run_capture(c, 1'b0, "no beat in the window", 1'b0);

    // a link that delivers nothing
    c            = default_capture();
    c.decimation = 2;
    env.obs_rate = 4;
    env.obs_mute = 1'b1;
    env.run_capture(c, 1'b0, "no beat at all", 1'b0);
    env.obs_mute = 1'b0;

    // a full-rate ADC with the capture at R = 4
    c            = default_capture();
    c.decimation = 2;
    env.obs_rate = 1;
    env.run_capture(c, 1'b0, "full-rate ADC at R = 4", 1'b0);

    c            = default_capture();
    c.decimation = 2;
    c.loop_delay = 262;
    c.obs_lead   = 1;
    c.drop_beat  = 20;
    env.run_capture(c, 1'b0, "missing beat", 1'b0);

    c              = default_capture();
    c.decimation   = 2;
    c.loop_delay   = 262;
    c.obs_lead     = 2;
    c.extra_offset = 4 * 20 - 1;
    env.run_capture(c, 1'b0, "early beat", 1'b0);

    c              = default_capture();
    c.decimation   = 2;
    c.loop_delay   = 262;
    c.obs_lead     = 0;
    c.extra_offset = 4 * 20 + 1;
    env.run_capture(c, 1'b0, "late beat", 1'b0);

    // the last due beat missing, then a beat after the last one, which is not checked
    c            = default_capture();
    c.decimation = 2;
    c.loop_delay = 40;
    c.obs_lead   = 1;
    c.drop_beat  = 64;
    env.run_capture(c, 1'b0, "last beat missing", 1'b0);
    c              = default_capture();
    c.decimation   = 2;
    c.loop_delay   = 40;
    c.obs_lead     = 1;
    c.extra_offset = 257;
    env.run_capture(c, 1'b0, "beat after the last", 1'b1);

    // faults among the beats that arrive before the trigger is known
    c              = default_capture();
    c.decimation   = 3;
    c.loop_delay   = 0;
    c.obs_lead     = 6;
    c.extra_offset = 2;
    env.run_capture(c, 1'b0, "second beat before the trigger", 1'b0);
    c              = default_capture();
    c.decimation   = 3;
    c.loop_delay   = 2;
    c.obs_lead     = 5;
    c.extra_offset = 5;
    env.run_capture(c, 1'b0, "extra beat at e + 7", 1'b0);
    c            = default_capture();
    c.decimation = 3;
    c.loop_delay = 3;
    c.obs_lead   = 7;
    c.drop_beat  = 1;
    env.run_capture(c, 1'b0, "first due beat missing", 1'b0);

    // a stop and a u gap while the beats are written
    c            = default_capture();
    c.decimation = 2;
    c.obs_lead   = 2;
    fork
      env.run_capture(c, 1'b0, "stop at R = 4", 1'b0);
      begin
        repeat (150) @(negedge env.clk);
        env.capctl.stop <= 1'b1;
        env.stop_edge = env.edge_n;
        @(negedge env.clk);
        env.capctl.stop <= 1'b0;
      end
    join
    c                         = default_capture();
    c.decimation              = 1;
    c.obs_lead                = 1;
    env.u_gap[env.edge_n+200] = 1;
    env.run_capture(c, 1'b0, "u gap at R = 2", 1'b0);
    env.obs_rate = 1;
  endtask

  task automatic test_decimated_overrange();
    capture_t c;
    c                 = default_capture();
    c.decimation      = 2;
    c.obs_lead        = 1;
    c.overrange       = 19000;
    c.length_k        = 3;
    env.obs_amplitude = 21000;
    env.run_capture(c, 1'b0, "overrange at R = 4", 1'b1);
    env.obs_amplitude = 20000;
    env.obs_rate = 1;
  endtask

  // -32768 in every component gives the largest sum, 2^45 at R = 1
  task automatic test_energy_full_scale();
    capture_t c;
    env.obs_fixed          = 1'b1;
    env.obs_fixed_sample.i = 16'sh8000;
    env.obs_fixed_sample.q = 16'sh8000;
    c                      = default_capture();
    c.length_k             = 16;
    c.loop_delay           = 1003;
    c.overrange            = 32768;
    env.run_capture(c, 1'b0, "energy full scale", 1'b0);
    env.check(env.done_energy == 64'd1 << 45, "energy of a full-scale capture");
    c.decimation = 1;
    c.obs_lead   = 0;
    env.run_capture(c, 1'b0, "energy full scale at R = 2", 1'b0);
    env.obs_fixed = 1'b0;
    env.obs_rate  = 1;
  endtask

  // r is taken at the arm and shown until the next arm
  task automatic test_decimation_held();
    capture_t        c;
    logic     [31:0] value;
    c            = default_capture();
    c.decimation = 3;
    c.obs_lead   = 4;
    env.run_capture(c, 1'b0, "r held", 1'b0);
    env.cfg.cfg.cap.obs_decimation = 2'd1;
    repeat (20) @(negedge env.clk);
    env.reg_read(RegStatus, value);
    env.check(value[11:10] == 2'd3 && env.capctl.decimation == 2'd3, "r changed without an arm");
    env.obs_rate = 1;
    c = default_capture();
    c.power_low = 64'hF000_0000;
    env.arm(c, 1'b0);
    repeat (3) @(negedge env.clk);
    env.reg_read(RegStatus, value);
    env.check(value[0] && value[11:10] == 2'd0 && env.capctl.decimation == 2'd0,
              "r not taken at the arm");
    env.capctl.stop <= 1'b1;
    @(negedge env.clk);
    env.capctl.stop <= 1'b0;
    env.wait_done(100);
    env.check(env.done_reason == CAP_STOPPED && env.done_energy == 0 && env.done_obs_first == 0,
              "stopped capture result");
  endtask

  task automatic test_random_decimated(input int runs);
    for (int t = 0; t < runs; t++) begin
      capture_t c;
      c             = default_capture();
      c.decimation  = int'($urandom_range(3));
      c.length_k    = int'($urandom_range(4, 0));
      c.window_log2 = int'($urandom_range(9, 4));
      c.loop_delay  = int'($urandom_range(3000));
      c.overrange   = int'($urandom_range(32768, 15000));
      c.obs_lead    = int'($urandom_range((1 << c.decimation) - 1));
      if (c.decimation == 0) env.obs_rate = 1;
      if ($urandom_range(3) == 0) c.drop_beat = int'($urandom_range(40));
      if ($urandom_range(3) == 0) c.extra_offset = int'($urandom_range(200, 1));
      if (c.decimation == 0 && c.drop_beat >= 0) env.obs_gap[env.edge_n+500+c.drop_beat] = 1;
      env.run_capture(c, 1'b0, $sformatf("random decimated %0d", t), t % 2 == 0);
    end
    env.obs_rate = 1;
  endtask

  initial begin
    repeat (5) @(negedge env.clk);
    env.rst_n <= 1'b1;
    repeat (30) @(negedge env.clk);

    test_basic();
    test_trigger_level();
    test_aborts();
    test_overrange();
    test_arbitration();
    test_refusals();
    test_ownership();
    test_reset();
    test_idle_reset();
    test_random(6);
    test_decimated_phases();
    test_decimated_aborts();
    test_decimated_overrange();
    test_energy_full_scale();
    test_decimation_held();
    test_random_decimated(12);
    test_long();
    env.check_engine_drained();

    $display("tdpd_cap_tb: %0d checks, %0d errors", env.checks, env.errors);
    if (env.errors == 0) begin
      $display("1 passed, 0 failed");
    end else begin
      $display("0 passed, 1 failed");
      $error("tdpd_cap_tb failed");
    end
    $finish;
  end


endmodule
