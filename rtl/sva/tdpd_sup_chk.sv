// =============================================================================
// tdpd_sup_chk.sv : supervisor bank, safe point and recovery checks
// =============================================================================

module tdpd_sup_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 4:0] state,
    input logic [ 4:0] state_next,
    input logic [32:0] timer,
    input logic        expired,
    input logic        units_idle,
    input logic        stop_req,
    input logic        trip_req,
    input logic        finish_stopped,
    input logic        copy,
    input logic        swap,
    input logic        commit,
    input logic        rollback,
    input logic        confirm,
    input logic        baseline,
    input logic        busy,
    input logic        verified,
    input logic        safe,
    input logic        apply_pending,
    input logic        arm,
    input logic        align_start,
    input logic        pachar_start,
    input logic        learn_start,
    input logic        timeout_bank,
    input logic        accept,
    input logic        reject,
    input logic        hold,
    input logic        recheck
);

  // state codes of tdpd_sup
  localparam logic [4:0] StStopped = 5'd0;
  localparam logic [4:0] StIdle = 5'd1;
  localparam logic [4:0] StRollback = 5'd16;
  localparam logic [4:0] StBankWait = 5'd17;
  localparam logic [4:0] StHalt = 5'd18;
  localparam logic [4:0] StHaltWait = 5'd19;

  // halt, its wait, a rollback and a bank wait, plus the entry cycles
  localparam int unsigned HaltBound = 256;
  localparam int unsigned BankBound = 1024;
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
  assert property (safe |-> (state == StStopped) || (state == StIdle));

  a_safe_is_verified :
  assert property (safe |-> verified && !busy);

  a_safe_held_for_apply :
  assert property (safe && apply_pending |=> safe || !apply_pending);

  a_no_start_at_safe_point :
  assert property (safe |-> !(arm || align_start || pachar_start || learn_start));

  // verdict and recheck
  a_one_verdict :
  assert property ($onehot0({accept, reject, hold}));

  a_hold_once :
  assert property (hold |-> !recheck);

  a_hold_unverified :
  assert property (hold |-> !verified && !apply_pending);

  a_hold_ends_cycle :
  assert property (hold |-> state_next == StIdle && !any_bank);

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
    end else if (state == StHalt) begin
      in_fault_q     <= 1'b1;
      fault_cycles_q <= 16'd1;
    end else if (state == StIdle || state == StStopped) begin
      in_fault_q     <= 1'b0;
      fault_cycles_q <= '0;
    end else if (in_fault_q) begin
      fault_cycles_q <= fault_cycles_q + 16'd1;
    end
  end

  a_fault_bounded :
  assert property (fault_cycles_q <= 16'(FaultBound));

  a_fault_path_states :
  assert property (in_fault_q |-> state inside {StHalt, StHaltWait, StRollback, StBankWait,
      StIdle, StStopped});

  a_fault_ends_safe :
  assert property (in_fault_q && (state == StIdle || state == StStopped) && !timeout_bank |->
      verified);

  a_fault_ends_no_bank_op :
  assert property (in_fault_q && (state == StIdle || state == StStopped) && !timeout_bank |->
      !busy);

  a_fault_ends_units_idle :
  assert property (in_fault_q && (state == StIdle || state == StStopped) |-> units_idle);

  // recovery path: halt, unit wait, rollback, bank wait
  logic in_path;

  assign in_path = state inside {StRollback, StBankWait, StHalt, StHaltWait};

  a_halt_wait_timer :
  assert property (state == StHaltWait |-> timer <= 33'(HaltBound));

  a_bank_wait_timer :
  assert property (state inside {StRollback, StBankWait} |-> timer <= 33'(BankBound));

  a_wait_ends_on_expiry :
  assert property (in_path && expired |-> state_next != state);

  a_halt_next :
  assert property (state == StHalt |-> state_next == StHaltWait);

  a_halt_wait_next :
  assert property (state == StHaltWait |-> state_next inside {StHaltWait, StRollback, StBankWait});

  a_halt_wait_units :
  assert property (state == StHaltWait && state_next != StHaltWait |-> units_idle || expired);

  a_halt_wait_bank_free :
  assert property (state == StHaltWait && state_next == StBankWait |-> verified && !busy);

  a_rollback_next :
  assert property (state == StRollback |->
      state_next inside {StRollback, StBankWait, StIdle, StStopped, StHalt});

  a_bank_wait_next :
  assert property (state == StBankWait |->
      state_next inside {StBankWait, StIdle, StStopped} ||
      (state_next == StHalt && trip_req) || (state_next == StRollback && stop_req));

  a_path_no_bank_change :
  assert property (in_path |-> !(copy || commit));

  a_path_no_start :
  assert property (in_path |=> !(arm || align_start || pachar_start || learn_start));

  // a trip on the way to the idle state is never held back by a bank wait
  a_bank_wait_trip :
  assert property (state inside {StRollback, StBankWait} && trip_req && !stop_req &&
      !finish_stopped |-> state_next == StHalt);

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
    .recheck       (recheck)
);
