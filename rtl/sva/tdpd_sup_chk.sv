// =============================================================================
// tdpd_sup_chk.sv : supervisor bank, safe point and recovery checks
// =============================================================================

module tdpd_sup_chk
  import tdpd_sup_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input state_e state,
    input state_e state_next,
    input timer_t timer,
    input logic   expired,
    input logic   units_idle,
    input logic   stop_req,
    input logic   trip_req,
    input logic   finish_stopped,
    input logic   copy,
    input logic   swap,
    input logic   commit,
    input logic   rollback,
    input logic   confirm,
    input logic   baseline,
    input logic   busy,
    input logic   verified,
    input logic   safe,
    input logic   apply_pending,
    input logic   arm,
    input logic   align_start,
    input logic   pachar_start,
    input logic   learn_start,
    input logic   timeout_bank,
    input logic   accept,
    input logic   reject,
    input logic   hold,
    input logic   recheck
);

  // halt, its wait, a rollback and a bank wait, plus the entry cycles
  localparam int unsigned FaultBound = HaltBound + 2 * (BankBound + 1) + 8;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic any_bank;

  assign any_bank = copy | swap | commit | rollback | confirm | baseline;

  // bank commands
  a_one_bank_command :
  assert property ($onehot0({copy, swap, commit, rollback, confirm, baseline}));

  a_bank_command_not_busy :
  assert property (any_bank |-> !busy);

  a_no_commit_unverified :
  assert property (commit |-> verified);

  a_no_copy_unverified :
  assert property (copy |-> verified);

  // safe point
  a_safe_is_idle :
  assert property (safe |-> (state == ST_STOPPED) || (state == ST_IDLE));

  a_safe_is_verified :
  assert property (safe |-> verified && !busy);

  a_safe_held_for_apply :
  assert property (safe && apply_pending |=> safe || !apply_pending);

  a_no_start_at_safe_point :
  assert property (safe |-> !(arm || align_start || pachar_start || learn_start));

  // verdict and recheck
  // The recheck port is the flag register. The status bit masks it with
  // verified, which would make a_recheck_unverified hold by construction.
  a_one_verdict :
  assert property ($onehot0({accept, reject, hold}));

  a_hold_once :
  assert property (hold |-> !recheck);

  a_hold_unverified :
  assert property (hold |-> !verified && !apply_pending);

  a_hold_ends_cycle :
  assert property (hold |-> state_next == ST_IDLE && !any_bank);

  a_recheck_from_hold :
  assert property ($rose(recheck) |-> $past(hold));

  a_recheck_cleared :
  assert property (accept || rollback |=> !recheck);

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

bind tdpd_sup tdpd_sup_chk u_sup_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .state         (state_q),
    .state_next    (state_d),
    .timer         (timer_q),
    .expired       (expired),
    .units_idle    (units_idle),
    .stop_req      (stop_req_q),
    .trip_req      (trip_req_q),
    .finish_stopped(finish_q == tdpd_sup_pkg::FINISH_STOPPED),
    .copy          (bankctl.copy),
    .swap          (bankctl.swap),
    .commit        (bankctl.commit),
    .rollback      (bankctl.rollback),
    .confirm       (bankctl.confirm),
    .baseline      (bankctl.baseline),
    .busy          (bankctl.busy),
    .verified      (bankctl.verified),
    .safe          (ctl.safe),
    .apply_pending (ctl.apply_pending),
    .arm           (capctl.arm),
    .align_start   (alignctl.start),
    .pachar_start  (pachar_ctl.start),
    .learn_start   (learn_ctl.start),
    .timeout_bank  (timeout_q == tdpd_sup_pkg::TIMEOUT_BANK),
    .accept        (verdict_accept),
    .reject        (verdict_reject),
    .hold          (verdict_hold),
    .recheck       (recheck_q)
);
