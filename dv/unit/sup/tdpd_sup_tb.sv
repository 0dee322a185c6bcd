// =============================================================================
// tdpd_sup_tb.sv : adaptation supervisor unit testbench
// =============================================================================

module tdpd_sup_tb;
  import tdpd_pkg::*;

  // window offsets
  localparam logic [15:0] AddrStatus = 16'h0000;
  localparam logic [15:0] AddrPassTimeout = 16'h0004;
  localparam logic [15:0] AddrCycles = 16'h0008;
  localparam logic [15:0] AddrAccepted = 16'h000C;
  localparam logic [15:0] AddrCommits = 16'h0010;
  localparam logic [15:0] AddrRollbacks = 16'h0014;
  localparam logic [15:0] AddrFreezes = 16'h0018;
  localparam logic [15:0] AddrTimeouts = 16'h001C;
  localparam logic [15:0] AddrSystemNmse = 16'h0020;
  localparam logic [15:0] AddrPaNmse = 16'h0024;
  localparam logic [15:0] AddrBestNmse = 16'h0028;
  localparam logic [15:0] AddrConsecutive = 16'h002C;
  localparam logic [15:0] AddrRechecks = 16'h0030;

  // status fields
  localparam int unsigned StRunning = 8;
  localparam int unsigned StSafe = 9;
  localparam int unsigned StFrozen = 10;
  localparam int unsigned StTripped = 11;
  localparam int unsigned StPaReady = 12;
  localparam int unsigned StVerifyPending = 14;
  localparam int unsigned StRecheck = 21;

  // events
  localparam int unsigned EvFrozen = 1;
  localparam int unsigned EvRollback = 2;
  localparam int unsigned EvAccepted = 3;
  localparam int unsigned EvStopped = 4;
  localparam int unsigned EvTrip = 5;
  localparam int unsigned EvTimeout = 6;
  localparam int unsigned EvSaturate = 7;

  localparam real RefEnergy = 1099511627776.0;  // 2^40
  localparam int unsigned RetryInterval = 600;
  localparam int unsigned DrainCycles = 32;

  // ---------------------------------------------------------------------------
  // Clock, reset and interfaces
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  tdpd_cfg_if cfg ();
  tdpd_ctl_if ctl ();
  tdpd_bankctl_if bankctl ();
  tdpd_gain_if gain ();
  tdpd_capctl_if capctl ();
  tdpd_alignctl_if alignctl ();
  tdpd_engctl_if pachar_ctl ();
  tdpd_engctl_if learn_ctl ();
  tdpd_trip_if trip ();
  tdpd_win_if win ();

  tdpd_sup dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg.unit),
      .ctl       (ctl.sup),
      .bankctl   (bankctl.sup),
      .gain      (gain.sup),
      .capctl    (capctl.sup),
      .alignctl  (alignctl.sup),
      .pachar_ctl(pachar_ctl.sup),
      .learn_ctl (learn_ctl.sup),
      .trip      (trip.sup),
      .win       (win.dev)
  );

  // ---------------------------------------------------------------------------
  // Scenario knobs
  // ---------------------------------------------------------------------------
  int                 cap_delay = 60;
  int                 align_delay = 40;
  int                 char_delay = 80;
  int                 learn_delay = 120;
  logic               cap_hang = 1'b0;
  logic               align_hang = 1'b0;
  logic               pachar_hang = 1'b0;
  logic               learn_hang = 1'b0;
  cap_reason_e        cap_reason = CAP_OK;
  logic        [15:0] cap_overrange = '0;
  logic               align_fail = 1'b0;
  real                obs_power = 1.0e7;
  real                pa_db = -30.0;
  real                pa_offset_db = 0.0;
  logic               pachar_sat = 1'b0;
  logic               learn_sat = 1'b0;
  real                set_quality          [int];
  real                plan                 [$];
  real                plan_default = -20.0;
  real                scatter              [$];
  int                 next_set = 1;

  // ---------------------------------------------------------------------------
  // Behavioural units
  // ---------------------------------------------------------------------------
  logic               cap_stopped;
  logic               align_stopped;
  logic               pachar_stopped;
  logic               learn_stopped;
  int                 cap_starts;
  int                 align_starts;
  int                 pachar_starts;
  int                 learn_starts;
  int                 cap_stops;
  int                 align_stops;
  int                 pachar_stops;
  int                 learn_stops;

  tdpd_sup_unit_model u_cap (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (capctl.arm),
      .stop   (capctl.stop),
      .delay  (cap_delay),
      .hang   (cap_hang),
      .busy   (capctl.busy),
      .done   (capctl.done),
      .stopped(cap_stopped),
      .starts (cap_starts),
      .stops  (cap_stops)
  );

  tdpd_sup_unit_model u_align (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (alignctl.start),
      .stop   (alignctl.stop),
      .delay  (align_delay),
      .hang   (align_hang),
      .busy   (alignctl.busy),
      .done   (alignctl.done),
      .stopped(align_stopped),
      .starts (align_starts),
      .stops  (align_stops)
  );

  tdpd_sup_unit_model u_pachar (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (pachar_ctl.start),
      .stop   (pachar_ctl.stop),
      .delay  (char_delay),
      .hang   (pachar_hang),
      .busy   (pachar_ctl.busy),
      .done   (pachar_ctl.done),
      .stopped(pachar_stopped),
      .starts (pachar_starts),
      .stops  (pachar_stops)
  );

  tdpd_sup_unit_model u_learn (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (learn_ctl.start),
      .stop   (learn_ctl.stop),
      .delay  (learn_delay),
      .hang   (learn_hang),
      .busy   (learn_ctl.busy),
      .done   (learn_ctl.done),
      .stopped(learn_stopped),
      .starts (learn_starts),
      .stops  (learn_stops)
  );

  // Learning write-back in the last cycles of the pass. With wb_hold set, the
  // engine breaks its rules and keeps the write-back open for wb_hold cycles
  // after done, then closes it.
  logic wb_open;
  logic wb_close;
  logic wb_abort;
  int learn_age;
  int wb_hold = 0;
  int wb_tail;
  int set_of[2];
  int refused_copies;

  always @(posedge clk) begin
    if (!rst_n || !learn_ctl.busy) begin
      learn_age <= 0;
    end else begin
      learn_age <= learn_age + 1;
    end
    if (!rst_n) begin
      wb_tail <= 0;
    end else if (learn_ctl.done && !learn_ctl.saturated && wb_hold > 0) begin
      wb_tail <= wb_hold;
    end else if (wb_tail > 0) begin
      wb_tail <= wb_tail - 1;
    end
  end

  always_comb begin
    wb_open  = (learn_ctl.busy && !learn_hang && (learn_age >= learn_delay - 12) &&
                (learn_age < learn_delay - 4 || wb_hold > 0)) ||
        (learn_ctl.done && wb_hold > 0) || (wb_tail > 0);
    wb_close = (learn_ctl.busy && !learn_hang && !learn_sat && wb_hold == 0 &&
                (learn_age == learn_delay - 4)) || (wb_tail == 1);
    wb_abort = learn_ctl.busy && ((learn_sat && !learn_hang && learn_age == learn_delay - 6) ||
                                  (wb_open && learn_ctl.stop));
  end

  always @(posedge clk) begin
    if (wb_close) begin
      set_quality[next_set] = (plan.size() != 0) ? plan.pop_front() : plan_default;
      next_set <= next_set + 1;
    end
  end

  tdpd_sup_bank_model u_bank (
      .clk           (clk),
      .rst_n         (rst_n),
      .bankctl       (bankctl.bank),
      .wb_open       (wb_open),
      .wb_close      (wb_close),
      .wb_abort      (wb_abort),
      .wb_set        (next_set),
      .set_of        (set_of),
      .refused_copies(refused_copies)
  );

  // gain ramp
  int gain_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      gain.at_unity <= 1'b1;
      gain.at_floor <= 1'b0;
      gain_count    <= 0;
    end else if (gain.ramp_down) begin
      gain.at_unity <= 1'b0;
      gain_count    <= -20;
    end else if (gain.ramp_up) begin
      gain.at_floor <= 1'b0;
      gain_count    <= 20;
    end else if (gain_count < 0) begin
      gain_count <= gain_count + 1;
      if (gain_count == -1) gain.at_floor <= 1'b1;
    end else if (gain_count > 0) begin
      gain_count <= gain_count - 1;
      if (gain_count == 1) gain.at_unity <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Measurements
  // ---------------------------------------------------------------------------
  real captured_db;

  function automatic real quality(input int set);
    if (set < 0) return 20.0;
    if (!set_quality.exists(set)) return plan_default;
    return set_quality[set];
  endfunction

  function automatic logic [47:0] energy_for(input real db);
    return 48'(longint'(RefEnergy * (10.0 ** (db / 10.0))));
  endfunction

  always @(posedge clk) begin
    if (capctl.done) begin
      captured_db <= quality(set_of[bankctl.active]) + pa_offset_db +
          ((scatter.size() != 0) ? scatter.pop_front() : 0.0);
    end
  end

  always_comb begin
    capctl.reason          = cap_stopped ? CAP_STOPPED : cap_reason;
    capctl.length          = 15'd16384;
    capctl.overrange_count = cap_overrange;
    alignctl.fail          = align_stopped || align_fail;
    alignctl.reason        = align_stopped ? ALIGN_STOPPED : align_fail ? ALIGN_QUALITY : ALIGN_OK;
    alignctl.err_energy    = energy_for(captured_db);
    alignctl.ref_energy    = energy_for(0.0);
    alignctl.obs_energy    = 48'(longint'(obs_power * 15856.0));
    alignctl.block_length  = 15'd15856;
    pachar_ctl.saturated   = pachar_sat;
    pachar_ctl.err_energy  = energy_for(pa_db);
    pachar_ctl.ref_energy  = energy_for(0.0);
    learn_ctl.saturated    = learn_sat;
    learn_ctl.err_energy   = '0;
    learn_ctl.ref_energy   = '0;
  end

  // ---------------------------------------------------------------------------
  // Register file side: commands and apply
  // ---------------------------------------------------------------------------
  logic apply_request = 1'b0;
  int   drain_count;
  int   applies;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctl.apply_pending    <= 1'b0;
      cfg.apply            <= 1'b0;
      cfg.structure_change <= 1'b0;
      drain_count          <= 0;
      applies              <= 0;
    end else begin
      cfg.apply <= 1'b0;
      if (apply_request) ctl.apply_pending <= 1'b1;
      if (ctl.apply_pending && ctl.safe) begin
        drain_count <= drain_count + 1;
        if (drain_count == DrainCycles) begin
          ctl.apply_pending <= 1'b0;
          cfg.apply         <= 1'b1;
          drain_count       <= 0;
          applies           <= applies + 1;
        end
      end else begin
        drain_count <= 0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  int errors = 0;
  int cycle = 0;
  int ev_count[WinEvents];
  int mon_commits;
  int mon_confirms;
  int mon_rollbacks;
  int mon_baselines;
  int mon_copies;
  int mon_reset_models;
  int mon_ramp_downs;
  int mon_ramp_ups;
  int mon_trip_clears;
  int last_arm_cycle;
  int last_rollback_cycle;
  int min_arm_gap_after_freeze;
  int rejected[int];
  int last_verify_set;
  logic [15:0] last_baseline_nmse;

  task automatic fail(input string msg);
    $error("t=%0t %s", $time, msg);
    errors++;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      for (int e = 0; e < WinEvents; e++) ev_count[e] <= 0;
      mon_commits      <= 0;
      mon_confirms     <= 0;
      mon_rollbacks    <= 0;
      mon_baselines    <= 0;
      mon_copies       <= 0;
      mon_reset_models <= 0;
      mon_ramp_downs   <= 0;
      mon_ramp_ups     <= 0;
      mon_trip_clears  <= 0;
      last_arm_cycle   <= 0;
    end else begin
      for (int e = 0; e < WinEvents; e++) if (win.events[e]) ev_count[e] <= ev_count[e] + 1;
      if (bankctl.commit) mon_commits <= mon_commits + 1;
      if (bankctl.confirm) mon_confirms <= mon_confirms + 1;
      // a rejected set never comes back
      if (rejected.exists(
              set_of[bankctl.active]
          ) && set_of[bankctl.active] != 0 && bankctl.active != bankctl.last_good) begin
        fail($sformatf("rejected set %0d active again", set_of[bankctl.active]));
      end
      if (bankctl.rollback) begin
        mon_rollbacks       <= mon_rollbacks + 1;
        last_rollback_cycle <= cycle;
        if (!bankctl.verified) rejected[set_of[bankctl.active]] = 1;
      end
      if (bankctl.baseline) begin
        mon_baselines      <= mon_baselines + 1;
        last_baseline_nmse <= bankctl.nmse;
      end
      if (bankctl.copy) mon_copies <= mon_copies + 1;
      if (pachar_ctl.reset_model) mon_reset_models <= mon_reset_models + 1;
      if (gain.ramp_down) mon_ramp_downs <= mon_ramp_downs + 1;
      if (gain.ramp_up) mon_ramp_ups <= mon_ramp_ups + 1;
      if (trip.clear) mon_trip_clears <= mon_trip_clears + 1;
      if (capctl.arm) last_arm_cycle <= cycle;

      // a half-written shadow is never put on air
      if (set_of[bankctl.active] < 0) fail("half-written set is active");
      // captures only at unity gain
      if (capctl.arm && !gain.at_unity) fail("capture armed below unity gain");
      // a learn pass always runs both engines with the stream
      if (learn_ctl.start && !(pachar_ctl.start && alignctl.start &&
                               alignctl.pass == PASS_LEARN)) begin
        fail("learn pass not in lockstep");
      end
    end
  end

  // trip is cleared by the supervisor
  always @(posedge clk) begin
    if (trip.clear) trip.trip <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Verdict trace, replayed by the model after the run
  // ---------------------------------------------------------------------------
  int   trace_fd = 0;
  logic trace_reset_q = 1'b0;

  initial begin
    string path;
    if ($value$plusargs("trace=%s", path)) begin
      trace_fd = $fopen(path, "w");
      if (trace_fd == 0) fail({"cannot write ", path});
    end
  end

  function automatic string outcome();
    if (dut.verdict_accept) return "accept";
    if (dut.verdict_hold) return "hold";
    return "reject";
  endfunction

  always @(posedge clk) begin
    if (trace_fd != 0) begin
      if (!rst_n) begin
        if (!trace_reset_q) $fdisplay(trace_fd, "reset");
        trace_reset_q <= 1'b1;
      end else begin
        trace_reset_q <= 1'b0;
        if (ctl.cmd_cold_start && !ctl.running) $fdisplay(trace_fd, "cold");
        else if (ctl.cmd_start && !ctl.running) $fdisplay(trace_fd, "start");
        if (cfg.apply) $fdisplay(trace_fd, "apply");
        if (bankctl.swap) $fdisplay(trace_fd, "swap");
        if (bankctl.rollback) $fdisplay(trace_fd, "rollback");
        if (bankctl.baseline) begin
          $fdisplay(trace_fd, "baseline %h %h %h", alignctl.err_energy, alignctl.ref_energy,
                    cfg.cfg.sup.divergence_margin);
        end
        if (dut.verdict_accept || dut.verdict_hold || dut.verdict_reject) begin
          $fdisplay(trace_fd, "verify %h %h %h %h %h %0d %s %h %h", alignctl.err_energy,
                    alignctl.ref_energy, cfg.cfg.sup.divergence_margin,
                    cfg.cfg.sup.recheck_margin, cfg.cfg.sup.accept_level, ctl.apply_pending,
                    outcome(), dut.best_q, dut.level_q);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window access
  // ---------------------------------------------------------------------------
  task automatic win_access(input logic write, input logic [15:0] addr, input logic [31:0] data,
                            output logic [31:0] rdata, output logic err);
    win.req   <= 1'b1;
    win.write <= write;
    win.addr  <= addr;
    win.wdata <= data;
    win.wstrb <= 4'hF;
    @(posedge clk);
    win.req <= 1'b0;
    do @(posedge clk); while (!win.ack);
    rdata = win.rdata;
    err   = win.err;
  endtask

  function automatic int signed sext16(input logic [31:0] v);
    return int'(signed'(v[15:0]));
  endfunction

  task automatic read(input logic [15:0] addr, output logic [31:0] data);
    logic err;
    win_access(1'b0, addr, '0, data, err);
    if (err) fail($sformatf("read of 0x%h failed", addr));
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic        err;
    win_access(1'b1, addr, data, rdata, err);
    if (err) fail($sformatf("write of 0x%h failed", addr));
  endtask

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] value, input string what);
    logic [31:0] data;
    read(addr, data);
    if (data !== value) fail($sformatf("%s: read 0x%h expected 0x%h", what, data, value));
  endtask

  task automatic expect_nmse(input logic [15:0] addr, input real db, input string what);
    logic [31:0] data;
    real         got;
    read(addr, data);
    got = real'(sext16(data)) / 256.0;
    if (got < db - 0.01 || got > db + 0.01) begin
      fail($sformatf("%s: %f dB expected %f dB", what, got, db));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Commands and waits
  // ---------------------------------------------------------------------------
  task automatic pulse(input int which);
    case (which)
      0: ctl.cmd_start <= 1'b1;
      1: ctl.cmd_stop <= 1'b1;
      2: ctl.cmd_cold_start <= 1'b1;
      3: ctl.cmd_swap <= 1'b1;
      4: ctl.cmd_clear_trip <= 1'b1;
      default: ;
    endcase
    @(posedge clk);
    ctl.cmd_start      <= 1'b0;
    ctl.cmd_stop       <= 1'b0;
    ctl.cmd_cold_start <= 1'b0;
    ctl.cmd_swap       <= 1'b0;
    ctl.cmd_clear_trip <= 1'b0;
  endtask

  task automatic request_apply();
    apply_request <= 1'b1;
    @(posedge clk);
    apply_request <= 1'b0;
  endtask

  task automatic wait_commits(input int count, input int limit);
    int waited = 0;
    while (mon_commits < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (mon_commits < count) fail($sformatf("only %0d of %0d commits", mon_commits, count));
  endtask

  task automatic wait_verified(input int limit);
    int waited = 0;
    while (!bankctl.verified && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!bankctl.verified) fail("active set not verified in time");
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_state(input logic [4:0] state, input int limit, input string what);
    int waited = 0;
    while (dut.state_q != state && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (dut.state_q != state) fail($sformatf("%s: state %0d not reached", what, state));
  endtask

  task automatic reset_all(input adapt_mode_e mode);
    rst_n                         <= 1'b0;
    ctl.cmd_start                 <= 1'b0;
    ctl.cmd_stop                  <= 1'b0;
    ctl.cmd_cold_start            <= 1'b0;
    ctl.cmd_swap                  <= 1'b0;
    ctl.cmd_clear_trip            <= 1'b0;
    trip.trip                     <= 1'b0;
    win.req                       <= 1'b0;
    cfg.cfg                       <= '0;
    cfg.cfg.sup.mode              <= mode;
    cfg.cfg.sup.pa_nmse_limit     <= 16'hE700;
    cfg.cfg.sup.divergence_margin <= 16'h0100;
    cfg.cfg.sup.obs_power_floor   <= 32'h0010_0000;
    cfg.cfg.sup.retry_interval    <= RetryInterval;
    cfg.cfg.sup.rollback_limit    <= 8'd4;
    cfg.cfg.sup.recheck_margin    <= 16'h0600;
    cfg.cfg.sup.accept_level      <= 16'h8000;
    cfg.cfg.cap.timeout           <= 32'd0;
    cap_hang      = 1'b0;
    align_hang    = 1'b0;
    pachar_hang   = 1'b0;
    learn_hang    = 1'b0;
    cap_reason    = CAP_OK;
    cap_overrange = '0;
    align_fail    = 1'b0;
    obs_power     = 1.0e7;
    pa_db         = -30.0;
    pa_offset_db  = 0.0;
    pachar_sat    = 1'b0;
    learn_sat     = 1'b0;
    wb_hold       = 0;
    set_quality.delete();
    rejected.delete();
    plan.delete();
    scatter.delete();
    set_quality[0] = -20.0;
    plan_default = -20.0;
    next_set = 1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    if (!ctl.safe || ctl.running) fail("not stopped and safe after reset");
  endtask

  task automatic expect_safe_state(input string what);
    if (!bankctl.verified) fail({what, ": active set not verified"});
    if (bankctl.busy) fail({what, ": bank operation pending"});
    if (pachar_ctl.busy || learn_ctl.busy) fail({what, ": engines busy"});
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_cold_start_learn();
    logic [31:0] data;
    $display("test: cold start to learn with accepted sets");
    reset_all(MODE_LEARN);
    plan = '{-22.0, -24.0, -26.0, -27.0, -28.0};
    plan_default = -28.5;
    pulse(2);
    wait_commits(5, 40000);
    wait_cycles(600);
    if (mon_reset_models != 1) fail("reset_model not pulsed once at cold start");
    if (mon_baselines < 1) fail("no baseline after cold start");
    if (mon_confirms < 4) fail($sformatf("only %0d confirms", mon_confirms));
    if (mon_rollbacks != 0) fail("rollback with improving sets");
    if (mon_copies < 5) fail("no copy before each learn pass");
    if (refused_copies != 0) fail("copy refused");
    if (set_of[bankctl.last_good] < 4) fail("accepted sets not on air");
    expect_reg(AddrCommits, mon_commits, "commit counter");
    expect_reg(AddrRollbacks, 0, "rollback counter");
    expect_reg(AddrAccepted, mon_confirms, "accepted counter");
    expect_nmse(AddrPaNmse, -30.0, "PA NMSE");
    expect_nmse(AddrBestNmse, quality(set_of[bankctl.last_good]), "best NMSE");
    read(AddrStatus, data);
    if (!data[StRunning] || !data[StPaReady] || data[StFrozen]) fail("status after learning");
    if (ev_count[EvAccepted] != mon_confirms) fail("accepted events");
    // frozen mode cycles only evaluate
    pulse(1);
    wait_state(5'd0, 5000, "stop");
    expect_safe_state("stop");
  endtask

  task automatic test_frozen_and_char();
    int cycles_before;
    $display("test: frozen and characterize-only modes");
    reset_all(MODE_FROZEN);
    pulse(0);
    wait_cycles(2000);
    if (pachar_starts != 0 || learn_starts != 0) fail("engine pass in frozen mode");
    if (cap_starts < 3) fail("frozen mode does not capture");
    expect_nmse(AddrSystemNmse, -20.0, "system NMSE in frozen mode");
    cfg.cfg.sup.mode <= MODE_CHAR;
    cycles_before = pachar_starts;
    wait_cycles(2000);
    if (pachar_starts <= cycles_before) fail("no characterization pass");
    if (learn_starts != 0 || mon_commits != 0) fail("learning in characterize-only mode");
  endtask

  task automatic test_divergence();
    int good;
    int char_before;
    $display("test: divergence, rollback and a second fault");
    reset_all(MODE_LEARN);
    plan = '{-23.0, -26.0, -15.0};
    plan_default = -28.0;
    pulse(2);
    wait_commits(3, 40000);
    // set 3 is verified and rejected
    wait_state(5'd16, 4000, "rollback");
    wait_cycles(4);
    good = set_of[bankctl.active];
    if (good != 2) fail($sformatf("set %0d active after rollback, expected 2", good));
    if (!bankctl.verified) fail("rollback did not restore the last good bank");
    if (dut.pa_ready_q) fail("PA model still ready after divergence");
    // second fault: the re-characterization saturates, then learning saturates
    char_before = learn_starts;
    pachar_sat  = 1'b1;
    wait_cycles(800);
    if (learn_starts != char_before) fail("learning resumed before re-characterization");
    pachar_sat = 1'b0;
    wait_commits(4, 20000);
    wait_cycles(700);
    if (set_of[bankctl.last_good] < 4) fail("learning did not resume after rollback");
    if (mon_rollbacks != 1) fail($sformatf("%0d rollbacks, expected 1", mon_rollbacks));
    expect_reg(AddrRollbacks, 1, "rollback counter");
    expect_nmse(AddrBestNmse, -28.0, "best NMSE after resume");
  endtask

  task automatic test_unusable_verify();
    logic [31:0] data;
    int          arm_cycle;
    $display("test: unusable verify capture rolls back first, then freezes");
    reset_all(MODE_LEARN);
    plan = '{-24.0, -26.0};
    plan_default = -26.5;
    pulse(2);
    wait_commits(2, 40000);
    // the verify capture of set 2 overranges
    cap_overrange = 16'd12;
    wait_state(5'd16, 4000, "rollback on unusable capture");
    wait_cycles(3);
    if (!bankctl.verified || set_of[bankctl.active] != 1) fail("unverified set not rolled back");
    read(AddrStatus, data);
    if (!data[StFrozen] || data[26:24] != FREEZE_OVERRANGE) fail("freeze reason not overrange");
    if (ev_count[EvFrozen] == 0) fail("no freeze event");
    if (last_rollback_cycle > cycle) fail("rollback after freeze");
    // retry interval is kept
    arm_cycle = last_arm_cycle;
    wait_cycles(RetryInterval + 300);
    if (last_arm_cycle <= arm_cycle) fail("no retry");
    if (last_arm_cycle - arm_cycle < RetryInterval) fail("retry before the interval");
    // resume when the overrange clears
    cap_overrange = '0;
    wait_cycles(RetryInterval + 800);
    read(AddrStatus, data);
    if (data[StFrozen]) fail("no resume after the condition cleared");
    // low observation power is unusable too
    obs_power = 1.0e5;
    wait_cycles(RetryInterval + 800);
    read(AddrStatus, data);
    if (data[26:24] != FREEZE_LOW_POWER) fail("low observation power not detected");
    obs_power  = 1.0e7;
    align_fail = 1'b1;
    wait_cycles(2 * RetryInterval + 800);
    read(AddrStatus, data);
    if (data[26:24] != FREEZE_ALIGN) fail("alignment failure not detected");
    align_fail = 1'b0;
    cap_reason = CAP_GAP;
    wait_cycles(2 * RetryInterval + 800);
    read(AddrStatus, data);
    if (data[26:24] != FREEZE_ABORT) fail("capture abort not detected");
    cap_reason = CAP_OK;
  endtask

  task automatic test_pa_change();
    logic [31:0] data;
    int          confirms;
    $display("test: PA change, baseline rule and rollback limit");
    reset_all(MODE_LEARN);
    plan = '{-24.0, -26.0, -27.0};
    plan_default = -27.2;
    pulse(2);
    wait_commits(3, 40000);
    // the PA changes while set 3 awaits verification: every set looks 6 dB worse
    pa_offset_db = 6.0;
    wait_state(5'd16, 4000, "rollback after PA change");
    confirms = mon_confirms;
    wait_commits(mon_commits + 2, 60000);
    wait_cycles(700);
    if (mon_rollbacks != 1)
      fail($sformatf("%0d rollbacks after PA change, expected 1", mon_rollbacks));
    // the restored set measured 6 dB worse, beyond the margin, so it set the reference
    if (mon_confirms < confirms + 2) fail("learning did not continue after the PA change");
    expect_nmse(AddrBestNmse, -27.2 + 6.0, "reference after the PA change");
    // rollback limit: every new set diverges
    cfg.cfg.sup.rollback_limit <= 8'd2;
    plan.delete();
    plan_default = 0.0;
    wait_state(5'd0, 200000, "learning stop by the rollback limit");
    read(AddrStatus, data);
    if (data[StRunning] || data[26:24] != FREEZE_ROLLBACKS) fail("rollback limit status");
    if (ev_count[EvStopped] != 1) fail("learning-stopped event");
    expect_reg(AddrConsecutive, 2, "consecutive rollbacks");
    expect_safe_state("rollback limit");
  endtask

  task automatic test_apply_pending();
    int commits;
    int learn_before;
    int baselines;
    $display("test: apply pending in steady learning reaches the safe point");
    reset_all(MODE_LEARN);
    plan = '{-24.0, -26.0, -27.0};
    pulse(2);
    wait_commits(2, 40000);
    // a set awaits verification
    wait_cycles(2);
    request_apply();
    commits      = mon_commits;
    learn_before = learn_starts;
    baselines    = mon_baselines;
    wait_cycles(2);
    while (ctl.apply_pending) @(posedge clk);
    if (applies != 1) fail("apply not taken");
    if (!bankctl.verified) fail("apply with a set awaiting verification");
    if (mon_commits != commits || learn_starts != learn_before) fail("engine pass before apply");
    wait_cycles(400);
    if (mon_baselines != baselines + 1) fail("no baseline after apply");
    if (dut.pa_ready_q && pachar_starts == 0) fail("no characterization after apply");
  endtask

  task automatic test_slow_divergence();
    $display("test: slow divergence of 0.8 dB per set against the best NMSE");
    reset_all(MODE_LEARN);
    set_quality[0] = -30.0;
    plan = '{-29.2, -28.4};
    pulse(2);
    wait_commits(2, 40000);
    wait_state(5'd16, 4000, "rollback");
    wait_cycles(4);
    if (mon_confirms != 1) fail("set 1 not accepted once");
    if (set_of[bankctl.active] != 1) fail("set 2 not rolled back");
    expect_nmse(AddrBestNmse, -30.0, "best NMSE kept");
  endtask

  task automatic test_verdict_level();
    $display("test: verdict against the level and the best NMSE");
    reset_all(MODE_LEARN);
    set_quality[0] = -30.0;
    // Set 2 lies 1.5 dB above the best of set 1 but within the margin of the
    // level (-30.25 dB). Sets 2 to 6 pull the level to -29.67 dB, so set 7 at
    // -28.7 dB is within the margin of the level and beyond twice the margin
    // of the best.
    plan = '{-31.0, -29.5, -29.5, -29.5, -29.5, -29.5, -28.7};
    pulse(2);
    wait_commits(7, 100000);
    wait_state(5'd16, 4000, "rollback");
    wait_cycles(4);
    if (mon_confirms != 6) fail($sformatf("%0d sets accepted, expected 6", mon_confirms));
    if (mon_rollbacks != 1) fail($sformatf("%0d rollbacks, expected 1", mon_rollbacks));
    if (set_of[bankctl.active] != 6) fail("set 7 not rolled back to set 6");
    expect_nmse(AddrBestNmse, -31.0, "best NMSE of set 1");
  endtask

  task automatic test_saturation();
    int active_set;
    int commits;
    $display("test: engine saturation during write-back leaves the active bank");
    reset_all(MODE_LEARN);
    plan = '{-24.0, -26.0};
    pulse(2);
    wait_commits(1, 40000);
    wait_cycles(700);
    // a set held for a recheck is rolled back later, so wait for a verified set
    wait_verified(4000);
    learn_sat = 1'b1;
    active_set = set_of[bankctl.active];
    commits = mon_commits;
    wait_cycles(1500);
    if (mon_commits != commits) fail("commit after saturation");
    if (set_of[bankctl.active] != active_set) fail("active bank changed on saturation");
    if (ev_count[EvSaturate] == 0) fail("no saturation event");
    learn_sat = 1'b0;
    wait_commits(commits + 1, 10000);
    wait_cycles(700);
    if (set_of[bankctl.last_good] != 2) fail("no learning after saturation");
  endtask

  task automatic test_trip();
    logic [31:0] data;
    int          arms;
    $display("test: output-power trip");
    reset_all(MODE_LEARN);
    plan = '{-24.0, -26.0};
    pulse(2);
    wait_commits(1, 40000);
    wait_cycles(5);
    trip.trip <= 1'b1;
    wait_cycles(300);
    if (mon_ramp_downs != 1) fail("no ramp-down");
    expect_safe_state("trip");
    read(AddrStatus, data);
    if (!data[StTripped] || !data[StFrozen] || data[26:24] != FREEZE_TRIP) fail("trip status");
    if (ev_count[EvTrip] != 1) fail("trip event");
    arms = cap_starts;
    wait_cycles(3000);
    if (cap_starts != arms) fail("capture while tripped");
    pulse(4);
    wait_cycles(3);
    if (mon_trip_clears != 1 || mon_ramp_ups != 1) fail("clear trip");
    wait_cycles(1500);
    if (cap_starts == arms) fail("no capture after clear trip");
    read(AddrStatus, data);
    if (data[StTripped] || data[StFrozen]) fail("status after clear trip");
  endtask

  task automatic test_stop_unverified();
    $display("test: stop with an unverified set");
    reset_all(MODE_LEARN);
    plan = '{-24.0, -26.0};
    pulse(2);
    wait_commits(2, 40000);
    wait_cycles(3);
    if (bankctl.verified) fail("set not awaiting verification");
    pulse(1);
    wait_state(5'd0, 3000, "stop");
    expect_safe_state("stop");
    if (set_of[bankctl.active] != 1) fail("stop did not roll back");
    if (ctl.running || !ctl.safe) fail("running or not safe after stop");
    // firmware swap only while stopped
    pulse(3);
    wait_cycles(3);
    if (set_of[bankctl.active] != 2 || !bankctl.verified) fail("firmware swap");
    pulse(0);
    wait_cycles(5);
    pulse(3);
    wait_cycles(3);
    if (set_of[bankctl.active] != 2) fail("swap taken while running");
    pulse(1);
    wait_state(5'd0, 3000, "stop");
  endtask

  task automatic test_timeouts();
    logic [31:0] data;
    $display("test: timeouts");
    reset_all(MODE_LEARN);
    write(AddrPassTimeout, 32'd2000);
    learn_hang = 1'b1;
    pulse(2);
    wait_state(5'd13, 40000, "learn pass");
    wait_state(5'd18, 2100, "learn timeout");
    wait_state(5'd1, 2000, "safe state after learn timeout");
    expect_safe_state("learn timeout");
    read(AddrStatus, data);
    if (data[30:28] != 3'd4 || data[26:24] != FREEZE_ABORT) fail("learn timeout status");
    if (learn_stops == 0) fail("learn engine not stopped");
    if (ev_count[EvTimeout] == 0) fail("no timeout event");
    learn_hang = 1'b0;
    // capture bound is the trigger timeout plus the tail
    cap_hang   = 1'b1;
    cfg.cfg.cap.timeout <= 32'd1000;
    wait_state(5'd3, 4000, "capture");
    wait_state(5'd18, 1000 + 32768 + 10, "capture timeout");
    wait_cycles(20);
    if (cap_stops == 0) fail("capture not stopped");
    read(AddrStatus, data);
    if (data[30:28] != 3'd1) fail("capture timeout status");
    cap_hang   = 1'b0;
    align_hang = 1'b1;
    wait_state(5'd5, 40000, "alignment");
    wait_state(5'd18, 131072 + 10, "alignment timeout");
    wait_cycles(100);
    if (align_stops == 0) fail("alignment not stopped");
    read(AddrStatus, data);
    if (data[30:28] != 3'd2) fail("alignment timeout status");
    align_hang  = 1'b0;
    pachar_hang = 1'b1;
    wait_state(5'd13, 40000, "learn pass");
    wait_state(5'd18, 2100, "PA engine timeout");
    wait_cycles(300);
    read(AddrStatus, data);
    if (data[30:28] != 3'd3) fail("PA engine timeout status");
    expect_safe_state("PA engine timeout");
    pachar_hang = 1'b0;
  endtask

  // The learning engine keeps its write-back open past done, so the commit is
  // held by the bank unit. A trip comes during the bank wait after the commit.
  // Before the held commit goes through, the path must either roll it back or
  // report the expired bank wait with TIMEOUT = 5, within 2,314 cycles.
  task automatic hold_commit_then_trip(input int hold, output int trip_cycle, output int end_cycle,
                                       output int before_set);
    wb_hold = hold;
    wait_commits(1, 40000);
    before_set = set_of[bankctl.active];
    wait_cycles(60);
    if (!bankctl.busy || dut.state_q != 5'd17) fail("commit not held in the bank wait");
    trip.trip <= 1'b1;
    trip_cycle = cycle;
    wait_cycles(2);
    while (!(dut.state_q inside {5'd0, 5'd1}) && cycle - trip_cycle < 4000) @(posedge clk);
    end_cycle = cycle;
    $display("trip path of %0d cycles", end_cycle - trip_cycle);
    if (end_cycle - trip_cycle > 2314) begin
      fail($sformatf("trip path took %0d cycles", end_cycle - trip_cycle));
    end
  endtask

  task automatic test_held_commit_trip();
    logic [31:0] data;
    int          trip_cycle;
    int          end_cycle;
    int          before_set;
    int          timeouts;
    $display("test: trip while the commit is held past the bank bound");
    reset_all(MODE_LEARN);
    plan = '{-24.0};
    pulse(2);
    hold_commit_then_trip(1300, trip_cycle, end_cycle, before_set);
    read(AddrStatus, data);
    if (data[30:28] != 3'd5) fail($sformatf("TIMEOUT %0d after an expired bank wait", data[30:28]));
    if (!data[StFrozen] || data[26:24] != FREEZE_TRIP) fail("trip freeze after held commit");
    if (!bankctl.verified && data[30:28] != 3'd5) fail("unverified set without TIMEOUT = 5");
    if (ev_count[EvTimeout] == 0) fail("no timeout event for the bank wait");
    read(AddrTimeouts, data);
    timeouts = int'(data);
    if (timeouts == 0) fail("bank wait not counted as a timeout");
    // the held commit goes through later, the supervisor stays frozen
    wait_cycles(1400);
    if (bankctl.busy) fail("held commit never released");
    if (dut.state_q != 5'd1) fail("supervisor left the idle state while tripped");

    $display("test: trip while the commit is held inside the bank bound");
    reset_all(MODE_LEARN);
    plan = '{-24.0};
    pulse(2);
    hold_commit_then_trip(800, trip_cycle, end_cycle, before_set);
    read(AddrStatus, data);
    if (data[30:28] != 3'd0) fail($sformatf("TIMEOUT %0d without an expired wait", data[30:28]));
    if (data[26:24] != FREEZE_TRIP) fail("trip freeze after held commit");
    expect_safe_state("held commit and trip");
    if (set_of[bankctl.active] != before_set) fail("held commit not rolled back");
    if (mon_rollbacks != 1) fail($sformatf("%0d rollbacks, expected 1", mon_rollbacks));
    if (end_cycle - trip_cycle < 500) fail("path ended before the held commit went through");
  endtask

  task automatic test_reset_mid_cycle();
    $display("test: reset mid-cycle");
    reset_all(MODE_LEARN);
    plan = '{-24.0};
    pulse(2);
    wait_state(5'd13, 40000, "learn pass");
    wait_cycles(30);
    rst_n <= 1'b0;
    wait_cycles(3);
    rst_n <= 1'b1;
    wait_cycles(2);
    if (ctl.running || !ctl.safe) fail("not stopped after reset");
    if (capctl.arm || alignctl.start || pachar_ctl.start || learn_ctl.start) fail("command");
    expect_reg(AddrCommits, 0, "counters after reset");
    pulse(2);
    wait_commits(1, 40000);
  endtask


  // ---------------------------------------------------------------------------
  // Recheck of a doubtful set
  // ---------------------------------------------------------------------------
  // Identity at -30 dB, then sets at -32, -33 and -34 dB. Set 1 moves the
  // level to -30.5 dB and the best to -32 dB, so set 2 read 4 dB worse (-29 dB)
  // misses the bound of -30 dB and lies within the 6 dB recheck margin.
  task automatic start_recheck_case(input real first_read, input real second_read = 0.0);
    reset_all(MODE_LEARN);
    set_quality[0] = -30.0;
    plan = '{-32.0, -33.0, -34.0};
    plan_default = -34.0;
    pulse(2);
    wait_commits(2, 40000);
    scatter.push_back(first_read);
    scatter.push_back(second_read);
  endtask

  task automatic wait_recheck(input logic want, input int limit);
    logic [31:0] data;
    int          waited = 0;
    do begin
      wait_cycles(20);
      read(AddrStatus, data);
      waited += 20;
    end while (data[StRecheck] != want && waited < limit);
    if (data[StRecheck] != want) fail($sformatf("recheck flag not %0d", want));
    if (want && !data[StVerifyPending]) fail("held set not pending verification");
  endtask

  task automatic test_recheck_accept();
    int rollbacks;
    $display("test: doubtful set held, then accepted on the recheck");
    start_recheck_case(4.0);
    rollbacks = mon_rollbacks;
    wait_recheck(1'b1, 3000);
    expect_reg(AddrRechecks, 1, "recheck counter");
    if (set_of[bankctl.active] != 2 || bankctl.verified) fail("held set not on air");
    if (ev_count[EvAccepted] != mon_confirms) fail("event at the hold");
    wait_recheck(1'b0, 3000);
    wait_cycles(4);
    if (!bankctl.verified || set_of[bankctl.last_good] != 2) fail("held set not accepted");
    if (mon_rollbacks != rollbacks) fail("rollback of a set that recovered");
    expect_reg(AddrRechecks, 1, "recheck counter after the accept");
    expect_nmse(AddrBestNmse, -33.0, "best NMSE after the recheck");
  endtask

  task automatic test_recheck_reject();
    logic [31:0] data;
    $display("test: doubtful set held, then rolled back on the recheck");
    start_recheck_case(4.0, 4.0);
    wait_recheck(1'b1, 3000);
    wait_state(5'd16, 3000, "rollback after the recheck");
    wait_cycles(4);
    if (set_of[bankctl.active] != 1 || !bankctl.verified) fail("held set not rolled back");
    if (mon_rollbacks != 1) fail($sformatf("%0d rollbacks, expected 1", mon_rollbacks));
    read(AddrStatus, data);
    if (data[StRecheck]) fail("recheck flag kept after the rollback");
    expect_reg(AddrRechecks, 1, "recheck counter");
    expect_reg(AddrConsecutive, 1, "consecutive rollbacks");
  endtask

  task automatic test_recheck_limits();
    $display("test: no recheck beyond its margin, with a zero margin or an apply pending");
    // -20 dB lies 10.5 dB above the level, beyond the recheck margin
    start_recheck_case(13.0);
    wait_state(5'd16, 3000, "rollback beyond the recheck margin");
    expect_reg(AddrRechecks, 0, "recheck beyond the margin");
    // a zero recheck margin rolls back at once
    start_recheck_case(4.0);
    cfg.cfg.sup.recheck_margin <= '0;
    wait_state(5'd16, 3000, "rollback with no recheck margin");
    expect_reg(AddrRechecks, 0, "recheck with a zero margin");
    // an apply pending at the verdict rolls back at once
    start_recheck_case(4.0);
    request_apply();
    wait_state(5'd16, 3000, "rollback with an apply pending");
    expect_reg(AddrRechecks, 0, "recheck with an apply pending");
    while (ctl.apply_pending) @(posedge clk);
    if (applies != 1) fail("apply not taken after the rollback");
  endtask

  task automatic test_accept_level();
    $display("test: acceptance level accepts a set that misses the references");
    start_recheck_case(4.0);
    cfg.cfg.sup.accept_level <= 16'hE400;  // -28 dB
    wait_commits(3, 6000);
    if (mon_rollbacks != 0) fail("rollback of a set below the acceptance level");
    expect_reg(AddrRechecks, 0, "recheck of a set below the acceptance level");
    expect_nmse(AddrBestNmse, -32.0, "best NMSE after the acceptance level");
  endtask

  task automatic test_recheck_faults();
    logic [31:0] data;
    $display("test: held set rolled back by an unusable capture and by a stop");
    start_recheck_case(4.0);
    wait_recheck(1'b1, 3000);
    cap_overrange = 16'd3;
    wait_state(5'd16, 3000, "rollback of a held set on an unusable capture");
    wait_cycles(4);
    read(AddrStatus, data);
    if (data[StRecheck] || !data[StFrozen]) fail("held set after an unusable capture");
    if (set_of[bankctl.active] != 1) fail("held set not rolled back on an unusable capture");
    cap_overrange = '0;
    start_recheck_case(4.0);
    wait_recheck(1'b1, 3000);
    pulse(1);
    wait_state(5'd0, 3000, "stop with a held set");
    read(AddrStatus, data);
    if (data[StRecheck]) fail("recheck flag kept after a stop");
    if (set_of[bankctl.active] != 1) fail("held set not rolled back on a stop");
    expect_safe_state("stop with a held set");
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    test_cold_start_learn();
    test_frozen_and_char();
    test_divergence();
    test_unusable_verify();
    test_pa_change();
    test_apply_pending();
    test_slow_divergence();
    test_verdict_level();
    test_recheck_accept();
    test_recheck_reject();
    test_recheck_limits();
    test_accept_level();
    test_recheck_faults();
    test_saturation();
    test_trip();
    test_stop_unverified();
    test_timeouts();
    test_held_commit_trip();
    test_reset_mid_cycle();
    if (trace_fd != 0) $fclose(trace_fd);
    if (errors == 0) begin
      $display("PASS tdpd_sup_tb");
    end else begin
      $error("FAIL tdpd_sup_tb: %0d errors", errors);
    end
    $finish;
  end

  tdpd_unit_watchdog u_watchdog (.clk(clk));

endmodule
