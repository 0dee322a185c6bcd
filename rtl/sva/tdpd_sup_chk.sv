// =============================================================================
// tdpd_sup_chk.sv : supervisor bank, safe point and recovery checks
// =============================================================================

module tdpd_sup_chk
  import tdpd_sup_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input state_e                                state,
    input state_e                                state_next,
    input timer_t                                timer,
    input logic                                  expired,
    input logic                                  units_idle,
    input logic                                  stop_req,
    input logic                                  trip_req,
    input logic                                  finish_stopped,
    input logic                                  copy,
    input logic                                  swap,
    input logic                                  commit,
    input logic                                  rollback,
    input logic                                  confirm,
    input logic                                  baseline,
    input logic                                  busy,
    input logic                                  verified,
    input logic                                  safe,
    input logic                                  apply_pending,
    input logic                                  arm,
    input logic                                  align_start,
    input logic                                  pachar_start,
    input logic                                  learn_start,
    input logic                                  timeout_bank,
    input logic                                  accept,
    input logic                                  hold,
    input logic                                  recheck,
    input logic                                  running,
    input logic                                  cmd_stop,
    input logic                                  cmd_swap,
    input logic                                  trip,
    input logic                                  apply,
    input logic                                  structure_change,
    input logic                                  cap_busy,
    input logic                                  cap_done,
    input logic                                  cap_usable,
    input logic   [tdpd_pkg::ObsEnergyWidth-1:0] cap_energy,
    input logic   [    tdpd_pkg::CapAddrWidth:0] cap_length,
    input logic   [    tdpd_pkg::DecimWidth-1:0] cap_decimation,
    input logic   [                        31:0] power_floor,
    input logic                                  align_busy,
    input logic                                  align_done,
    input logic                                  align_fail,
    input logic                                  align_evaluate,
    input logic                                  pachar_busy,
    input logic                                  pachar_done,
    input logic                                  learn_busy,
    input logic                                  learn_done,
    input logic                                  accepted_event,
    input logic                                  rollback_event,
    input logic                                  timeout_event,
    input logic                                  unit_stop
);

  // halt, its wait, a rollback and a bank wait, plus the entry cycles
  localparam int unsigned FaultBound = HaltBound + 2 * (BankBound + 1) + 8;

  // the NMSE of a pass is judged no earlier than this many cycles after its done
  localparam int unsigned NmseLatency = 8;

  // units under command
  localparam int unsigned UnitCapture = 0;
  localparam int unsigned UnitAlign = 1;
  localparam int unsigned UnitPachar = 2;
  localparam int unsigned UnitLearn = 3;

  default clocking cb @(posedge clk);
  endclocking

  // An attempt at the last reset edge is not disabled, and $past at the next
  // edge reads the state before reset, so checks across an edge take rst_n.
  default disable iff (!rst_n);

  logic any_bank;

  assign any_bank = copy | swap | commit | rollback | confirm | baseline;

  // observation power of the capture result, against the floor times J
  longint unsigned written;
  logic            power_low;
  logic            result_usable;

  assign written = (cap_decimation == '0) ? longint'(cap_length) :
      (longint'(cap_length) >> cap_decimation) + 4;
  assign power_low = longint'(cap_energy) < longint'(power_floor) * written;
  assign result_usable = cap_usable && !power_low;

  // bank commands
  a_one_bank_command :
  assert property ($onehot0({copy, swap, commit, rollback, confirm, baseline}));

  a_bank_command_not_busy :
  assert property (any_bank |-> !busy);

  a_no_commit_unverified :
  assert property (commit |-> verified);

  a_no_copy_unverified :
  assert property (copy |-> verified);

  // ---------------------------------------------------------------------------
  // Reference state kept from the interfaces
  // ---------------------------------------------------------------------------
  logic       set_verified_q;
  logic       swap_wait_q;
  logic       started_q;
  logic       capture_owed_q;
  logic       low_power_q;
  logic [3:0] settle_q;
  logic       trip_q;
  logic       halting_q;
  logic       halt_now;
  logic       units_busy;
  logic [3:0] unit_start;
  logic [3:0] unit_busy;
  logic [3:0] owned_q;
  logic       pass_done;
  logic       evaluated;

  // A stop, a new trip or a timeout may end a cycle between two unit steps,
  // and a unit may still report done after its stop pulse.
  assign halt_now = cmd_stop || (trip && !trip_q) || timeout_event || unit_stop || halting_q;
  assign unit_start = {learn_start, pachar_start, align_start, arm};
  assign unit_busy = {learn_busy, pachar_busy, align_busy, cap_busy};
  assign units_busy = |(owned_q & unit_busy);
  assign evaluated = align_done && !align_fail && align_evaluate && owned_q[UnitAlign];
  assign pass_done  = (align_done && !align_fail && owned_q[UnitAlign]) ||
      (pachar_done && owned_q[UnitPachar]) || (learn_done && owned_q[UnitLearn]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_verified_q <= 1'b1;
      swap_wait_q    <= 1'b0;
      started_q      <= 1'b0;
      owned_q        <= '0;
      capture_owed_q <= 1'b0;
      low_power_q    <= 1'b0;
      settle_q       <= '0;
      trip_q         <= 1'b0;
      halting_q      <= 1'b0;
    end else begin
      trip_q <= trip;

      if (arm) begin
        halting_q <= 1'b0;
      end else if (halt_now) begin
        halting_q <= 1'b1;
      end

      // active set against the last good bank, from the operations issued
      if (commit) begin
        set_verified_q <= 1'b0;
      end else if (confirm || rollback || swap || (apply && structure_change)) begin
        set_verified_q <= 1'b1;
      end

      if (swap) begin
        swap_wait_q <= 1'b0;
      end else if (cmd_swap && !running) begin
        swap_wait_q <= 1'b1;
      end

      started_q <= |unit_start;

      // Firmware may run a unit while the supervisor is stopped, so only a
      // pass that the supervisor started counts, until its busy falls.
      owned_q   <= unit_start | (owned_q & unit_busy);

      if (align_start || halt_now) begin
        capture_owed_q <= 1'b0;
      end else if (cap_done && result_usable && owned_q[UnitCapture]) begin
        capture_owed_q <= 1'b1;
      end

      if (arm) begin
        low_power_q <= 1'b0;
      end else if (cap_done && power_low && owned_q[UnitCapture]) begin
        low_power_q <= 1'b1;
      end

      if (halt_now) begin
        settle_q <= '0;
      end else if (pass_done) begin
        settle_q <= 4'(NmseLatency);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  // a capture below the power floor never reaches the alignment
  a_no_align_after_low_power :
  assert property (align_start |-> !low_power_q);

  // ---------------------------------------------------------------------------
  // Safe point
  // ---------------------------------------------------------------------------
  // no unit runs or was just started, and no capture result waits on a step
  a_safe_is_idle :
  assert property (safe |-> !units_busy && !started_q && !capture_owed_q && settle_q == '0);

  // no commit since the last confirm, rollback, swap or structure change
  a_safe_is_verified :
  assert property (safe |-> set_verified_q && !busy && !swap_wait_q);

  // An apply pending at the safe point keeps the supervisor idle until it is
  // taken. A firmware swap that waits may take it off the safe point meanwhile.
  logic apply_held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply_held_q <= 1'b0;
    end else begin
      apply_held_q <= apply_pending && (apply_held_q || safe);
    end
  end

  a_safe_held_for_apply :
  assert property (apply_held_q |-> !(arm || align_start || pachar_start || learn_start));

  a_no_start_at_safe_point :
  assert property (safe |-> !(arm || align_start || pachar_start || learn_start));

  // ---------------------------------------------------------------------------
  // Verdicts, seen as confirms, rollbacks and the window's events
  // ---------------------------------------------------------------------------
  logic [1:0] verdicts_q;
  logic       measured_q;
  logic       measured_apply_q;
  logic       held_q;
  logic       outcome;

  // a set leaves verification by a confirm, a rollback or a new active set
  assign outcome = confirm || rollback || commit || swap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdicts_q       <= '0;
      measured_q       <= 1'b0;
      measured_apply_q <= 1'b0;
      held_q           <= 1'b0;
    end else begin
      if (arm || commit) begin
        verdicts_q <= '0;
      end else if ((accepted_event || rollback_event) && verdicts_q != '1) begin
        verdicts_q <= verdicts_q + 1'b1;
      end

      if (outcome || halt_now) begin
        measured_q       <= 1'b0;
        measured_apply_q <= 1'b0;
      end else if (evaluated && !verified) begin
        measured_q       <= 1'b1;
        measured_apply_q <= apply_pending;
      end else if (arm) begin
        measured_q       <= 1'b0;
        measured_apply_q <= 1'b0;
      end

      if (outcome) begin
        held_q <= 1'b0;
      end else if (arm && measured_q) begin
        held_q <= 1'b1;
      end
    end
  end

  a_one_verdict :
  assert property (accepted_event || rollback_event |-> verdicts_q == '0);

  a_accept_confirms :
  assert property ($past(rst_n) |-> accepted_event == $past(confirm));

  // a measured set that reaches the next arm without a verdict was held
  a_hold_once :
  assert property (arm && measured_q |-> !held_q);

  a_hold_unverified :
  assert property (arm && measured_q |-> !measured_apply_q);

  a_hold_ends_cycle :
  assert property (pachar_start || learn_start |-> verified && !measured_q);

  a_recheck_from_hold :
  assert property ($rose(recheck) |-> $past(hold));

  a_recheck_cleared :
  assert property (accept || rollback |=> !recheck);

  // The recheck port is the flag register. The status bit masks it with
  // verified, which would make a_recheck_unverified hold by construction.
  a_recheck_unverified :
  assert property (recheck |-> !verified);

  // recovery reaches the safe state in bounded time
  logic        in_fault_q;
  logic [15:0] fault_cycles_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_fault_q     <= 1'b0;
      fault_cycles_q <= '0;
    end else if (state == ST_HALT) begin
      in_fault_q     <= 1'b1;
      fault_cycles_q <= 16'd1;
    end else if (state == ST_IDLE || state == ST_STOPPED) begin
      in_fault_q     <= 1'b0;
      fault_cycles_q <= '0;
    end else if (in_fault_q) begin
      fault_cycles_q <= fault_cycles_q + 16'd1;
    end
  end

  a_fault_bounded :
  assert property (fault_cycles_q <= 16'(FaultBound));

  a_fault_path_states :
  assert property (in_fault_q |-> state inside {ST_HALT, ST_HALT_WAIT, ST_ROLLBACK, ST_BANK_WAIT,
      ST_IDLE, ST_STOPPED});

  a_fault_ends_safe :
  assert property (in_fault_q && (state == ST_IDLE || state == ST_STOPPED) && !timeout_bank |->
      verified);

  a_fault_ends_no_bank_op :
  assert property (in_fault_q && (state == ST_IDLE || state == ST_STOPPED) && !timeout_bank |->
      !busy);

  a_fault_ends_units_idle :
  assert property (in_fault_q && (state == ST_IDLE || state == ST_STOPPED) |-> units_idle);

  // recovery path: halt, unit wait, rollback, bank wait
  logic in_path;

  assign in_path = state inside {ST_ROLLBACK, ST_BANK_WAIT, ST_HALT, ST_HALT_WAIT};

  a_halt_wait_timer :
  assert property (state == ST_HALT_WAIT |-> timer <= TimerWidth'(HaltBound));

  a_bank_wait_timer :
  assert property (state inside {ST_ROLLBACK, ST_BANK_WAIT} |-> timer <= TimerWidth'(BankBound));

  a_wait_ends_on_expiry :
  assert property (in_path && expired |-> state_next != state);

  a_halt_next :
  assert property (state == ST_HALT |-> state_next == ST_HALT_WAIT);

  a_halt_wait_next :
  assert property (state == ST_HALT_WAIT |->
      state_next inside {ST_HALT_WAIT, ST_ROLLBACK, ST_BANK_WAIT});

  a_halt_wait_units :
  assert property (state == ST_HALT_WAIT && state_next != ST_HALT_WAIT |-> units_idle || expired);

  a_halt_wait_bank_free :
  assert property (state == ST_HALT_WAIT && state_next == ST_BANK_WAIT |-> verified && !busy);

  a_rollback_next :
  assert property (state == ST_ROLLBACK |->
      state_next inside {ST_ROLLBACK, ST_BANK_WAIT, ST_IDLE, ST_STOPPED, ST_HALT});

  a_bank_wait_next :
  assert property (state == ST_BANK_WAIT |->
      state_next inside {ST_BANK_WAIT, ST_IDLE, ST_STOPPED} ||
      (state_next == ST_HALT && trip_req) || (state_next == ST_ROLLBACK && stop_req));

  a_path_no_bank_change :
  assert property (in_path |-> !(copy || commit));

  a_path_no_start :
  assert property (in_path |=> !(arm || align_start || pachar_start || learn_start));

  // a trip on the way to the idle state is never held back by a bank wait
  a_bank_wait_trip :
  assert property (state inside {ST_ROLLBACK, ST_BANK_WAIT} && trip_req && !stop_req &&
      !finish_stopped |-> state_next == ST_HALT);

endmodule

// window events 2, 3 and 6 are ROLLED_BACK, ACCEPTED and TIMEOUT
bind tdpd_sup tdpd_sup_chk u_sup_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .state           (state_q),
    .state_next      (state_d),
    .timer           (timer_q),
    .expired         (expired),
    .units_idle      (units_idle),
    .stop_req        (stop_req_q),
    .trip_req        (trip_req_q),
    .finish_stopped  (finish_q == tdpd_sup_pkg::FINISH_STOPPED),
    .copy            (bankctl.copy),
    .swap            (bankctl.swap),
    .commit          (bankctl.commit),
    .rollback        (bankctl.rollback),
    .confirm         (bankctl.confirm),
    .baseline        (bankctl.baseline),
    .busy            (bankctl.busy),
    .verified        (bankctl.verified),
    .safe            (ctl.safe),
    .apply_pending   (ctl.apply_pending),
    .arm             (capctl.arm),
    .align_start     (alignctl.start),
    .pachar_start    (pachar_ctl.start),
    .learn_start     (learn_ctl.start),
    .timeout_bank    (timeout_q == tdpd_sup_pkg::TIMEOUT_BANK),
    .accept          (verdict_accept),
    .hold            (verdict_hold),
    .recheck         (recheck_q),
    .running         (ctl.running),
    .cmd_stop        (ctl.cmd_stop),
    .cmd_swap        (ctl.cmd_swap),
    .trip            (trip.trip),
    .apply           (cfg.apply),
    .structure_change(cfg.structure_change),
    .cap_busy        (capctl.busy),
    .cap_done        (capctl.done),
    .cap_usable      (capctl.reason == tdpd_pkg::CAP_OK && capctl.overrange_count == '0),
    .cap_energy      (capctl.energy),
    .cap_length      (capctl.length),
    .cap_decimation  (capctl.decimation),
    .power_floor     (cfg.cfg.sup.obs_power_floor),
    .align_busy      (alignctl.busy),
    .align_done      (alignctl.done),
    .align_fail      (alignctl.fail),
    .align_evaluate  (alignctl.pass == tdpd_pkg::PASS_EVALUATE),
    .pachar_busy     (pachar_ctl.busy),
    .pachar_done     (pachar_ctl.done),
    .learn_busy      (learn_ctl.busy),
    .learn_done      (learn_ctl.done),
    .accepted_event  (win.events[3]),
    .rollback_event  (win.events[2]),
    .timeout_event   (win.events[6]),
    .unit_stop       (capctl.stop || alignctl.stop || pachar_ctl.stop || learn_ctl.stop)
);
