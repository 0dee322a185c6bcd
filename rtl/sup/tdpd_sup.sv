// =============================================================================
// tdpd_sup.sv : adaptation supervisor
// =============================================================================

module tdpd_sup
  import tdpd_pkg::*;
  import tdpd_sup_pkg::*;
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
  // Sequencer state
  // ---------------------------------------------------------------------------
  state_e                       state_q;
  state_e                       state_d;
  logic        [          31:0] pass_timeout;
  finish_e                      finish_q;
  timer_t                       timer_q;
  logic                         expired;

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
  logic signed [          15:0] level_q;
  logic signed [          15:0] system_nmse_q;
  logic signed [          15:0] pa_nmse_q;
  logic        [           7:0] consecutive_q;
  logic                         recheck_q;
  logic                         recheck;
  logic                         swap_pending_q;
  adapt_mode_e                  mode_q;

  // pass results
  logic        [CapAddrWidth:0] cap_length_q;
  logic        [          31:0] floor_q;
  logic        [          47:0] power_floor;
  logic                         power_low;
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
  // The bound on the best value takes the margin twice, so the references need
  // 19 bits with the sign.
  localparam int unsigned ReferenceWidth = 19;

  typedef logic signed [ReferenceWidth-1:0] reference_t;

  reference_t margin;
  reference_t best_bound;
  reference_t level_bound;
  reference_t recheck_bound;
  reference_t best_bound_q;
  reference_t reference_q;
  reference_t recheck_bound_q;
  logic       acceptable;
  logic       recheckable;
  logic       beyond_margin;
  logic       pa_below_limit;

  assign margin        = reference_t'({1'b0, cfg.cfg.sup.divergence_margin});
  assign best_bound    = reference_t'(best_q) + margin;
  assign level_bound   = reference_t'(level_q) + margin;
  assign recheck_bound = reference_t'(level_q) + reference_t'({1'b0, cfg.cfg.sup.recheck_margin});

  // The bounds are registered. The best and level NMSE and the margin cannot
  // change while the NMSE is formed, so the verdict sees current bounds.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      best_bound_q    <= '0;
      reference_q     <= '0;
      recheck_bound_q <= '0;
    end else begin
      best_bound_q    <= best_bound;
      reference_q     <= (level_bound < best_bound + margin) ? level_bound : best_bound + margin;
      recheck_bound_q <= recheck_bound;
    end
  end

  assign acceptable = !best_known_q || (nmse <= $signed(
      cfg.cfg.sup.accept_level
  )) || (reference_t'(nmse) <= reference_q);

  // A set is held for a second capture at most once. The flag reads low as
  // soon as the last good bank is active, one cycle before the register clears.
  assign recheck = recheck_q && !bankctl.verified;
  assign recheckable = (cfg.cfg.sup.recheck_margin != '0) &&
      (reference_t'(nmse) <= recheck_bound_q) && !recheck && !ctl.apply_pending;

  assign beyond_margin = best_known_q && (reference_t'(nmse) > best_bound_q);
  assign pa_below_limit = (nmse < $signed(cfg.cfg.sup.pa_nmse_limit));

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
  logic     arm_taken;
  logic     halt_stop;
  logic     halt_trip;
  logic     unusable;
  freeze_e  unusable_reason;
  logic     timeout;
  timeout_e timeout_unit;
  logic     verdict_reject;
  logic     verdict_accept;
  logic     verdict_hold;
  logic     rollback_limit_hit;
  logic     units_idle;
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

  // the arm pulse meets an idle capture unit
  assign arm_taken = capctl.arm && !capctl.busy;

  tdpd_sup_seq u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .apply_pending     (ctl.apply_pending),
      .pass_timeout      (pass_timeout),
      .safe              (safe),
      .stop_req_q        (stop_req_q),
      .trip_req_q        (trip_req_q),
      .tripped_q         (tripped_q),
      .frozen_q          (frozen_q),
      .pa_ready_q        (pa_ready_q),
      .baseline_q        (baseline_q),
      .consecutive_q     (consecutive_q),
      .swap_pending_q    (swap_pending_q),
      .mode_q            (mode_q),
      .start_taken       (start_taken),
      .at_unity          (gain.at_unity),
      .bank_busy         (bankctl.busy),
      .verified          (bankctl.verified),
      .cap_busy          (capctl.busy),
      .arm_sent          (capctl.arm),
      .cap_done          (capctl.done),
      .cap_reason        (capctl.reason),
      .overrange_count   (capctl.overrange_count),
      .align_busy        (alignctl.busy),
      .align_done        (alignctl.done),
      .align_fail        (alignctl.fail),
      .pachar_busy       (pachar_ctl.busy),
      .learn_busy        (learn_ctl.busy),
      .nmse_valid        (nmse_valid),
      .power_low         (power_low),
      .acceptable        (acceptable),
      .recheckable       (recheckable),
      .align_done_q      (align_done_q),
      .align_fail_q      (align_fail_q),
      .pachar_done_q     (pachar_done_q),
      .learn_done_q      (learn_done_q),
      .commit_next_q     (commit_next_q),
      .state_q           (state_q),
      .state_d           (state_d),
      .finish_q          (finish_q),
      .timer_q           (timer_q),
      .expired           (expired),
      .halt_stop         (halt_stop),
      .halt_trip         (halt_trip),
      .units_idle        (units_idle),
      .unusable          (unusable),
      .unusable_reason   (unusable_reason),
      .timeout           (timeout),
      .timeout_unit      (timeout_unit),
      .verdict_accept    (verdict_accept),
      .verdict_reject    (verdict_reject),
      .verdict_hold      (verdict_hold),
      .rollback_limit_hit(rollback_limit_hit),
      .finish            (finish),
      .nmse_start        (nmse_start),
      .arm_d             (arm_d),
      .align_start_d     (align_start_d),
      .pachar_start_d    (pachar_start_d),
      .learn_start_d     (learn_start_d),
      .stop_units_d      (stop_units_d),
      .copy_d            (copy_d),
      .commit_d          (commit_d),
      .rollback_d        (rollback_d),
      .confirm_d         (confirm_d),
      .baseline_d        (baseline_d)
  );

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
      .hold            (verdict_hold),
      .verified        (bankctl.verified),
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
      .level_q         (level_q),
      .system_nmse_q   (system_nmse_q),
      .pa_nmse_q       (pa_nmse_q),
      .consecutive_q   (consecutive_q),
      .recheck_q       (recheck_q),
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
  // Observation power
  // ---------------------------------------------------------------------------
  // floor J = floor (L >> r) + 4 floor when r is not zero. The product is
  // formed from the configured length and the r held since the arm, a multiply
  // stage and an add stage, well before done, so the compare with E_obs is
  // made in the done cycle and the capture cycle keeps its length at every R.
  localparam int unsigned FloorHalf = 16;
  localparam int unsigned CountHalf = 8;
  localparam int unsigned PartWidth = FloorHalf + CountHalf;

  logic [           4:0]                               length_k;
  logic [CapAddrWidth:0]                               count;
  logic [           1:0][FloorHalf-1:0]                floor_half;
  logic [           1:0][CountHalf-1:0]                count_half;
  logic [           1:0][          1:0][PartWidth-1:0] part_q;
  logic [          47:0]                               lead_q;
  logic [          47:0]                               power_floor_q;
  logic [DecimWidth-1:0]                               decimation_q;

  // the capture's own clamp of the length field
  always_comb begin
    if (cfg.cfg.cap.length_k == '0) begin
      length_k = 5'd1;
    end else if (cfg.cfg.cap.length_k > 5'(CapMaxLengthK)) begin
      length_k = 5'(CapMaxLengthK);
    end else begin
      length_k = cfg.cfg.cap.length_k;
    end
  end

  assign count      = ((CapAddrWidth + 1)'(length_k) << 10) >> decimation_q;
  assign floor_half = floor_q;
  assign count_half = (2 * CountHalf)'(count);

  always_comb begin
    power_floor = lead_q;
    for (int f = 0; f < 2; f++) begin
      for (int c = 0; c < 2; c++) begin
        power_floor += 48'(part_q[f][c]) << (FloorHalf * f + CountHalf * c);
      end
    end
  end

  assign power_low = 48'(capctl.energy) < power_floor_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      floor_q       <= '0;
      decimation_q  <= '0;
      part_q        <= '0;
      lead_q        <= '0;
      power_floor_q <= '0;
    end else begin
      floor_q      <= cfg.cfg.sup.obs_power_floor;
      decimation_q <= capctl.decimation;
      for (int f = 0; f < 2; f++) begin
        for (int c = 0; c < 2; c++) begin
          part_q[f][c] <= PartWidth'(floor_half[f]) * PartWidth'(count_half[c]);
        end
      end
      lead_q        <= (decimation_q == '0) ? '0 : 48'(floor_q) << 2;
      power_floor_q <= power_floor;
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
  assign capctl.running      = running;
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
      .recheck         (recheck),
      .start_refused   (start_refused),
      .swap_refused    (swap_refused),
      .cycle_started   (arm_taken),
      .committed       (commit_d),
      .rolled_back     (rollback_d),
      .froze           (freeze_set),
      .accepted        (verdict_accept),
      .held            (verdict_hold),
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
    alignctl.obs_energy,
    alignctl.block_length,
    capctl.obs_first,
    learn_ctl.err_energy,
    learn_ctl.ref_energy
  };

endmodule
