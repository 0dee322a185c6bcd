// =============================================================================
// tdpd_sup.sv : adaptation supervisor
// =============================================================================

module tdpd_sup
  import tdpd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    tdpd_cfg_if.unit cfg,
    tdpd_ctl_if.sup ctl,
    tdpd_bankctl_if.sup bankctl,
    tdpd_gain_if.sup gain,
    tdpd_capctl_if.sup capctl,
    tdpd_alignctl_if.sup alignctl,
    tdpd_engctl_if.sup pachar_ctl,
    tdpd_engctl_if.sup learn_ctl,
    tdpd_trip_if.sup trip,
    tdpd_win_if.dev win
);

  // ---------------------------------------------------------------------------
  // Wait bounds in cycles
  // ---------------------------------------------------------------------------
  localparam int unsigned TimerWidth = 33;
  localparam int unsigned CaptureTail = 32768;
  localparam int unsigned CaptureOpen = 1 << 24;
  localparam int unsigned AlignBound = 1 << 17;
  localparam int unsigned BankBound = 1024;
  localparam int unsigned HaltBound = 256;

  typedef logic [TimerWidth-1:0] timer_t;

  // ---------------------------------------------------------------------------
  // States and reasons
  // ---------------------------------------------------------------------------
  typedef enum logic [4:0] {
    ST_STOPPED     = 5'd0,
    ST_IDLE        = 5'd1,
    ST_ARM         = 5'd2,
    ST_CAPTURE     = 5'd3,
    ST_ALIGN_START = 5'd4,
    ST_ALIGN       = 5'd5,
    ST_EVALUATE    = 5'd6,
    ST_VERDICT     = 5'd7,
    ST_CHAR_START  = 5'd8,
    ST_CHAR        = 5'd9,
    ST_COPY        = 5'd10,
    ST_COPY_WAIT   = 5'd11,
    ST_LEARN_START = 5'd12,
    ST_LEARN       = 5'd13,
    ST_PA_EVALUATE = 5'd14,
    ST_COMMIT      = 5'd15,
    ST_ROLLBACK    = 5'd16,
    ST_BANK_WAIT   = 5'd17,
    ST_HALT        = 5'd18,
    ST_HALT_WAIT   = 5'd19
  } state_e;

  typedef enum logic [2:0] {
    TIMEOUT_NONE    = 3'd0,
    TIMEOUT_CAPTURE = 3'd1,
    TIMEOUT_ALIGN   = 3'd2,
    TIMEOUT_PACHAR  = 3'd3,
    TIMEOUT_LEARN   = 3'd4,
    TIMEOUT_BANK    = 3'd5
  } timeout_e;

  // where a bank sequence or a halt ends
  typedef enum logic {
    FINISH_IDLE    = 1'b0,
    FINISH_STOPPED = 1'b1
  } finish_e;

  state_e         state_q;
  state_e         state_d;
  logic    [31:0] pass_timeout;
  finish_e        finish_q;
  finish_e        finish_d;
  timer_t         timer_q;
  timer_t         timer_d;
  logic           expired;

  assign expired = (timer_q == '0);

  // ---------------------------------------------------------------------------
  // Adaptation state registers
  // ---------------------------------------------------------------------------
  logic                         frozen_q;
  freeze_e                      reason_q;
  timeout_e                     timeout_q;
  logic                         tripped_q;
  logic                         trip_seen_q;
  logic                         trip_req_q;
  logic                         stop_req_q;
  logic                         pa_ready_q;
  logic                         baseline_q;
  logic                         baseline_kept_q;
  logic                         best_known_q;
  logic signed [          15:0] best_q;
  logic signed [          15:0] system_nmse_q;
  logic signed [          15:0] pa_nmse_q;
  logic        [           7:0] consecutive_q;
  logic                         swap_pending_q;
  adapt_mode_e                  mode_q;

  // pass results
  logic                         cap_ok_q;
  logic        [CapAddrWidth:0] cap_length_q;
  logic        [          47:0] obs_energy_q;
  logic        [CapAddrWidth:0] block_q;
  logic        [          47:0] power_floor_q;
  logic                         align_done_q;
  logic                         align_fail_q;
  logic                         pachar_done_q;
  logic                         pachar_sat_q;
  logic        [          47:0] pachar_err_q;
  logic        [          47:0] pachar_ref_q;
  logic                         learn_done_q;
  logic                         learn_sat_q;
  logic                         commit_next_q;
  pass_e                        pass_q;

  // ---------------------------------------------------------------------------
  // NMSE unit
  // ---------------------------------------------------------------------------
  logic                         nmse_start;
  logic                         nmse_from_pa;
  logic        [          47:0] nmse_err;
  logic        [          47:0] nmse_ref;
  logic                         nmse_valid;
  logic signed [          15:0] nmse;

  assign nmse_from_pa = (state_q == ST_CHAR) || (state_q == ST_LEARN);
  assign nmse_err     = nmse_from_pa ? pachar_err_q : alignctl.err_energy;
  assign nmse_ref     = nmse_from_pa ? pachar_ref_q : alignctl.ref_energy;

  tdpd_sup_nmse u_nmse (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (nmse_start),
      .err_energy(nmse_err),
      .ref_energy(nmse_ref),
      .valid     (nmse_valid),
      .nmse      (nmse)
  );

  // ---------------------------------------------------------------------------
  // Comparisons
  // ---------------------------------------------------------------------------
  logic signed [17:0] reference;
  logic               within_margin;
  logic               beyond_margin;
  logic               pa_below_limit;
  logic               power_low;

  assign reference      = 18'(best_q) + $signed({2'b00, cfg.cfg.sup.divergence_margin});
  assign within_margin  = !best_known_q || (18'(nmse) <= reference);
  assign beyond_margin  = best_known_q && (18'(nmse) > reference);
  assign pa_below_limit = (nmse < $signed(cfg.cfg.sup.pa_nmse_limit));
  assign power_low      = (obs_energy_q < power_floor_q);

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  logic stopped;
  logic running;
  logic safe;
  logic start_taken;
  logic cold_taken;
  logic start_refused;
  logic swap_refused;
  logic swap_issue;
  logic trip_new;
  logic trip_clear;

  assign stopped = (state_q == ST_STOPPED);
  assign running = !stopped;
  assign start_taken = stopped && (ctl.cmd_start || ctl.cmd_cold_start);
  assign cold_taken = stopped && ctl.cmd_cold_start;
  assign start_refused = running && (ctl.cmd_start || ctl.cmd_cold_start);
  assign swap_refused = running && ctl.cmd_swap;
  assign swap_issue = swap_pending_q && !bankctl.busy;
  assign trip_new = trip.trip && !trip_seen_q && !tripped_q;
  assign trip_clear = ctl.cmd_clear_trip && tripped_q;

  // the safe point: no cycle in progress and no set awaiting verification
  assign safe = (stopped || (state_q == ST_IDLE)) && bankctl.verified && !bankctl.busy &&
      !swap_pending_q;

  assign ctl.safe = safe;
  assign ctl.running = running;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  logic     abortable;
  logic     halt_stop;
  logic     halt_trip;
  logic     unusable;
  freeze_e  unusable_reason;
  logic     timeout;
  timeout_e timeout_unit;
  logic     verdict_reject;
  logic     verdict_accept;
  logic     rollback_limit_hit;
  logic     units_idle;
  logic     idle_leave;
  logic     finish;

  // one-cycle outputs
  logic     arm_d;
  logic     align_start_d;
  logic     pachar_start_d;
  logic     learn_start_d;
  logic     stop_units_d;
  logic     copy_d;
  logic     commit_d;
  logic     rollback_d;
  logic     confirm_d;
  logic     baseline_d;

  assign abortable = !(state_q inside {ST_STOPPED, ST_ROLLBACK, ST_BANK_WAIT, ST_HALT,
      ST_HALT_WAIT});
  assign halt_stop = abortable && stop_req_q;
  assign halt_trip = abortable && !stop_req_q && trip_req_q;
  assign units_idle = !capctl.busy && !alignctl.busy && !pachar_ctl.busy && !learn_ctl.busy;
  assign idle_leave = expired && !(ctl.apply_pending && safe) && !cfg.apply && !tripped_q &&
      gain.at_unity && !bankctl.busy && !swap_pending_q;
  assign rollback_limit_hit = (cfg.cfg.sup.rollback_limit != '0) &&
      ({1'b0, consecutive_q} + 9'd1 >= {1'b0, cfg.cfg.sup.rollback_limit});

  // unusable captures, in order of the checks
  always_comb begin
    unusable        = 1'b0;
    unusable_reason = FREEZE_NONE;
    case (state_q)
      ST_CAPTURE: begin
        if (capctl.done && capctl.reason != CAP_OK) begin
          unusable        = 1'b1;
          unusable_reason = FREEZE_ABORT;
        end else if (capctl.done && capctl.overrange_count != '0) begin
          unusable        = 1'b1;
          unusable_reason = FREEZE_OVERRANGE;
        end
      end
      ST_ALIGN: begin
        if (alignctl.done && alignctl.fail) begin
          unusable        = 1'b1;
          unusable_reason = FREEZE_ALIGN;
        end
      end
      ST_EVALUATE: begin
        if (nmse_valid && power_low) begin
          unusable        = 1'b1;
          unusable_reason = FREEZE_LOW_POWER;
        end
      end
      ST_CHAR, ST_LEARN: begin
        if (align_done_q && align_fail_q) begin
          unusable        = 1'b1;
          unusable_reason = FREEZE_ALIGN;
        end
      end
      default: begin
        unusable        = 1'b0;
        unusable_reason = FREEZE_NONE;
      end
    endcase
  end

  // expired waits on other units
  always_comb begin
    timeout      = 1'b0;
    timeout_unit = TIMEOUT_NONE;
    case (state_q)
      ST_ARM, ST_CAPTURE: begin
        timeout      = expired && !capctl.done;
        timeout_unit = TIMEOUT_CAPTURE;
      end
      ST_ALIGN_START, ST_ALIGN: begin
        timeout      = expired && !alignctl.done;
        timeout_unit = TIMEOUT_ALIGN;
      end
      ST_CHAR, ST_LEARN: begin
        timeout = expired && !(align_done_q && (align_fail_q || (pachar_done_q &&
            (learn_done_q || state_q == ST_CHAR))));
        if (state_q == ST_LEARN && !learn_done_q) begin
          timeout_unit = TIMEOUT_LEARN;
        end else if (!pachar_done_q) begin
          timeout_unit = TIMEOUT_PACHAR;
        end else begin
          timeout_unit = TIMEOUT_ALIGN;
        end
      end
      ST_COPY, ST_COPY_WAIT, ST_COMMIT: begin
        timeout      = expired && bankctl.busy;
        timeout_unit = TIMEOUT_BANK;
      end
      default: begin
        timeout      = 1'b0;
        timeout_unit = TIMEOUT_NONE;
      end
    endcase
  end

  assign verdict_accept = (state_q == ST_VERDICT) && !bankctl.verified && within_margin;
  assign verdict_reject = (state_q == ST_VERDICT) && !bankctl.verified && !within_margin;

  // end of a bank sequence or a halt
  assign finish = ((state_q == ST_BANK_WAIT) && (!bankctl.busy || expired)) ||
      ((state_q == ST_ROLLBACK) && expired && bankctl.busy);

  always_comb begin
    state_d        = state_q;
    finish_d       = finish_q;
    timer_d        = expired ? timer_q : timer_q - 1'b1;
    arm_d          = 1'b0;
    align_start_d  = 1'b0;
    pachar_start_d = 1'b0;
    learn_start_d  = 1'b0;
    stop_units_d   = 1'b0;
    copy_d         = 1'b0;
    commit_d       = 1'b0;
    rollback_d     = 1'b0;
    confirm_d      = 1'b0;
    baseline_d     = 1'b0;
    nmse_start     = 1'b0;

    if ((halt_stop || halt_trip) && state_q == ST_IDLE && bankctl.verified) begin
      // nothing runs between cycles, so the safe point is kept
      state_d = halt_stop ? ST_STOPPED : ST_IDLE;
      timer_d = timer_t'(cfg.cfg.sup.retry_interval);
    end else if (halt_stop || halt_trip || timeout) begin
      // fault or stop: stop every unit, then reach the safe state
      state_d  = ST_HALT;
      finish_d = halt_stop ? FINISH_STOPPED : FINISH_IDLE;
    end else if (unusable) begin
      if (state_q inside {ST_CHAR, ST_LEARN}) begin
        // engines may still run on a failed stream
        state_d  = ST_HALT;
        finish_d = FINISH_IDLE;
      end else if (!bankctl.verified) begin
        state_d  = ST_ROLLBACK;
        finish_d = rollback_limit_hit ? FINISH_STOPPED : FINISH_IDLE;
        timer_d  = timer_t'(BankBound);
      end else begin
        state_d = ST_IDLE;
        timer_d = timer_t'(cfg.cfg.sup.retry_interval);
      end
    end else begin
      case (state_q)
        ST_STOPPED: begin
          if (start_taken) begin
            state_d = ST_IDLE;
            timer_d = '0;
          end
        end

        ST_IDLE: begin
          if (idle_leave) begin
            state_d = ST_ARM;
            timer_d = (cfg.cfg.cap.timeout == '0) ? timer_t'(CaptureOpen + CaptureTail) :
                timer_t'(cfg.cfg.cap.timeout) + timer_t'(CaptureTail);
          end
        end

        ST_ARM: begin
          if (!capctl.busy) begin
            arm_d   = 1'b1;
            state_d = ST_CAPTURE;
          end
        end

        ST_CAPTURE: begin
          if (capctl.done) begin
            state_d = ST_ALIGN_START;
            timer_d = timer_t'(AlignBound);
          end
        end

        ST_ALIGN_START: begin
          if (!alignctl.busy) begin
            align_start_d = 1'b1;
            state_d       = ST_ALIGN;
          end
        end

        ST_ALIGN: begin
          if (alignctl.done) begin
            nmse_start = 1'b1;
            state_d    = ST_EVALUATE;
          end
        end

        ST_EVALUATE: begin
          if (nmse_valid) begin
            state_d = ST_VERDICT;
          end
        end

        ST_VERDICT: begin
          if (verdict_reject) begin
            state_d  = ST_ROLLBACK;
            finish_d = rollback_limit_hit ? FINISH_STOPPED : FINISH_IDLE;
            timer_d  = timer_t'(BankBound);
          end else begin
            confirm_d  = verdict_accept;
            baseline_d = bankctl.verified && baseline_q;
            if (ctl.apply_pending || mode_q == MODE_FROZEN) begin
              state_d = ST_IDLE;
              timer_d = '0;
            end else if (mode_q == MODE_LEARN && pa_ready_q) begin
              state_d = ST_COPY;
              timer_d = timer_t'(BankBound);
            end else begin
              state_d = ST_CHAR_START;
            end
          end
        end

        ST_CHAR_START: begin
          align_start_d  = 1'b1;
          pachar_start_d = 1'b1;
          state_d        = ST_CHAR;
          timer_d        = timer_t'(pass_timeout);
        end

        ST_COPY: begin
          if (!bankctl.busy) begin
            copy_d  = 1'b1;
            state_d = ST_COPY_WAIT;
          end
        end

        ST_COPY_WAIT: begin
          if (!bankctl.busy) begin
            state_d = ST_LEARN_START;
          end
        end

        ST_LEARN_START: begin
          align_start_d  = 1'b1;
          pachar_start_d = 1'b1;
          learn_start_d  = 1'b1;
          state_d        = ST_LEARN;
          timer_d        = timer_t'(pass_timeout);
        end

        ST_CHAR, ST_LEARN: begin
          if (align_done_q && pachar_done_q && (learn_done_q || state_q == ST_CHAR)) begin
            nmse_start = 1'b1;
            state_d    = ST_PA_EVALUATE;
          end
        end

        ST_PA_EVALUATE: begin
          if (nmse_valid) begin
            if (commit_next_q && !ctl.apply_pending) begin
              state_d = ST_COMMIT;
              timer_d = timer_t'(BankBound);
            end else begin
              state_d = ST_IDLE;
              timer_d = '0;
            end
          end
        end

        ST_COMMIT: begin
          if (!bankctl.busy) begin
            commit_d = 1'b1;
            state_d  = ST_BANK_WAIT;
            finish_d = FINISH_IDLE;
            timer_d  = timer_t'(BankBound);
          end
        end

        ST_ROLLBACK: begin
          if (!bankctl.busy) begin
            rollback_d = !bankctl.verified;
            state_d    = ST_BANK_WAIT;
            timer_d    = timer_t'(BankBound);
          end
        end

        ST_HALT: begin
          stop_units_d = 1'b1;
          state_d      = ST_HALT_WAIT;
          timer_d      = timer_t'(HaltBound);
        end

        ST_HALT_WAIT: begin
          if (units_idle || expired) begin
            // A held commit can still change the active set, so a held operation
            // is waited for in the rollback state and the set checked after it.
            state_d = (bankctl.verified && !bankctl.busy) ? ST_BANK_WAIT : ST_ROLLBACK;
            timer_d = timer_t'(BankBound);
          end
        end

        default: begin
          state_d = state_q;
        end
      endcase

      // A trip on the way to the idle state ends a bank wait at once, so that a
      // held bank operation can not defer the halt by a whole wait.
      if ((state_q inside {ST_ROLLBACK, ST_BANK_WAIT}) && (finish_q == FINISH_IDLE) &&
          trip_req_q && !stop_req_q) begin
        state_d = ST_HALT;
      end else if (finish) begin
        // bank sequence done
        if (stop_req_q || finish_q == FINISH_STOPPED) begin
          finish_d = FINISH_STOPPED;
          if (stop_req_q && !bankctl.verified && !bankctl.busy) begin
            state_d = ST_ROLLBACK;
            timer_d = timer_t'(BankBound);
          end else begin
            state_d = ST_STOPPED;
          end
        end else begin
          state_d = ST_IDLE;
          timer_d = frozen_q ? timer_t'(cfg.cfg.sup.retry_interval) : '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q  <= ST_STOPPED;
      finish_q <= FINISH_IDLE;
      timer_q  <= '0;
    end else begin
      state_q  <= state_d;
      finish_q <= finish_d;
      timer_q  <= timer_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Adaptation state
  // ---------------------------------------------------------------------------
  logic learning_stopped;
  logic freeze_set;
  logic usable;
  logic saturation;
  logic rebase;

  assign usable = (state_q == ST_VERDICT);
  assign learning_stopped = (unusable && !bankctl.verified && rollback_limit_hit) ||
      (verdict_reject && rollback_limit_hit);
  assign saturation       = (state_q inside {ST_CHAR, ST_LEARN}) && (state_d == ST_PA_EVALUATE) &&
      (pachar_sat_q || learn_sat_q);
  assign rebase = !baseline_kept_q || beyond_margin;

  tdpd_sup_state u_state (
      .clk             (clk),
      .rst_n           (rst_n),
      .trip            (trip.trip),
      .trip_new        (trip_new),
      .trip_clear      (trip_clear),
      .stop_command    (ctl.cmd_stop),
      .swap_command    (ctl.cmd_swap),
      .swap_issue      (swap_issue),
      .running         (running),
      .stopped         (stopped),
      .start_taken     (start_taken),
      .cold_taken      (cold_taken),
      .apply           (cfg.apply),
      .mode            (cfg.cfg.sup.mode),
      .cycle_start     ((state_q == ST_IDLE) && (state_d == ST_ARM)),
      .halt_next       (state_d == ST_HALT),
      .stop_next       (state_d == ST_STOPPED),
      .halt_stop       (halt_stop),
      .halt_trip       (halt_trip),
      .timeout         (timeout),
      .unusable        (unusable),
      .unusable_reason (unusable_reason),
      .learning_stopped(learning_stopped),
      .usable          (usable),
      .accept          (verdict_accept),
      .reject          (verdict_reject),
      .rollback        (rollback_d),
      .baseline_set    (baseline_d),
      .rebase          (rebase),
      .pa_evaluate     (state_q == ST_PA_EVALUATE),
      .nmse            (nmse),
      .nmse_valid      (nmse_valid),
      .pachar_saturated(pachar_sat_q),
      .pa_below_limit  (pa_below_limit),
      .freeze_set      (freeze_set),
      .frozen_q        (frozen_q),
      .reason_q        (reason_q),
      .tripped_q       (tripped_q),
      .trip_seen_q     (trip_seen_q),
      .trip_req_q      (trip_req_q),
      .stop_req_q      (stop_req_q),
      .pa_ready_q      (pa_ready_q),
      .baseline_q      (baseline_q),
      .baseline_kept_q (baseline_kept_q),
      .best_known_q    (best_known_q),
      .best_q          (best_q),
      .system_nmse_q   (system_nmse_q),
      .pa_nmse_q       (pa_nmse_q),
      .consecutive_q   (consecutive_q),
      .swap_pending_q  (swap_pending_q),
      .mode_q          (mode_q)
  );

  // timeout record, which uses the sequencer codes
  logic bank_timeout;

  assign bank_timeout = finish && expired && bankctl.busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timeout_q <= TIMEOUT_NONE;
    end else if (start_taken) begin
      timeout_q <= TIMEOUT_NONE;
    end else if (bank_timeout) begin
      // kept when a trip halts in the same cycle
      timeout_q <= TIMEOUT_BANK;
    end else if (freeze_set) begin
      if (timeout) begin
        timeout_q <= timeout_unit;
      end
    end else if (usable) begin
      timeout_q <= TIMEOUT_NONE;
    end
  end

  // ---------------------------------------------------------------------------
  // Pass results and unit commands
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      obs_energy_q  <= '0;
      block_q       <= '0;
      power_floor_q <= '0;
    end else begin
      if (state_q == ST_ALIGN && alignctl.done) begin
        obs_energy_q <= alignctl.obs_energy;
        block_q      <= alignctl.block_length;
      end
      power_floor_q <= 48'(cfg.cfg.sup.obs_power_floor) * 48'(block_q);
    end
  end

  tdpd_sup_pass u_pass (
      .clk           (clk),
      .rst_n         (rst_n),
      .capctl        (capctl),
      .alignctl      (alignctl),
      .pachar_ctl    (pachar_ctl),
      .learn_ctl     (learn_ctl),
      .gain          (gain),
      .trip          (trip),
      .capturing     (state_q == ST_CAPTURE),
      .evaluate_start(state_q == ST_ALIGN_START),
      .char_start    (state_q == ST_CHAR_START),
      .engines       (state_q inside {ST_CHAR, ST_LEARN}),
      .learning      (state_q == ST_LEARN),
      .learn_finish  ((state_q == ST_LEARN) && (state_d == ST_PA_EVALUATE)),
      .arm           (arm_d),
      .align_start   (align_start_d),
      .pachar_start  (pachar_start_d),
      .learn_start   (learn_start_d),
      .stop_units    (stop_units_d),
      .cold_taken    (cold_taken),
      .trip_new      (trip_new),
      .trip_clear    (trip_clear),
      .cap_ok_q      (cap_ok_q),
      .cap_length_q  (cap_length_q),
      .pass_q        (pass_q),
      .align_done_q  (align_done_q),
      .align_fail_q  (align_fail_q),
      .pachar_done_q (pachar_done_q),
      .pachar_sat_q  (pachar_sat_q),
      .pachar_err_q  (pachar_err_q),
      .pachar_ref_q  (pachar_ref_q),
      .learn_done_q  (learn_done_q),
      .learn_sat_q   (learn_sat_q),
      .commit_next_q (commit_next_q)
  );

  // bank commands leave without a register so that busy is seen a cycle later
  assign bankctl.copy        = copy_d;
  assign bankctl.swap        = swap_issue;
  assign bankctl.commit      = commit_d;
  assign bankctl.rollback    = rollback_d;
  assign bankctl.confirm     = confirm_d;
  assign bankctl.baseline    = baseline_d;
  assign bankctl.nmse        = nmse;
  assign alignctl.pass       = pass_q;
  assign alignctl.cap_length = cap_length_q;

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  tdpd_sup_win u_win (
      .clk             (clk),
      .rst_n           (rst_n),
      .win             (win),
      .state           (state_q),
      .running         (running),
      .safe            (safe),
      .frozen          (frozen_q),
      .tripped         (tripped_q),
      .pa_ready        (pa_ready_q),
      .baseline        (baseline_q),
      .verify_pending  (!bankctl.verified),
      .best_known      (best_known_q),
      .reason          (reason_q),
      .timeout_unit    (timeout_q),
      .system_nmse     (system_nmse_q),
      .pa_nmse         (pa_nmse_q),
      .best_nmse       (best_q),
      .consecutive     (consecutive_q),
      .start_refused   (start_refused),
      .swap_refused    (swap_refused),
      .cycle_started   (arm_d),
      .committed       (commit_d),
      .rolled_back     (rollback_d),
      .froze           (freeze_set),
      .accepted        (verdict_accept),
      .learning_stopped(learning_stopped),
      .trip_event      (trip_new),
      .timed_out       (timeout || bank_timeout),
      .saturated       (saturation),
      .pass_timeout    (pass_timeout)
  );

  // inputs that only the checks or the status read
  logic unused;
  assign unused = ^{
    cfg.structure_change,
    bankctl.active,
    bankctl.last_good,
    bankctl.last_good_nmse,
    bankctl.learned_active,
    gain.at_floor,
    capctl.reason,
    alignctl.reason,
    learn_ctl.err_energy,
    learn_ctl.ref_energy,
    cap_ok_q,
    mode_q
  };

endmodule
