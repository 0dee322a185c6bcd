// =============================================================================
// tdpd_sup_seq.sv : supervisor capture cycle sequencer
// =============================================================================

module tdpd_sup_seq
  import tdpd_pkg::*;
  import tdpd_sup_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
           tdpd_cfg_if.unit        cfg,
    input  logic                   apply_pending,
    input  logic            [31:0] pass_timeout,
    // adaptation state
    input  logic                   safe,
    input  logic                   stop_req_q,
    input  logic                   trip_req_q,
    input  logic                   tripped_q,
    input  logic                   frozen_q,
    input  logic                   pa_ready_q,
    input  logic                   baseline_q,
    input  logic            [ 7:0] consecutive_q,
    input  logic                   swap_pending_q,
    input  adapt_mode_e            mode_q,
    input  logic                   start_taken,
    // other units
    input  logic                   at_unity,
    input  logic                   bank_busy,
    input  logic                   verified,
    input  logic                   cap_busy,
    input  logic                   arm_sent,
    input  logic                   cap_done,
    input  cap_reason_e            cap_reason,
    input  logic            [15:0] overrange_count,
    input  logic                   align_busy,
    input  logic                   align_done,
    input  logic                   align_fail,
    input  logic                   pachar_busy,
    input  logic                   learn_busy,
    // measurements and pass results
    input  logic                   nmse_valid,
    input  logic                   power_low,
    input  logic                   acceptable,
    input  logic                   recheckable,
    input  logic                   align_done_q,
    input  logic                   align_fail_q,
    input  logic                   pachar_done_q,
    input  logic                   learn_done_q,
    input  logic                   commit_next_q,
    // sequencer state
    output state_e                 state_q,
    output state_e                 state_d,
    output finish_e                finish_q,
    output timer_t                 timer_q,
    output logic                   expired,
    output logic                   halt_stop,
    output logic                   halt_trip,
    output logic                   units_idle,
    output logic                   unusable,
    output freeze_e                unusable_reason,
    output logic                   timeout,
    output timeout_e               timeout_unit,
    output logic                   verdict_accept,
    output logic                   verdict_reject,
    output logic                   verdict_hold,
    output logic                   rollback_limit_hit,
    output logic                   finish,
    // one-cycle commands
    output logic                   nmse_start,
    output logic                   arm_d,
    output logic                   align_start_d,
    output logic                   pachar_start_d,
    output logic                   learn_start_d,
    output logic                   stop_units_d,
    output logic                   copy_d,
    output logic                   commit_d,
    output logic                   rollback_d,
    output logic                   confirm_d,
    output logic                   baseline_d
);

  finish_e finish_d;
  timer_t  timer_d;
  logic    abortable;
  logic    idle_leave;
  logic    verdict;

  assign expired = (timer_q == '0);

  assign abortable = !(state_q inside {ST_STOPPED, ST_ROLLBACK, ST_BANK_WAIT, ST_HALT,
      ST_HALT_WAIT});
  assign halt_stop = abortable && stop_req_q;
  assign halt_trip = abortable && !stop_req_q && trip_req_q;
  assign units_idle = !cap_busy && !align_busy && !pachar_busy && !learn_busy;
  assign idle_leave = expired && !(apply_pending && safe) && !cfg.apply && !tripped_q &&
      at_unity && !bank_busy && !swap_pending_q;
  assign rollback_limit_hit = (cfg.cfg.sup.rollback_limit != '0) &&
      ({1'b0, consecutive_q} + 9'd1 >= {1'b0, cfg.cfg.sup.rollback_limit});

  // unusable captures, in order of the checks
  always_comb begin
    unusable        = 1'b0;
    unusable_reason = FREEZE_NONE;
    case (state_q)
      ST_CAPTURE: begin
        if (cap_done && cap_reason != CAP_OK) begin
          unusable        = 1'b1;
          unusable_reason = FREEZE_ABORT;
        end else if (cap_done && overrange_count != '0) begin
          unusable        = 1'b1;
          unusable_reason = FREEZE_OVERRANGE;
        end else if (cap_done && power_low) begin
          unusable        = 1'b1;
          unusable_reason = FREEZE_LOW_POWER;
        end
      end
      ST_ALIGN: begin
        if (align_done && align_fail) begin
          unusable        = 1'b1;
          unusable_reason = FREEZE_ALIGN;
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
        timeout      = expired && !cap_done;
        timeout_unit = TIMEOUT_CAPTURE;
      end
      ST_ALIGN_START, ST_ALIGN: begin
        timeout      = expired && !align_done;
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
        timeout      = expired && bank_busy;
        timeout_unit = TIMEOUT_BANK;
      end
      default: begin
        timeout      = 1'b0;
        timeout_unit = TIMEOUT_NONE;
      end
    endcase
  end

  // A stop or trip in the verdict cycle leaves the set to the halt path,
  // which rolls it back, so the verdict is not taken then.
  assign verdict = (state_q == ST_VERDICT) && !verified && !halt_stop && !halt_trip;
  assign verdict_accept = verdict && acceptable;
  assign verdict_hold = verdict && !acceptable && recheckable;
  assign verdict_reject = verdict && !acceptable && !recheckable;

  // end of a bank sequence or a halt
  assign finish = ((state_q == ST_BANK_WAIT) && (!bank_busy || expired)) ||
      ((state_q == ST_ROLLBACK) && expired && bank_busy);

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

    if ((halt_stop || halt_trip) && state_q == ST_IDLE && verified) begin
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
      end else if (!verified) begin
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

        // The arm pulse reaches the capture unit one cycle after the decision.
        // The capture state is entered only if the unit takes it, so a busy
        // unit that ignores it is armed again once idle.
        ST_ARM: begin
          if (arm_sent) begin
            if (!cap_busy) begin
              state_d = ST_CAPTURE;
            end
          end else if (!cap_busy) begin
            arm_d = 1'b1;
          end
        end

        ST_CAPTURE: begin
          if (cap_done) begin
            state_d = ST_ALIGN_START;
            timer_d = timer_t'(AlignBound);
          end
        end

        ST_ALIGN_START: begin
          if (!align_busy) begin
            align_start_d = 1'b1;
            state_d       = ST_ALIGN;
          end
        end

        ST_ALIGN: begin
          if (align_done) begin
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
          end else if (verdict_hold) begin
            // the set stays on air unverified until the next usable capture
            state_d = ST_IDLE;
            timer_d = '0;
          end else begin
            confirm_d  = verdict_accept;
            baseline_d = verified && baseline_q;
            if (apply_pending || mode_q == MODE_FROZEN) begin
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
          if (!bank_busy) begin
            copy_d  = 1'b1;
            state_d = ST_COPY_WAIT;
          end
        end

        ST_COPY_WAIT: begin
          if (!bank_busy) begin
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
            if (commit_next_q && !apply_pending) begin
              state_d = ST_COMMIT;
              timer_d = timer_t'(BankBound);
            end else begin
              state_d = ST_IDLE;
              timer_d = '0;
            end
          end
        end

        ST_COMMIT: begin
          if (!bank_busy) begin
            commit_d = 1'b1;
            state_d  = ST_BANK_WAIT;
            finish_d = FINISH_IDLE;
            timer_d  = timer_t'(BankBound);
          end
        end

        ST_ROLLBACK: begin
          if (!bank_busy) begin
            rollback_d = !verified;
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
            state_d = (verified && !bank_busy) ? ST_BANK_WAIT : ST_ROLLBACK;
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
          if (stop_req_q && !verified && !bank_busy) begin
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

endmodule
