// =============================================================================
// tdpd_sup_state.sv : supervisor adaptation state and requests
// =============================================================================

module tdpd_sup_state
  import tdpd_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    // commands and trip
    input  logic               trip,
    input  logic               trip_new,
    input  logic               trip_clear,
    input  logic               stop_command,
    input  logic               swap_command,
    input  logic               swap_issue,
    input  logic               running,
    input  logic               stopped,
    input  logic               start_taken,
    input  logic               cold_taken,
    input  logic               apply,
    input  adapt_mode_e        mode,
    // sequencer
    input  logic               cycle_start,
    input  logic               halt_next,
    input  logic               stop_next,
    input  logic               halt_stop,
    input  logic               halt_trip,
    input  logic               timeout,
    input  logic               unusable,
    input  freeze_e            unusable_reason,
    input  logic               learning_stopped,
    input  logic               usable,
    input  logic               accept,
    input  logic               reject,
    input  logic               hold,
    input  logic               verified,
    input  logic               rollback,
    input  logic               baseline_set,
    input  logic               rebase,
    input  logic               pa_evaluate,
    // measurements
    input  logic signed [15:0] nmse,
    input  logic               nmse_valid,
    input  logic               pachar_saturated,
    input  logic               pa_below_limit,
    // state
    output logic               freeze_set,
    output logic               frozen_q,
    output freeze_e            reason_q,
    output logic               tripped_q,
    output logic               trip_seen_q,
    output logic               trip_req_q,
    output logic               stop_req_q,
    output logic               pa_ready_q,
    output logic               baseline_q,
    output logic               baseline_kept_q,
    output logic               best_known_q,
    output logic signed [15:0] best_q,
    output logic signed [15:0] level_q,
    output logic signed [15:0] system_nmse_q,
    output logic signed [15:0] pa_nmse_q,
    output logic        [ 7:0] consecutive_q,
    output logic               recheck_q,
    output logic               swap_pending_q,
    output adapt_mode_e        mode_q
);

  // ---------------------------------------------------------------------------
  // Freeze reason
  // ---------------------------------------------------------------------------
  freeze_e freeze_reason;
  logic    trip_halt;

  assign trip_halt = trip_req_q && !stop_req_q && (halt_next || halt_trip);

  always_comb begin
    freeze_set    = 1'b1;
    freeze_reason = FREEZE_NONE;
    if (learning_stopped) begin
      freeze_reason = FREEZE_ROLLBACKS;
    end else if (timeout && !halt_stop) begin
      freeze_reason = FREEZE_ABORT;
    end else if (unusable && !halt_stop && !halt_trip) begin
      freeze_reason = unusable_reason;
    end else if (trip_halt) begin
      freeze_reason = FREEZE_TRIP;
    end else begin
      freeze_set = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Verdict level
  // ---------------------------------------------------------------------------
  // An accepted NMSE moves the level by a quarter of its distance, so that a
  // single low measurement does not set the reference as the best value does.
  localparam int unsigned LevelShift = 2;

  logic signed [16:0] level_step;
  logic signed [15:0] level_next;

  assign level_step = (17'(nmse) - 17'(level_q)) >>> LevelShift;
  assign level_next = 16'(17'(level_q) + level_step);

  // ---------------------------------------------------------------------------
  // State registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frozen_q        <= 1'b0;
      reason_q        <= FREEZE_NONE;
      tripped_q       <= 1'b0;
      trip_seen_q     <= 1'b0;
      trip_req_q      <= 1'b0;
      stop_req_q      <= 1'b0;
      pa_ready_q      <= 1'b0;
      baseline_q      <= 1'b1;
      baseline_kept_q <= 1'b0;
      best_known_q    <= 1'b0;
      best_q          <= 16'sh7FFF;
      level_q         <= 16'sh7FFF;
      system_nmse_q   <= 16'sh7FFF;
      pa_nmse_q       <= 16'sh7FFF;
      consecutive_q   <= '0;
      recheck_q       <= 1'b0;
      swap_pending_q  <= 1'b0;
      mode_q          <= MODE_FROZEN;
    end else begin
      trip_seen_q <= trip;

      // output-power trip
      if (trip_new) begin
        tripped_q <= 1'b1;
      end else if (trip_clear) begin
        tripped_q <= 1'b0;
      end

      if (trip_new && running) begin
        trip_req_q <= 1'b1;
      end else if (halt_trip || halt_next || stop_next) begin
        trip_req_q <= 1'b0;
      end

      // stop
      if (stop_command && running) begin
        stop_req_q <= 1'b1;
      end else if (stop_next) begin
        stop_req_q <= 1'b0;
      end

      // firmware swap
      if (swap_command && stopped) begin
        swap_pending_q <= 1'b1;
      end else if (swap_issue) begin
        swap_pending_q <= 1'b0;
      end

      // mode is sampled when a cycle starts
      if (cycle_start) begin
        mode_q <= mode;
      end

      // freeze and resume
      if (start_taken) begin
        frozen_q <= 1'b0;
        reason_q <= FREEZE_NONE;
      end else if (freeze_set) begin
        frozen_q <= 1'b1;
        reason_q <= freeze_reason;
      end else if (usable) begin
        frozen_q <= 1'b0;
        reason_q <= FREEZE_NONE;
      end

      // baseline and reference
      if (cold_taken) begin
        baseline_q      <= 1'b1;
        baseline_kept_q <= 1'b0;
        best_known_q    <= 1'b0;
        best_q          <= 16'sh7FFF;
        level_q         <= 16'sh7FFF;
      end else if (start_taken && !best_known_q) begin
        baseline_q      <= 1'b1;
        baseline_kept_q <= 1'b0;
      end else if (apply) begin
        baseline_q      <= 1'b1;
        baseline_kept_q <= 1'b0;
      end else if (rollback) begin
        baseline_q      <= 1'b1;
        baseline_kept_q <= best_known_q;
      end else if (accept) begin
        best_q  <= (nmse < best_q) ? nmse : best_q;
        level_q <= best_known_q ? level_next : nmse;
      end else if (baseline_set) begin
        baseline_q   <= 1'b0;
        best_known_q <= 1'b1;
        if (rebase) begin
          best_q  <= nmse;
          level_q <= nmse;
        end
      end else if (swap_issue) begin
        best_known_q <= 1'b0;
        best_q       <= 16'sh7FFF;
        level_q      <= 16'sh7FFF;

        // A swap written with a start issues one edge after it, so the start
        // could not see the cleared references. The baseline is raised here.
        if (!stopped) begin
          baseline_q      <= 1'b1;
          baseline_kept_q <= 1'b0;
        end
      end

      // consecutive rollbacks
      if (cold_taken || accept) begin
        consecutive_q <= '0;
      end else if (rollback && consecutive_q != 8'hFF) begin
        consecutive_q <= consecutive_q + 8'd1;
      end

      // recheck of a held set, dropped as soon as no set awaits verification
      if (hold) begin
        recheck_q <= 1'b1;
      end else if (accept || rollback || verified) begin
        recheck_q <= 1'b0;
      end

      // PA model readiness
      if (cold_taken || reject || apply) begin
        pa_ready_q <= 1'b0;
      end else if (pa_evaluate && nmse_valid) begin
        pa_ready_q <= !pachar_saturated && pa_below_limit;
      end

      // measurements
      if (usable) begin
        system_nmse_q <= nmse;
      end
      if (pa_evaluate && nmse_valid) begin
        pa_nmse_q <= nmse;
      end
    end
  end

endmodule
