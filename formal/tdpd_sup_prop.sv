// =============================================================================
// tdpd_sup_prop.sv : supervisor recovery proof harness
// =============================================================================

module tdpd_sup_prop
  import tdpd_pkg::*;
  import tdpd_sup_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    // configuration and commands
    input cfg_t                               cfg_value,
    input logic                               apply,
    input logic                               structure_change,
    input logic                               cmd_start,
    input logic                               cmd_stop,
    input logic                               cmd_cold_start,
    input logic                               cmd_swap,
    input logic                               cmd_clear_trip,
    input logic                               apply_pending,
    // gain and trip
    input logic                               at_unity,
    input logic                               at_floor,
    input logic                               trip_in,
    // units under command
    input logic                               cap_busy,
    input logic                               cap_done,
    input cap_reason_e                        cap_reason,
    input logic          [    CapAddrWidth:0] cap_length,
    input logic          [              15:0] cap_overrange,
    input logic          [ObsEnergyWidth-1:0] cap_energy,
    input logic          [    DecimWidth-1:0] cap_decimation,
    input logic                               align_busy,
    input logic                               align_done,
    input logic                               align_fail,
    input align_reason_e                      align_reason,
    input logic          [              47:0] align_err,
    input logic          [              47:0] align_ref,
    input logic          [              47:0] align_obs,
    input logic          [    CapAddrWidth:0] align_block,
    input logic                               pachar_busy,
    input logic                               pachar_done,
    input logic                               pachar_saturated,
    input logic          [              47:0] pachar_err,
    input logic          [              47:0] pachar_ref,
    input logic                               learn_busy,
    input logic                               learn_done,
    input logic                               learn_saturated,
    input logic          [              47:0] learn_err,
    input logic          [              47:0] learn_ref,
    // learning write-back
    input logic                               wb_open,
    input logic                               wb_valid,
    input logic          [     SlotWidth-1:0] wb_slot,
    input coef_t                              wb_value,
    input logic                               wb_close,
    input logic                               wb_abort,
    // register windows
    input logic                               sup_req,
    input logic                               sup_write,
    input logic          [  WinAddrWidth-1:0] sup_addr,
    input logic          [              31:0] sup_wdata,
    input logic          [               3:0] sup_wstrb,
    input logic                               coef_req,
    input logic                               coef_write,
    input logic          [  WinAddrWidth-1:0] coef_addr,
    input logic          [              31:0] coef_wdata,
    input logic          [               3:0] coef_wstrb
);

  localparam int unsigned Units = 4;
  localparam int unsigned StopBound = 256;
  localparam int unsigned FaultBound = 2312;
  localparam int unsigned CountWidth = 16;

  // ---------------------------------------------------------------------------
  // Supervisor and bank unit
  // ---------------------------------------------------------------------------
  tdpd_cfg_if cfg ();
  tdpd_ctl_if ctl ();
  tdpd_coef_if coef ();
  tdpd_bankctl_if bankctl ();
  tdpd_bankwr_if bankwr ();
  tdpd_gain_if gain ();
  tdpd_capctl_if capctl ();
  tdpd_alignctl_if alignctl ();
  tdpd_engctl_if pachar_ctl ();
  tdpd_engctl_if learn_ctl ();
  tdpd_trip_if trip ();
  tdpd_win_if sup_win ();
  tdpd_win_if coef_win ();

  assign cfg.cfg                = cfg_value;
  assign cfg.apply              = apply;
  assign cfg.structure_change   = structure_change;
  assign cfg.drain_req          = 1'b0;

  assign ctl.cmd_start          = cmd_start;
  assign ctl.cmd_stop           = cmd_stop;
  assign ctl.cmd_cold_start     = cmd_cold_start;
  assign ctl.cmd_swap           = cmd_swap;
  assign ctl.cmd_clear_trip     = cmd_clear_trip;
  assign ctl.apply_pending      = apply_pending;

  assign gain.at_unity          = at_unity;
  assign gain.at_floor          = at_floor;
  assign trip.trip              = trip_in;

  assign capctl.busy            = cap_busy;
  assign capctl.done            = cap_done;
  assign capctl.reason          = cap_reason;
  assign capctl.length          = cap_length;
  assign capctl.overrange_count = cap_overrange;
  assign capctl.energy          = cap_energy;
  assign capctl.obs_first       = '0;
  assign capctl.decimation      = cap_decimation;

  assign alignctl.busy          = align_busy;
  assign alignctl.done          = align_done;
  assign alignctl.fail          = align_fail;
  assign alignctl.reason        = align_reason;
  assign alignctl.err_energy    = align_err;
  assign alignctl.ref_energy    = align_ref;
  assign alignctl.obs_energy    = align_obs;
  assign alignctl.block_length  = align_block;

  assign pachar_ctl.busy        = pachar_busy;
  assign pachar_ctl.done        = pachar_done;
  assign pachar_ctl.saturated   = pachar_saturated;
  assign pachar_ctl.err_energy  = pachar_err;
  assign pachar_ctl.ref_energy  = pachar_ref;

  assign learn_ctl.busy         = learn_busy;
  assign learn_ctl.done         = learn_done;
  assign learn_ctl.saturated    = learn_saturated;
  assign learn_ctl.err_energy   = learn_err;
  assign learn_ctl.ref_energy   = learn_ref;

  assign bankwr.open            = wb_open;
  assign bankwr.valid           = wb_valid;
  assign bankwr.slot            = wb_slot;
  assign bankwr.value           = wb_value;
  assign bankwr.close           = wb_close;
  assign bankwr.abort           = wb_abort;

  assign sup_win.req            = sup_req;
  assign sup_win.write          = sup_write;
  assign sup_win.addr           = sup_addr;
  assign sup_win.wdata          = sup_wdata;
  assign sup_win.wstrb          = sup_wstrb;

  assign coef_win.req           = coef_req;
  assign coef_win.write         = coef_write;
  assign coef_win.addr          = coef_addr;
  assign coef_win.wdata         = coef_wdata;
  assign coef_win.wstrb         = coef_wstrb;

  tdpd_sup u_sup (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .ctl       (ctl),
      .bankctl   (bankctl),
      .gain      (gain),
      .capctl    (capctl),
      .alignctl  (alignctl),
      .pachar_ctl(pachar_ctl),
      .learn_ctl (learn_ctl),
      .trip      (trip),
      .win       (sup_win)
  );

  tdpd_coef u_coef (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .ctl    (ctl),
      .coef   (coef),
      .bankctl(bankctl),
      .bankwr (bankwr),
      .win    (coef_win)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The proof starts in reset. The initial value belongs to the harness only.
  logic first = 1'b1;
  logic run_q;

  always_ff @(posedge clk) begin
    first <= 1'b0;
    run_q <= rst_n;
  end

  always_comb begin
    if (first) begin
      assume (!rst_n);
    end
  end

  // an apply comes only at the safe point, with no write-back open
  always_comb begin
    if (apply) begin
      assume (ctl.safe && !wb_open);
    end
  end

  // the learning engine opens its write-back only inside a pass
  always_comb begin
    if (wb_open) begin
      assume (learn_busy);
    end
  end

  // Every unit is busy only after a start, ends a pass with done as busy
  // falls, and falls idle at most StopBound cycles after a stop.
  logic [Units-1:0] unit_busy;
  logic [Units-1:0] unit_start;
  logic [Units-1:0] unit_stop;
  logic [Units-1:0] unit_done;
  logic [Units-1:0] busy_q;
  logic [Units-1:0] start_q;
  logic [      8:0] stop_age_q [Units];

  assign unit_busy  = {learn_busy, pachar_busy, align_busy, cap_busy};
  assign unit_start = {learn_ctl.start, pachar_ctl.start, alignctl.start, capctl.arm};
  assign unit_done  = {learn_done, pachar_done, align_done, cap_done};
  assign unit_stop  = {learn_ctl.stop, pachar_ctl.stop, alignctl.stop, capctl.stop};

  always_ff @(posedge clk) begin
    busy_q  <= unit_busy;
    start_q <= unit_start;
  end

  for (genvar u = 0; u < Units; u++) begin : g_unit
    always_ff @(posedge clk) begin
      if (!rst_n || !unit_busy[u]) begin
        stop_age_q[u] <= '0;
      end else if (unit_stop[u] && stop_age_q[u] == '0) begin
        stop_age_q[u] <= 9'd1;
      end else if (stop_age_q[u] != '0 && stop_age_q[u] != 9'h1FF) begin
        stop_age_q[u] <= stop_age_q[u] + 9'd1;
      end
    end

    always_comb begin
      if (!run_q) begin
        assume (!unit_busy[u]);
      end
      if (unit_busy[u] && !busy_q[u]) begin
        assume (start_q[u]);
      end
      if (stop_age_q[u] >= 9'(StopBound)) begin
        assume (!unit_busy[u]);
      end
      if (unit_done[u]) begin
        assume (busy_q[u] && !unit_busy[u]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Recovery tracking
  // ---------------------------------------------------------------------------
  state_e state;
  state_e state_next;
  logic   in_recovery;
  logic   next_recovery;
  logic   restart;
  logic   units_idle;

  assign state         = u_sup.state_q;
  assign state_next    = u_sup.state_d;
  assign in_recovery   = state inside {ST_ROLLBACK, ST_BANK_WAIT, ST_HALT, ST_HALT_WAIT};
  assign next_recovery = state_next inside {ST_ROLLBACK, ST_BANK_WAIT, ST_HALT, ST_HALT_WAIT};
  assign units_idle    = (unit_busy == '0);

  // a trip or a stop during recovery is a new fault and restarts the count
  assign restart       = u_sup.trip_new || (cmd_stop && ctl.running);

  // A fault path starts on entry to the halt or to a rollback. The bank wait
  // after a commit is no fault path, because the committed set is meant to be
  // unverified.
  logic                  fault_q;
  logic                  fault_prev_q;
  logic [CountWidth-1:0] count_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !next_recovery) begin
      fault_q <= 1'b0;
      count_q <= '0;
    end else if (state_next inside {ST_HALT, ST_ROLLBACK} && (!fault_q || restart)) begin
      fault_q <= 1'b1;
      count_q <= CountWidth'(1);
    end else if (fault_q && restart) begin
      count_q <= CountWidth'(1);
    end else if (fault_q && count_q != '1) begin
      count_q <= count_q + 1'b1;
    end
    fault_prev_q <= rst_n && fault_q;
  end

  logic left_recovery;

  assign left_recovery = rst_n && run_q && fault_prev_q && !in_recovery;

  // ---------------------------------------------------------------------------
  // Supervisor recovery
  // ---------------------------------------------------------------------------
  timer_t timer;
  logic   expired;
  logic   stop_req;
  logic   trip_req;

  assign timer    = u_sup.timer_q;
  assign expired  = u_sup.expired;
  assign stop_req = u_sup.stop_req_q;
  assign trip_req = u_sup.trip_req_q;

  // every wait of the path is bounded by its own timer
  always_comb begin
    a_halt_wait_timer :
    assert (!rst_n || (state != ST_HALT_WAIT) || (timer <= TimerWidth'(HaltBound)));
  end

  always_comb begin
    a_bank_wait_timer :
    assert (!rst_n || !(state inside {ST_ROLLBACK, ST_BANK_WAIT}) ||
            (timer <= TimerWidth'(BankBound)));
  end

  always_comb begin
    a_wait_ends_on_expiry : assert (!rst_n || !in_recovery || !expired || (state_next != state));
  end

  // the path runs halt, unit wait, rollback, bank wait and leaves
  always_comb begin
    a_halt_next : assert (!rst_n || (state != ST_HALT) || (state_next == ST_HALT_WAIT));
  end

  always_comb begin
    a_halt_wait_next :
    assert (!rst_n || (state != ST_HALT_WAIT) ||
            (state_next inside {ST_HALT_WAIT, ST_ROLLBACK, ST_BANK_WAIT}));
  end

  always_comb begin
    a_halt_wait_units :
    assert (!rst_n || (state != ST_HALT_WAIT) || (state_next == ST_HALT_WAIT) || units_idle ||
            expired);
  end

  always_comb begin
    a_rollback_next :
    assert (!rst_n || (state != ST_ROLLBACK) ||
            (state_next inside {ST_ROLLBACK, ST_BANK_WAIT, ST_IDLE, ST_STOPPED, ST_HALT}));
  end

  always_comb begin
    a_bank_wait_next :
    assert (!rst_n || (state != ST_BANK_WAIT) ||
            (state_next inside {ST_BANK_WAIT, ST_IDLE, ST_STOPPED}) ||
            ((state_next == ST_HALT) && trip_req) ||
            ((state_next == ST_ROLLBACK) && stop_req));
  end

  always_comb begin
    a_recovery_exit_idle : assert (!left_recovery || (state == ST_IDLE) || (state == ST_STOPPED));
  end

  always_comb begin
    a_recovery_exit_safe :
    assert (!left_recovery || (bankctl.verified && !bankctl.busy) ||
            (u_sup.timeout_q == TIMEOUT_BANK));
  end

  always_comb begin
    a_recovery_no_start :
    assert (!rst_n || !in_recovery || !(u_sup.arm_d || u_sup.align_start_d ||
            u_sup.pachar_start_d || u_sup.learn_start_d || bankctl.copy || bankctl.commit));
  end

  // ---------------------------------------------------------------------------
  // Strengthening invariants for induction
  // ---------------------------------------------------------------------------
  localparam int unsigned UnitCapture = 0;
  localparam int unsigned UnitAlign = 1;
  localparam int unsigned UnitPachar = 2;
  localparam int unsigned UnitLearn = 3;

  logic [Units-1:0] unit_allowed;
  logic [Units-1:0] unit_done_seen;

  // states in which each unit may run or just have been started
  // the arm pulse is sent from the arm state and taken by an idle unit
  assign unit_allowed[UnitCapture] = (state inside {ST_CAPTURE, ST_HALT, ST_HALT_WAIT}) ||
      ((state == ST_ARM) && !cap_busy);
  assign unit_allowed[UnitAlign] =
      state inside {ST_ALIGN, ST_CHAR, ST_LEARN, ST_HALT, ST_HALT_WAIT};
  assign unit_allowed[UnitPachar] = state inside {ST_CHAR, ST_LEARN, ST_HALT, ST_HALT_WAIT};
  assign unit_allowed[UnitLearn] = state inside {ST_LEARN, ST_HALT, ST_HALT_WAIT};

  assign unit_done_seen[UnitCapture] = 1'b0;
  assign unit_done_seen[UnitAlign] = (state inside {ST_CHAR, ST_LEARN}) && u_sup.align_done_q;
  assign unit_done_seen[UnitPachar] = (state inside {ST_CHAR, ST_LEARN}) && u_sup.pachar_done_q;
  assign unit_done_seen[UnitLearn] = (state == ST_LEARN) && u_sup.learn_done_q;

  always_comb begin
    a_inv_held_valid : assert (!rst_n || (u_coef.held_q inside {3'd0, 3'd1, 3'd2, 3'd3, 3'd4}));
  end

  // Under these rules the write-back is closed whenever the supervisor issues
  // a bank operation, so no operation is ever held.
  always_comb begin
    a_inv_bank_never_busy : assert (!rst_n || !bankctl.busy);
  end

  always_comb begin
    a_inv_fault_bank_wait :
    assert (!rst_n || !fault_q || (state != ST_BANK_WAIT) || bankctl.verified);
  end

  always_comb begin
    a_inv_swap_pending :
    assert (!rst_n || !u_sup.swap_pending_q || (state inside {ST_STOPPED, ST_IDLE}));
  end

  always_comb begin
    a_inv_halt_no_start : assert (!rst_n || (state != ST_HALT) || (unit_start == '0));
  end

  // counted length of the path in each state
  localparam int unsigned HaltLimit = 263;
  localparam int unsigned TripLimit = 258;

  always_comb begin
    a_inv_fault_in_path : assert (!rst_n || !fault_q || in_recovery);
  end

  always_comb begin
    a_inv_count_idle : assert (!rst_n || fault_q || (count_q == '0));
  end

  always_comb begin
    a_inv_count_halt :
    assert (!rst_n || !fault_q || (state != ST_HALT) || (count_q <= CountWidth'(HaltLimit)));
  end

  always_comb begin
    a_inv_count_halt_wait :
    assert (!rst_n || !fault_q || (state != ST_HALT_WAIT) ||
            (TimerWidth'(count_q) + timer <= TimerWidth'(HaltLimit + HaltBound + 1)));
  end

  always_comb begin
    a_inv_count_bank :
    assert (!rst_n || !fault_q || !(state inside {ST_ROLLBACK, ST_BANK_WAIT}) ||
            (count_q <= CountWidth'(HaltLimit + HaltBound + 3)));
  end

  always_comb begin
    a_inv_count_trip_wait :
    assert (!rst_n || !fault_q || !trip_req || (state != ST_HALT_WAIT) ||
            (TimerWidth'(count_q) + timer <= TimerWidth'(TripLimit)));
  end

  always_comb begin
    a_inv_count_trip_bank :
    assert (!rst_n || !fault_q || !trip_req || !(state inside {ST_ROLLBACK, ST_BANK_WAIT}) ||
            (count_q <= CountWidth'(TripLimit + 3)));
  end

  for (genvar u = 0; u < Units; u++) begin : g_inv
    always_comb begin
      a_inv_unit_state : assert (!rst_n || !(unit_busy[u] || unit_start[u]) || unit_allowed[u]);
    end

    always_comb begin
      a_inv_unit_done : assert (!rst_n || !unit_done_seen[u] || !unit_busy[u]);
    end

    // a unit still busy in the unit wait was stopped no later than the wait began
    always_comb begin
      a_inv_unit_stop_age :
      assert (!rst_n || (state != ST_HALT_WAIT) || !unit_busy[u] ||
              (unit_stop[u] && (timer == TimerWidth'(HaltBound))) ||
              ((stop_age_q[u] != '0) &&
               (TimerWidth'(stop_age_q[u]) + timer >= TimerWidth'(StopBound))));
    end
  end

  // ---------------------------------------------------------------------------
  // Recheck of a doubtful set
  // ---------------------------------------------------------------------------
  always_comb begin
    a_recheck_hold_once : assert (!rst_n || !(u_sup.verdict_hold && u_sup.recheck_q));
  end

  always_comb begin
    a_recheck_unverified : assert (!rst_n || !u_sup.recheck_q || !bankctl.verified);
  end

  always_comb begin
    a_recheck_no_pass :
    assert (!rst_n || !u_sup.recheck_q || !(bankctl.copy || bankctl.commit ||
            u_sup.pachar_start_d || u_sup.learn_start_d));
  end

  // A held set is judged again before any engine pass, and it is rolled back
  // before the supervisor stops.
  always_comb begin
    a_inv_recheck_states :
    assert (!rst_n || !u_sup.recheck_q ||
            !(state inside {ST_STOPPED, ST_CHAR_START, ST_CHAR, ST_COPY, ST_COPY_WAIT,
                            ST_LEARN_START, ST_LEARN, ST_PA_EVALUATE, ST_COMMIT}));
  end

  // reachability of both ends of the path
  always_comb begin
    c_left_after_halt : cover (left_recovery && (state == ST_IDLE) && u_sup.frozen_q);
  end

  always_comb begin
    c_pa_ready : cover (rst_n && u_sup.pa_ready_q);
  end

  always_comb begin
    c_commit : cover (rst_n && bankctl.commit);
  end

  always_comb begin
    c_idle_unverified : cover (rst_n && (state == ST_IDLE) && !bankctl.verified);
  end

  always_comb begin
    c_recheck_hold : cover (rst_n && u_sup.verdict_hold);
  end

  always_comb begin
    c_rollback_on_fault : cover (rst_n && fault_q && bankctl.rollback && (state == ST_ROLLBACK));
  end

  always_comb begin
    c_stopped_after_rollback :
    cover (left_recovery && (state == ST_STOPPED) && (u_sup.consecutive_q != '0));
  end

  always_comb begin
    a_recovery_exit_units_idle : assert (!left_recovery || units_idle);
  end

  always_comb begin
    a_recovery_bounded : assert (!rst_n || (count_q <= CountWidth'(FaultBound)));
  end

endmodule
