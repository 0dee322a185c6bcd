// =============================================================================
// tdpd_sup_env.sv : supervisor unit, behavioural plant and monitors
// =============================================================================

module tdpd_sup_env;
  import tdpd_pkg::*;
  import tdpd_sup_tb_pkg::*;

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
  logic               cap_foreign = 1'b0;
  logic               foreign_busy = 1'b0;
  logic               align_hang = 1'b0;
  logic               pachar_hang = 1'b0;
  logic               learn_hang = 1'b0;
  cap_reason_e        cap_reason = CAP_OK;
  logic        [15:0] cap_overrange = '0;
  logic               align_fail = 1'b0;
  real                obs_power = 1.0e7;
  longint             obs_energy = -1;
  logic        [ 1:0] cap_decimation = '0;
  logic               align_obs_zero = 1'b0;
  real                pa_db = -30.0;
  real                pa_offset_db = 0.0;
  logic               pachar_sat = 1'b0;
  logic               learn_sat = 1'b0;
  real                set_quality           [int];
  real                plan                  [$];
  real                plan_default = -20.0;
  real                scatter               [$];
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
      .start  ((capctl.arm && !capctl.busy) || cap_foreign),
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

  // J, the observation samples that a complete capture writes
  function automatic longint written_samples();
    return (cap_decimation == '0) ? 16384 : (16384 >> cap_decimation) + 4;
  endfunction

  // the floor times J, the least energy of a usable capture
  function automatic longint energy_floor();
    return longint'(cfg.cfg.sup.obs_power_floor) * written_samples();
  endfunction

  always_comb begin
    capctl.reason          = cap_stopped ? CAP_STOPPED : cap_reason;
    capctl.decimation      = cap_decimation;
    capctl.obs_first       = '0;
    capctl.overrange_count = cap_overrange;
    if (capctl.reason != CAP_OK) begin
      capctl.length = '0;
      capctl.energy = '0;
    end else begin
      capctl.length = 15'd16384;
      capctl.energy = (obs_energy >= 0) ? ObsEnergyWidth'(obs_energy) :
          ObsEnergyWidth'(longint'(obs_power * real'(written_samples())));
    end
    alignctl.fail         = align_stopped || align_fail;
    alignctl.reason       = align_stopped ? ALIGN_STOPPED : align_fail ? ALIGN_QUALITY : ALIGN_OK;
    alignctl.err_energy   = energy_for(captured_db);
    alignctl.ref_energy   = energy_for(0.0);
    alignctl.obs_energy   = align_obs_zero ? '0 : 48'(longint'(obs_power * 15856.0));
    alignctl.block_length = 15'd15856;
    pachar_ctl.saturated  = pachar_sat;
    pachar_ctl.err_energy = energy_for(pa_db);
    pachar_ctl.ref_energy = energy_for(0.0);
    learn_ctl.saturated   = learn_sat;
    learn_ctl.err_energy  = '0;
    learn_ctl.ref_energy  = '0;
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
  int last_freeze_cycle;
  int mon_char_passes;
  int cap_done_cycle;
  int cap_to_align;
  logic cap_waiting;
  int rejected[int];

  task automatic fail(input string msg);
    $error("t=%0t %s", $time, msg);
    errors++;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      for (int e = 0; e < WinEvents; e++) ev_count[e] <= 0;
      mon_commits       <= 0;
      mon_confirms      <= 0;
      mon_rollbacks     <= 0;
      mon_baselines     <= 0;
      mon_copies        <= 0;
      mon_reset_models  <= 0;
      mon_ramp_downs    <= 0;
      mon_ramp_ups      <= 0;
      mon_trip_clears   <= 0;
      last_arm_cycle    <= 0;
      last_freeze_cycle <= -1;
      mon_char_passes   <= 0;
      cap_done_cycle    <= -1;
      cap_to_align      <= -1;
      cap_waiting       <= 1'b0;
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
      if (bankctl.baseline) mon_baselines <= mon_baselines + 1;
      if (bankctl.copy) mon_copies <= mon_copies + 1;
      if (pachar_ctl.reset_model) mon_reset_models <= mon_reset_models + 1;
      if (gain.ramp_down) mon_ramp_downs <= mon_ramp_downs + 1;
      if (gain.ramp_up) mon_ramp_ups <= mon_ramp_ups + 1;
      if (trip.clear) mon_trip_clears <= mon_trip_clears + 1;
      if (capctl.arm) last_arm_cycle <= cycle;
      if (win.events[EvFrozen]) last_freeze_cycle <= cycle;
      if (alignctl.start && alignctl.pass == PASS_CHAR) mon_char_passes <= mon_char_passes + 1;
      // cycles from a capture to the first alignment start after it
      if (capctl.done) begin
        cap_done_cycle <= cycle;
        cap_waiting    <= 1'b1;
      end else if (alignctl.start && cap_waiting) begin
        cap_to_align <= cycle - cap_done_cycle;
        cap_waiting  <= 1'b0;
      end else if (capctl.arm) begin
        cap_waiting <= 1'b0;
      end

      // a half-written shadow is never put on air
      if (set_of[bankctl.active] < 0) fail("half-written set is active");
      // a capture started by another source is the only one an arm may meet
      if (cap_foreign) begin
        foreign_busy <= 1'b1;
      end else if (capctl.done) begin
        foreign_busy <= 1'b0;
      end
      if (capctl.arm && capctl.busy && !foreign_busy) fail("arm sent to a busy capture unit");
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
                    alignctl.ref_energy, cfg.cfg.sup.divergence_margin, cfg.cfg.sup.recheck_margin,
                    cfg.cfg.sup.accept_level, ctl.apply_pending, outcome(), dut.best_q,
                    dut.level_q);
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
  task automatic pulse(input command_e command);
    case (command)
      CMD_START:      ctl.cmd_start <= 1'b1;
      CMD_STOP:       ctl.cmd_stop <= 1'b1;
      CMD_COLD_START: ctl.cmd_cold_start <= 1'b1;
      CMD_SWAP:       ctl.cmd_swap <= 1'b1;
      CMD_CLEAR_TRIP: ctl.cmd_clear_trip <= 1'b1;
      default:        ;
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
    cfg.cfg.cap.length_k          <= 5'd16;
    cap_hang       = 1'b0;
    cap_foreign    = 1'b0;
    align_hang     = 1'b0;
    pachar_hang    = 1'b0;
    learn_hang     = 1'b0;
    cap_reason     = CAP_OK;
    cap_overrange  = '0;
    align_fail     = 1'b0;
    obs_power      = 1.0e7;
    obs_energy     = -1;
    cap_decimation = '0;
    align_obs_zero = 1'b0;
    pa_db          = -30.0;
    pa_offset_db   = 0.0;
    pachar_sat     = 1'b0;
    learn_sat      = 1'b0;
    wb_hold        = 0;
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

  tdpd_unit_watchdog u_watchdog (.clk(clk));

endmodule
