// =============================================================================
// tdpd_sup_tb.sv : adaptation supervisor unit testbench
// =============================================================================

module tdpd_sup_tb;
  import tdpd_pkg::*;
  import tdpd_sup_tb_pkg::*;

  tdpd_sup_env env ();

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_cold_start_learn();
    logic [31:0] data;
    $display("test: cold start to learn with accepted sets");
    env.reset_all(MODE_LEARN);
    env.plan = '{-22.0, -24.0, -26.0, -27.0, -28.0};
    env.plan_default = -28.5;
    env.pulse(CMD_COLD_START);
    env.wait_commits(5, 40000);
    env.wait_cycles(600);
    if (env.mon_reset_models != 1) env.fail("reset_model not pulsed once at cold start");
    if (env.mon_baselines < 1) env.fail("no baseline after cold start");
    if (env.mon_confirms < 4) env.fail($sformatf("only %0d confirms", env.mon_confirms));
    if (env.mon_rollbacks != 0) env.fail("rollback with improving sets");
    if (env.mon_copies < 5) env.fail("no copy before each learn pass");
    if (env.refused_copies != 0) env.fail("copy refused");
    if (env.set_of[env.bankctl.last_good] < 4) env.fail("accepted sets not on air");
    env.expect_reg(AddrCommits, env.mon_commits, "commit counter");
    env.expect_reg(AddrRollbacks, 0, "rollback counter");
    env.expect_reg(AddrAccepted, env.mon_confirms, "accepted counter");
    env.expect_nmse(AddrPaNmse, -30.0, "PA NMSE");
    env.expect_nmse(AddrBestNmse, env.quality(env.set_of[env.bankctl.last_good]), "best NMSE");
    env.read(AddrStatus, data);
    if (!data[StRunning] || !data[StPaReady] || data[StFrozen]) env.fail("status after learning");
    if (env.ev_count[EvAccepted] != env.mon_confirms) env.fail("accepted events");
    env.pulse(CMD_STOP);
    env.wait_state(StateStopped, 5000, "stop");
    env.expect_safe_state("stop");
  endtask

  task automatic test_frozen_and_char();
    int cycles_before;
    $display("test: frozen and characterize-only modes");
    env.reset_all(MODE_FROZEN);
    env.pulse(CMD_START);
    env.wait_cycles(2000);
    if (env.pachar_starts != 0 || env.learn_starts != 0) env.fail("engine pass in frozen mode");
    if (env.cap_starts < 3) env.fail("frozen mode does not capture");
    env.expect_nmse(AddrSystemNmse, -20.0, "system NMSE in frozen mode");
    env.cfg.cfg.sup.mode <= MODE_CHAR;
    cycles_before = env.pachar_starts;
    env.wait_cycles(2000);
    if (env.pachar_starts <= cycles_before) env.fail("no characterization pass");
    if (env.learn_starts != 0 || env.mon_commits != 0)
      env.fail("learning in characterize-only mode");
  endtask

  task automatic test_divergence();
    int good;
    int char_before;
    $display("test: divergence, rollback and a second fault");
    env.reset_all(MODE_LEARN);
    env.plan = '{-23.0, -26.0, -15.0};
    env.plan_default = -28.0;
    env.pulse(CMD_COLD_START);
    env.wait_commits(3, 40000);
    // set 3 is verified and rejected
    env.wait_state(StateRollback, 4000, "rollback");
    env.wait_cycles(4);
    good = env.set_of[env.bankctl.active];
    if (good != 2) env.fail($sformatf("set %0d active after rollback, expected 2", good));
    if (!env.bankctl.verified) env.fail("rollback did not restore the last good bank");
    if (env.dut.pa_ready_q) env.fail("PA model still ready after divergence");
    // second fault: the re-characterization saturates, then learning saturates
    char_before = env.learn_starts;
    env.pachar_sat = 1'b1;
    env.wait_cycles(800);
    if (env.learn_starts != char_before) env.fail("learning resumed before re-characterization");
    env.pachar_sat = 1'b0;
    env.wait_commits(4, 20000);
    env.wait_cycles(700);
    if (env.set_of[env.bankctl.last_good] < 4) env.fail("learning did not resume after rollback");
    if (env.mon_rollbacks != 1) env.fail($sformatf("%0d rollbacks, expected 1", env.mon_rollbacks));
    env.expect_reg(AddrRollbacks, 1, "rollback counter");
    env.expect_nmse(AddrBestNmse, -28.0, "best NMSE after resume");
  endtask

  task automatic test_unusable_verify();
    logic [31:0] data;
    int          arm_cycle;
    $display("test: unusable verify capture rolls back first, then freezes");
    env.reset_all(MODE_LEARN);
    env.plan = '{-24.0, -26.0};
    env.plan_default = -26.5;
    env.pulse(CMD_COLD_START);
    env.wait_commits(2, 40000);
    // the verify capture of set 2 overranges
    env.cap_overrange = 16'd12;
    env.wait_state(StateRollback, 4000, "rollback on unusable capture");
    env.wait_cycles(3);
    if (!env.bankctl.verified || env.set_of[env.bankctl.active] != 1)
      env.fail("unverified set not rolled back");
    env.read(AddrStatus, data);
    if (!data[StFrozen] || data[StFreezeReason+:3] != FREEZE_OVERRANGE)
      env.fail("freeze reason not overrange");
    if (env.ev_count[EvFrozen] == 0) env.fail("no freeze event");
    if (env.last_freeze_cycle < env.last_rollback_cycle) env.fail("freeze before the rollback");
    // retry interval is kept
    arm_cycle = env.last_arm_cycle;
    env.wait_cycles(RetryInterval + 300);
    if (env.last_arm_cycle <= arm_cycle) env.fail("no retry");
    if (env.last_arm_cycle - arm_cycle < RetryInterval) env.fail("retry before the interval");
    // resume when the overrange clears
    env.cap_overrange = '0;
    env.wait_cycles(RetryInterval + 800);
    env.read(AddrStatus, data);
    if (data[StFrozen]) env.fail("no resume after the condition cleared");
    // low observation power is unusable too
    env.obs_power = 1.0e5;
    env.wait_cycles(RetryInterval + 800);
    env.read(AddrStatus, data);
    if (data[StFreezeReason+:3] != FREEZE_LOW_POWER) env.fail("low observation power not detected");
    env.obs_power  = 1.0e7;
    env.align_fail = 1'b1;
    env.wait_cycles(2 * RetryInterval + 800);
    env.read(AddrStatus, data);
    if (data[StFreezeReason+:3] != FREEZE_ALIGN) env.fail("alignment failure not detected");
    env.align_fail = 1'b0;
    env.cap_reason = CAP_GAP;
    env.wait_cycles(2 * RetryInterval + 800);
    env.read(AddrStatus, data);
    if (data[StFreezeReason+:3] != FREEZE_ABORT) env.fail("capture abort not detected");
    env.cap_reason = CAP_OK;
  endtask

  task automatic test_pa_change();
    logic [31:0] data;
    int          confirms;
    $display("test: PA change, baseline rule and rollback limit");
    env.reset_all(MODE_LEARN);
    env.plan = '{-24.0, -26.0, -27.0};
    env.plan_default = -27.2;
    env.pulse(CMD_COLD_START);
    env.wait_commits(3, 40000);
    // the PA changes while set 3 awaits verification: every set looks 6 dB worse
    env.pa_offset_db = 6.0;
    env.wait_state(StateRollback, 4000, "rollback after PA change");
    confirms = env.mon_confirms;
    env.wait_commits(env.mon_commits + 2, 60000);
    env.wait_cycles(700);
    if (env.mon_rollbacks != 1)
      env.fail($sformatf("%0d rollbacks after PA change, expected 1", env.mon_rollbacks));
    // the restored set measured 6 dB worse, beyond the margin, so it set the reference
    if (env.mon_confirms < confirms + 2) env.fail("learning did not continue after the PA change");
    env.expect_nmse(AddrBestNmse, -27.2 + 6.0, "reference after the PA change");
    // rollback limit: every new set diverges
    env.cfg.cfg.sup.rollback_limit <= 8'd2;
    env.plan.delete();
    env.plan_default = 0.0;
    env.wait_state(StateStopped, 200000, "learning stop by the rollback limit");
    env.read(AddrStatus, data);
    if (data[StRunning] || data[StFreezeReason+:3] != FREEZE_ROLLBACKS)
      env.fail("rollback limit status");
    if (env.ev_count[EvStopped] != 1) env.fail("learning-stopped event");
    env.expect_reg(AddrConsecutive, 2, "consecutive rollbacks");
    env.expect_safe_state("rollback limit");
  endtask

  task automatic test_apply_pending();
    int commits;
    int learn_before;
    int baselines;
    int char_passes;
    int waited = 0;
    $display("test: apply pending in steady learning reaches the safe point");
    env.reset_all(MODE_LEARN);
    env.plan = '{-24.0, -26.0, -27.0};
    env.pulse(CMD_COLD_START);
    env.wait_commits(2, 40000);
    // a set awaits verification
    env.wait_cycles(2);
    env.request_apply();
    commits      = env.mon_commits;
    learn_before = env.learn_starts;
    baselines    = env.mon_baselines;
    char_passes  = env.mon_char_passes;
    env.wait_cycles(2);
    while (env.ctl.apply_pending) @(posedge env.clk);
    if (env.applies != 1) env.fail("apply not taken");
    if (!env.bankctl.verified) env.fail("apply with a set awaiting verification");
    if (env.mon_commits != commits || env.learn_starts != learn_before)
      env.fail("engine pass before apply");
    while (env.mon_char_passes == char_passes && env.learn_starts == learn_before &&
           waited < 400) begin
      @(posedge env.clk);
      waited++;
    end
    if (env.mon_char_passes == char_passes) env.fail("no characterization after apply");
    if (env.learn_starts != learn_before) env.fail("learn pass before the characterization");
    env.wait_cycles(400 - waited);
    if (env.mon_baselines != baselines + 1) env.fail("no baseline after apply");
  endtask

  task automatic test_slow_divergence();
    $display("test: slow divergence of 0.8 dB per set against the best NMSE");
    env.reset_all(MODE_LEARN);
    env.set_quality[0] = -30.0;
    env.plan = '{-29.2, -28.4};
    env.pulse(CMD_COLD_START);
    env.wait_commits(2, 40000);
    env.wait_state(StateRollback, 4000, "rollback");
    env.wait_cycles(4);
    if (env.mon_confirms != 1) env.fail("set 1 not accepted once");
    if (env.set_of[env.bankctl.active] != 1) env.fail("set 2 not rolled back");
    env.expect_nmse(AddrBestNmse, -30.0, "best NMSE kept");
  endtask

  task automatic test_verdict_level();
    $display("test: verdict against the level and the best NMSE");
    env.reset_all(MODE_LEARN);
    env.set_quality[0] = -30.0;
    // Set 2 lies 1.5 dB above the best of set 1 but within the margin of the
    // level (-30.25 dB). Sets 2 to 6 pull the level to -29.67 dB, so set 7 at
    // -28.7 dB is within the margin of the level and beyond twice the margin
    // of the best.
    env.plan = '{-31.0, -29.5, -29.5, -29.5, -29.5, -29.5, -28.7};
    env.pulse(CMD_COLD_START);
    env.wait_commits(7, 100000);
    env.wait_state(StateRollback, 4000, "rollback");
    env.wait_cycles(4);
    if (env.mon_confirms != 6)
      env.fail($sformatf("%0d sets accepted, expected 6", env.mon_confirms));
    if (env.mon_rollbacks != 1) env.fail($sformatf("%0d rollbacks, expected 1", env.mon_rollbacks));
    if (env.set_of[env.bankctl.active] != 6) env.fail("set 7 not rolled back to set 6");
    env.expect_nmse(AddrBestNmse, -31.0, "best NMSE of set 1");
  endtask

  task automatic test_saturation();
    int active_set;
    int commits;
    $display("test: engine saturation during write-back leaves the active bank");
    env.reset_all(MODE_LEARN);
    env.plan = '{-24.0, -26.0};
    env.pulse(CMD_COLD_START);
    env.wait_commits(1, 40000);
    env.wait_cycles(700);
    // a set held for a recheck is rolled back later, so wait for a verified set
    env.wait_verified(4000);
    env.learn_sat = 1'b1;
    active_set = env.set_of[env.bankctl.active];
    commits = env.mon_commits;
    env.wait_cycles(1500);
    if (env.mon_commits != commits) env.fail("commit after saturation");
    if (env.set_of[env.bankctl.active] != active_set) env.fail("active bank changed on saturation");
    if (env.ev_count[EvSaturate] == 0) env.fail("no saturation event");
    env.learn_sat = 1'b0;
    env.wait_commits(commits + 1, 10000);
    env.wait_cycles(700);
    if (env.set_of[env.bankctl.last_good] != 2) env.fail("no learning after saturation");
  endtask

  task automatic test_trip();
    logic [31:0] data;
    int          arms;
    $display("test: output-power trip");
    env.reset_all(MODE_LEARN);
    env.plan = '{-24.0, -26.0};
    env.pulse(CMD_COLD_START);
    env.wait_commits(1, 40000);
    env.wait_cycles(5);
    env.trip.trip <= 1'b1;
    env.wait_cycles(300);
    if (env.mon_ramp_downs != 1) env.fail("no ramp-down");
    env.expect_safe_state("trip");
    env.read(AddrStatus, data);
    if (!data[StTripped] || !data[StFrozen] || data[StFreezeReason+:3] != FREEZE_TRIP)
      env.fail("trip status");
    if (env.ev_count[EvTrip] != 1) env.fail("trip event");
    arms = env.cap_starts;
    env.wait_cycles(3000);
    if (env.cap_starts != arms) env.fail("capture while tripped");
    env.pulse(CMD_CLEAR_TRIP);
    env.wait_cycles(3);
    if (env.mon_trip_clears != 1 || env.mon_ramp_ups != 1) env.fail("clear trip");
    env.wait_cycles(1500);
    if (env.cap_starts == arms) env.fail("no capture after clear trip");
    env.read(AddrStatus, data);
    if (data[StTripped] || data[StFrozen]) env.fail("status after clear trip");
  endtask

  // A capture started by another source at the edge that ends the arm
  // decision makes the unit ignore the arm pulse. The supervisor stays in the
  // arm state, counts no cycle and arms again once the unit is idle.
  task automatic test_foreign_capture();
    int          starts;
    int          aligns;
    logic [31:0] data;
    $display("test: capture started elsewhere at the arm decision");
    env.reset_all(MODE_FROZEN);
    env.pulse(CMD_START);
    @(negedge env.clk);
    while (!env.dut.arm_d) @(negedge env.clk);
    starts = env.cap_starts;
    aligns = env.align_starts;
    env.cap_foreign = 1'b1;
    @(negedge env.clk);
    env.cap_foreign = 1'b0;
    if (!(env.capctl.arm && env.capctl.busy)) env.fail("arm pulse did not meet the busy unit");
    while (env.capctl.busy) begin
      if (env.dut.state_q != StateArm) env.fail("capture state entered on an ignored arm");
      @(negedge env.clk);
    end
    repeat (4) @(negedge env.clk);
    if (env.dut.state_q != StateCapture) env.fail("no arm after the other capture ended");
    if (env.cap_starts != starts + 2) env.fail("the supervisor did not start its own capture");
    if (env.align_starts != aligns) env.fail("the other capture was evaluated");
    env.read(AddrCycles, data);
    if (data != 32'd1) env.fail($sformatf("SUP_CYCLES %0d after one taken arm", data));
    env.wait_cycles(2000);
    if (env.align_starts == aligns) env.fail("own capture not evaluated");
    env.pulse(CMD_STOP);
    env.wait_state(StateStopped, 5000, "stop");
  endtask

  task automatic test_stop_unverified();
    $display("test: stop with an unverified set");
    env.reset_all(MODE_LEARN);
    env.plan = '{-24.0, -26.0};
    env.pulse(CMD_COLD_START);
    env.wait_commits(2, 40000);
    env.wait_cycles(3);
    if (env.bankctl.verified) env.fail("set not awaiting verification");
    env.pulse(CMD_STOP);
    env.wait_state(StateStopped, 3000, "stop");
    env.expect_safe_state("stop");
    if (env.set_of[env.bankctl.active] != 1) env.fail("stop did not roll back");
    if (env.ctl.running || !env.ctl.safe) env.fail("running or not safe after stop");
    // firmware swap only while stopped
    env.pulse(CMD_SWAP);
    env.wait_cycles(3);
    if (env.set_of[env.bankctl.active] != 2 || !env.bankctl.verified) env.fail("firmware swap");
    env.pulse(CMD_START);
    env.wait_cycles(5);
    env.pulse(CMD_SWAP);
    env.wait_cycles(3);
    if (env.set_of[env.bankctl.active] != 2) env.fail("swap taken while running");
    env.pulse(CMD_STOP);
    env.wait_state(StateStopped, 3000, "stop");
  endtask

  task automatic test_timeouts();
    logic [31:0] data;
    $display("test: timeouts");
    env.reset_all(MODE_LEARN);
    env.write(AddrPassTimeout, 32'd2000);
    env.learn_hang = 1'b1;
    env.pulse(CMD_COLD_START);
    env.wait_state(StateLearn, 40000, "learn pass");
    env.wait_state(StateHalt, 2100, "learn timeout");
    env.wait_state(StateIdle, 2000, "safe state after learn timeout");
    env.expect_safe_state("learn timeout");
    env.read(AddrStatus, data);
    if (data[StTimeout+:3] != TimeoutLearn || data[StFreezeReason+:3] != FREEZE_ABORT)
      env.fail("learn timeout status");
    if (env.learn_stops == 0) env.fail("learn engine not stopped");
    if (env.ev_count[EvTimeout] == 0) env.fail("no timeout event");
    env.learn_hang = 1'b0;
    // capture bound is the trigger timeout plus the tail
    env.cap_hang   = 1'b1;
    env.cfg.cfg.cap.timeout <= 32'd1000;
    env.wait_state(StateCapture, 4000, "capture");
    env.wait_state(StateHalt, 1000 + 32768 + 10, "capture timeout");
    env.wait_cycles(20);
    if (env.cap_stops == 0) env.fail("capture not stopped");
    env.read(AddrStatus, data);
    if (data[StTimeout+:3] != TimeoutCapture) env.fail("capture timeout status");
    env.cap_hang   = 1'b0;
    env.align_hang = 1'b1;
    env.wait_state(StateEvaluate, 40000, "alignment");
    env.wait_state(StateHalt, 131072 + 10, "alignment timeout");
    env.wait_cycles(100);
    if (env.align_stops == 0) env.fail("alignment not stopped");
    env.read(AddrStatus, data);
    if (data[StTimeout+:3] != TimeoutAlign) env.fail("alignment timeout status");
    env.align_hang  = 1'b0;
    env.pachar_hang = 1'b1;
    env.wait_state(StateLearn, 40000, "learn pass");
    env.wait_state(StateHalt, 2100, "PA engine timeout");
    env.wait_cycles(300);
    env.read(AddrStatus, data);
    if (data[StTimeout+:3] != TimeoutPachar) env.fail("PA engine timeout status");
    env.expect_safe_state("PA engine timeout");
    env.pachar_hang = 1'b0;
  endtask

  // The learning engine keeps its write-back open past done, so the commit is
  // held by the bank unit. A trip comes during the bank wait after the commit.
  // Before the held commit goes through, the path must either roll it back or
  // report the expired bank wait with TIMEOUT = 5, within 2,312 cycles.
  task automatic hold_commit_then_trip(input int hold, output int trip_cycle, output int end_cycle,
                                       output int before_set);
    env.wb_hold = hold;
    env.wait_commits(1, 40000);
    before_set = env.set_of[env.bankctl.active];
    env.wait_cycles(60);
    if (!env.bankctl.busy || env.dut.state_q != StateBankWait)
      env.fail("commit not held in the bank wait");
    env.trip.trip <= 1'b1;
    trip_cycle = env.cycle;
    env.wait_cycles(2);
    while (!(env.dut.state_q inside {StateStopped, StateIdle}) && env.cycle - trip_cycle < 4000)
      @(posedge env.clk);
    end_cycle = env.cycle;
    $display("trip path of %0d cycles", end_cycle - trip_cycle);
    if (end_cycle - trip_cycle > 2312) begin
      env.fail($sformatf("trip path took %0d cycles", end_cycle - trip_cycle));
    end
  endtask

  task automatic test_held_commit_trip();
    logic [31:0] data;
    int          trip_cycle;
    int          end_cycle;
    int          before_set;
    int          timeouts;
    $display("test: trip while the commit is held past the bank bound");
    env.reset_all(MODE_LEARN);
    env.plan = '{-24.0};
    env.pulse(CMD_COLD_START);
    hold_commit_then_trip(1300, trip_cycle, end_cycle, before_set);
    env.read(AddrStatus, data);
    if (data[StTimeout+:3] != TimeoutBank)
      env.fail($sformatf("TIMEOUT %0d after an expired bank wait", data[StTimeout+:3]));
    if (!data[StFrozen] || data[StFreezeReason+:3] != FREEZE_TRIP)
      env.fail("trip freeze after held commit");
    if (!env.bankctl.verified && data[StTimeout+:3] != TimeoutBank)
      env.fail("unverified set without TIMEOUT = 5");
    if (env.ev_count[EvTimeout] == 0) env.fail("no timeout event for the bank wait");
    env.read(AddrTimeouts, data);
    timeouts = int'(data);
    if (timeouts == 0) env.fail("bank wait not counted as a timeout");
    // the held commit goes through later, the supervisor stays frozen
    env.wait_cycles(1400);
    if (env.bankctl.busy) env.fail("held commit never released");
    if (env.dut.state_q != StateIdle) env.fail("supervisor left the idle state while tripped");

    $display("test: trip while the commit is held inside the bank bound");
    env.reset_all(MODE_LEARN);
    env.plan = '{-24.0};
    env.pulse(CMD_COLD_START);
    hold_commit_then_trip(800, trip_cycle, end_cycle, before_set);
    env.read(AddrStatus, data);
    if (data[StTimeout+:3] != TimeoutNone)
      env.fail($sformatf("TIMEOUT %0d without an expired wait", data[StTimeout+:3]));
    if (data[StFreezeReason+:3] != FREEZE_TRIP) env.fail("trip freeze after held commit");
    env.expect_safe_state("held commit and trip");
    if (env.set_of[env.bankctl.active] != before_set) env.fail("held commit not rolled back");
    if (env.mon_rollbacks != 1) env.fail($sformatf("%0d rollbacks, expected 1", env.mon_rollbacks));
    if (end_cycle - trip_cycle < 500) env.fail("path ended before the held commit went through");
  endtask

  task automatic test_reset_mid_cycle();
    $display("test: reset mid-cycle");
    env.reset_all(MODE_LEARN);
    env.plan = '{-24.0};
    env.pulse(CMD_COLD_START);
    env.wait_state(StateLearn, 40000, "learn pass");
    env.wait_cycles(30);
    env.rst_n <= 1'b0;
    env.wait_cycles(3);
    env.rst_n <= 1'b1;
    env.wait_cycles(2);
    if (env.ctl.running || !env.ctl.safe) env.fail("not stopped after reset");
    if (env.capctl.arm || env.alignctl.start || env.pachar_ctl.start || env.learn_ctl.start)
      env.fail("command");
    env.expect_reg(AddrCommits, 0, "counters after reset");
    env.pulse(CMD_COLD_START);
    env.wait_commits(1, 40000);
  endtask


  // ---------------------------------------------------------------------------
  // Recheck of a doubtful set
  // ---------------------------------------------------------------------------
  // Identity at -30 dB, then sets at -32, -33 and -34 dB. Set 1 moves the
  // level to -30.5 dB and the best to -32 dB, so set 2 read 4 dB worse (-29 dB)
  // misses the bound of -30 dB and lies within the 6 dB recheck margin.
  task automatic start_recheck_case(input real first_read, input real second_read = 0.0);
    env.reset_all(MODE_LEARN);
    env.set_quality[0] = -30.0;
    env.plan = '{-32.0, -33.0, -34.0};
    env.plan_default = -34.0;
    env.pulse(CMD_COLD_START);
    env.wait_commits(2, 40000);
    env.scatter.push_back(first_read);
    env.scatter.push_back(second_read);
  endtask

  task automatic wait_recheck(input logic want, input int limit);
    logic [31:0] data;
    int          waited = 0;
    do begin
      env.wait_cycles(20);
      env.read(AddrStatus, data);
      waited += 20;
    end while (data[StRecheck] != want && waited < limit);
    if (data[StRecheck] != want) env.fail($sformatf("recheck flag not %0d", want));
    if (want && !data[StVerifyPending]) env.fail("held set not pending verification");
  endtask

  task automatic test_recheck_accept();
    int rollbacks;
    $display("test: doubtful set held, then accepted on the recheck");
    start_recheck_case(4.0);
    rollbacks = env.mon_rollbacks;
    wait_recheck(1'b1, 3000);
    env.expect_reg(AddrRechecks, 1, "recheck counter");
    if (env.set_of[env.bankctl.active] != 2 || env.bankctl.verified)
      env.fail("held set not on air");
    if (env.ev_count[EvAccepted] != env.mon_confirms) env.fail("event at the hold");
    wait_recheck(1'b0, 3000);
    env.wait_cycles(4);
    if (!env.bankctl.verified || env.set_of[env.bankctl.last_good] != 2)
      env.fail("held set not accepted");
    if (env.mon_rollbacks != rollbacks) env.fail("rollback of a set that recovered");
    env.expect_reg(AddrRechecks, 1, "recheck counter after the accept");
    env.expect_nmse(AddrBestNmse, -33.0, "best NMSE after the recheck");
  endtask

  task automatic test_recheck_reject();
    logic [31:0] data;
    $display("test: doubtful set held, then rolled back on the recheck");
    start_recheck_case(4.0, 4.0);
    wait_recheck(1'b1, 3000);
    env.wait_state(StateRollback, 3000, "rollback after the recheck");
    env.wait_cycles(4);
    if (env.set_of[env.bankctl.active] != 1 || !env.bankctl.verified)
      env.fail("held set not rolled back");
    if (env.mon_rollbacks != 1) env.fail($sformatf("%0d rollbacks, expected 1", env.mon_rollbacks));
    env.read(AddrStatus, data);
    if (data[StRecheck]) env.fail("recheck flag kept after the rollback");
    env.expect_reg(AddrRechecks, 1, "recheck counter");
    env.expect_reg(AddrConsecutive, 1, "consecutive rollbacks");
  endtask

  task automatic test_recheck_limits();
    $display("test: no recheck beyond its margin, with a zero margin or an apply pending");
    // -20 dB lies 10.5 dB above the level, beyond the recheck margin
    start_recheck_case(13.0);
    env.wait_state(StateRollback, 3000, "rollback beyond the recheck margin");
    env.expect_reg(AddrRechecks, 0, "recheck beyond the margin");
    // a zero recheck margin rolls back at once
    start_recheck_case(4.0);
    env.cfg.cfg.sup.recheck_margin <= '0;
    env.wait_state(StateRollback, 3000, "rollback with no recheck margin");
    env.expect_reg(AddrRechecks, 0, "recheck with a zero margin");
    // an apply pending at the verdict rolls back at once
    start_recheck_case(4.0);
    env.request_apply();
    env.wait_state(StateRollback, 3000, "rollback with an apply pending");
    env.expect_reg(AddrRechecks, 0, "recheck with an apply pending");
    while (env.ctl.apply_pending) @(posedge env.clk);
    if (env.applies != 1) env.fail("apply not taken after the rollback");
  endtask

  task automatic test_accept_level();
    $display("test: acceptance level accepts a set that misses the references");
    start_recheck_case(4.0);
    env.cfg.cfg.sup.accept_level <= 16'hE400;  // -28 dB
    env.wait_commits(3, 6000);
    if (env.mon_rollbacks != 0) env.fail("rollback of a set below the acceptance level");
    env.expect_reg(AddrRechecks, 0, "recheck of a set below the acceptance level");
    env.expect_nmse(AddrBestNmse, -32.0, "best NMSE after the acceptance level");
  endtask

  task automatic test_recheck_faults();
    logic [31:0] data;
    $display("test: held set rolled back by an unusable capture and by a stop");
    start_recheck_case(4.0);
    wait_recheck(1'b1, 3000);
    env.cap_overrange = 16'd3;
    env.wait_state(StateRollback, 3000, "rollback of a held set on an unusable capture");
    env.wait_cycles(4);
    env.read(AddrStatus, data);
    if (data[StRecheck] || !data[StFrozen]) env.fail("held set after an unusable capture");
    if (env.set_of[env.bankctl.active] != 1)
      env.fail("held set not rolled back on an unusable capture");
    env.cap_overrange = '0;
    start_recheck_case(4.0);
    wait_recheck(1'b1, 3000);
    env.pulse(CMD_STOP);
    env.wait_state(StateStopped, 3000, "stop with a held set");
    env.read(AddrStatus, data);
    if (data[StRecheck]) env.fail("recheck flag kept after a stop");
    if (env.set_of[env.bankctl.active] != 1) env.fail("held set not rolled back on a stop");
    env.expect_safe_state("stop with a held set");
  endtask


  // ---------------------------------------------------------------------------
  // Observation power of the capture
  // ---------------------------------------------------------------------------
  // Expects a freeze with the given reason from the first capture after the
  // start, and no alignment start in any cycle of the run.
  task automatic expect_unusable_start(input logic [2:0] reason, input string what);
    logic [31:0] data;
    env.pulse(CMD_COLD_START);
    env.wait_cycles(3 * RetryInterval);
    env.read(AddrStatus, data);
    if (!data[StFrozen] || data[StFreezeReason+:3] != reason)
      env.fail($sformatf(
               "%s: frozen %0d with reason %0d, expected reason %0d",
               what,
               data[StFrozen],
               data[StFreezeReason+:3],
               reason
               ));
    if (env.cap_starts < 2) env.fail($sformatf("%s: no retry of the capture", what));
    if (env.align_starts != 0)
      env.fail($sformatf("%s: %0d alignment starts", what, env.align_starts));
    if (env.ev_count[EvFrozen] == 0) env.fail($sformatf("%s: no freeze event", what));
  endtask

  task automatic test_low_power_first(input logic [1:0] decimation);
    int arms;
    $display("test: low observation power at r = %0d freezes before the alignment", decimation);
    env.reset_all(MODE_LEARN);
    env.cap_decimation = decimation;
    env.obs_power = 1.0e5;
    expect_unusable_start(FREEZE_LOW_POWER, "low power");
    // the freeze ends once the power returns
    env.obs_power = 1.0e7;
    arms = env.cap_starts;
    env.wait_cycles(RetryInterval + 600);
    if (env.cap_starts == arms || env.align_starts == 0)
      env.fail("no alignment after the power returned");
    // the power check adds no cycle: the start state and its register
    if (env.cap_to_align != 2)
      env.fail($sformatf("alignment started %0d cycles after done, expected 2", env.cap_to_align));
  endtask

  task automatic test_power_at_floor();
    logic [31:0] data;
    $display("test: observation energy at the floor times J");
    for (int r = 0; r < 4; r += 2) begin
      // exactly the floor times J is usable
      env.reset_all(MODE_LEARN);
      env.cap_decimation = 2'(r);
      env.obs_energy = env.energy_floor();
      env.pulse(CMD_COLD_START);
      env.wait_cycles(RetryInterval);
      env.read(AddrStatus, data);
      if (data[StFrozen]) env.fail($sformatf("r = %0d: frozen at the floor", r));
      if (env.align_starts == 0) env.fail($sformatf("r = %0d: no alignment at the floor", r));
      // one below is not
      env.reset_all(MODE_LEARN);
      env.cap_decimation = 2'(r);
      env.obs_energy = env.energy_floor() - 1;
      expect_unusable_start(FREEZE_LOW_POWER, $sformatf("r = %0d, one below the floor", r));
    end
    // the energy of the evaluate pass no longer decides
    env.reset_all(MODE_LEARN);
    env.cap_decimation = 2'd3;
    env.align_obs_zero = 1'b1;
    env.pulse(CMD_COLD_START);
    env.wait_cycles(RetryInterval);
    env.read(AddrStatus, data);
    if (data[StFrozen]) env.fail("frozen on the observation energy of the evaluate pass");
  endtask

  task automatic test_power_order();
    $display("test: abort and overrange come before low observation power");
    env.reset_all(MODE_LEARN);
    env.cap_decimation = 2'd2;
    env.obs_power = 1.0e5;
    env.cap_overrange = 16'd7;
    expect_unusable_start(FREEZE_OVERRANGE, "overrange with low power");
    env.reset_all(MODE_LEARN);
    env.cap_decimation = 2'd2;
    env.obs_power = 1.0e5;
    env.cap_overrange = 16'd7;
    env.cap_reason = CAP_OBS_MISS;
    expect_unusable_start(FREEZE_ABORT, "abort with low power");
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
    test_foreign_capture();
    test_timeouts();
    test_held_commit_trip();
    test_reset_mid_cycle();
    test_low_power_first(2'd0);
    test_low_power_first(2'd2);
    test_power_at_floor();
    test_power_order();
    if (env.trace_fd != 0) $fclose(env.trace_fd);
    if (env.errors == 0) begin
      $display("PASS tdpd_sup_tb");
    end else begin
      $error("FAIL tdpd_sup_tb: %0d errors", env.errors);
    end
    $finish;
  end


endmodule
