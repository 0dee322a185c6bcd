// =============================================================================
// tdpd_sup_pass.sv : supervisor pass results and unit commands
// =============================================================================

module tdpd_sup_pass
  import tdpd_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
           tdpd_capctl_if.sup                    capctl,
           tdpd_alignctl_if.sup                  alignctl,
           tdpd_engctl_if.sup                    pachar_ctl,
           tdpd_engctl_if.sup                    learn_ctl,
           tdpd_gain_if.sup                      gain,
           tdpd_trip_if.sup                      trip,
    // sequencer
    input  logic                                 capturing,
    input  logic                                 evaluate_start,
    input  logic                                 char_start,
    input  logic                                 engines,
    input  logic                                 learning,
    input  logic                                 learn_finish,
    input  logic                                 arm,
    input  logic                                 align_start,
    input  logic                                 pachar_start,
    input  logic                                 learn_start,
    input  logic                                 stop_units,
    input  logic                                 cold_taken,
    input  logic                                 trip_new,
    input  logic                                 trip_clear,
    // pass results
    output logic                [CapAddrWidth:0] cap_length_q,
    output pass_e                                pass_q,
    output logic                                 align_done_q,
    output logic                                 align_fail_q,
    output logic                                 pachar_done_q,
    output logic                                 pachar_sat_q,
    output logic                [          47:0] pachar_err_q,
    output logic                [          47:0] pachar_ref_q,
    output logic                                 learn_done_q,
    output logic                                 learn_sat_q,
    output logic                                 commit_next_q
);

  // ---------------------------------------------------------------------------
  // Pass results
  // ---------------------------------------------------------------------------
  logic pass_start;

  assign pass_start = align_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_length_q  <= '0;
      align_done_q  <= 1'b0;
      align_fail_q  <= 1'b0;
      pachar_done_q <= 1'b0;
      pachar_sat_q  <= 1'b0;
      pachar_err_q  <= '0;
      pachar_ref_q  <= '0;
      learn_done_q  <= 1'b0;
      learn_sat_q   <= 1'b0;
      commit_next_q <= 1'b0;
      pass_q        <= PASS_EVALUATE;
    end else begin
      if (capturing && capctl.done) begin
        cap_length_q <= capctl.length;
      end

      if (pass_start) begin
        pass_q <= evaluate_start ? PASS_EVALUATE : char_start ? PASS_CHAR : PASS_LEARN;
      end

      if (pass_start) begin
        align_done_q  <= 1'b0;
        align_fail_q  <= 1'b0;
        pachar_done_q <= 1'b0;
        pachar_sat_q  <= 1'b0;
        learn_done_q  <= 1'b0;
        learn_sat_q   <= 1'b0;
        commit_next_q <= 1'b0;
      end else begin
        if (alignctl.done && engines) begin
          align_done_q <= 1'b1;
          align_fail_q <= alignctl.fail;
        end
        if (pachar_ctl.done && engines) begin
          pachar_done_q <= 1'b1;
          pachar_sat_q  <= pachar_ctl.saturated;
          pachar_err_q  <= pachar_ctl.err_energy;
          pachar_ref_q  <= pachar_ctl.ref_energy;
        end
        if (learn_ctl.done && learning) begin
          learn_done_q <= 1'b1;
          learn_sat_q  <= learn_ctl.saturated;
        end
        if (learn_finish) begin
          commit_next_q <= !pachar_sat_q && !learn_sat_q;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Unit commands
  // ---------------------------------------------------------------------------
  logic arm_q;
  logic align_start_q;
  logic pachar_start_q;
  logic learn_start_q;
  logic cap_stop_q;
  logic align_stop_q;
  logic pachar_stop_q;
  logic learn_stop_q;
  logic reset_model_q;
  logic ramp_down_q;
  logic ramp_up_q;
  logic trip_clear_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arm_q          <= 1'b0;
      align_start_q  <= 1'b0;
      pachar_start_q <= 1'b0;
      learn_start_q  <= 1'b0;
      cap_stop_q     <= 1'b0;
      align_stop_q   <= 1'b0;
      pachar_stop_q  <= 1'b0;
      learn_stop_q   <= 1'b0;
      reset_model_q  <= 1'b0;
      ramp_down_q    <= 1'b0;
      ramp_up_q      <= 1'b0;
      trip_clear_q   <= 1'b0;
    end else begin
      arm_q          <= arm;
      align_start_q  <= align_start;
      pachar_start_q <= pachar_start;
      learn_start_q  <= learn_start;
      cap_stop_q     <= stop_units && capctl.busy;
      align_stop_q   <= stop_units && alignctl.busy;
      pachar_stop_q  <= stop_units && pachar_ctl.busy;
      learn_stop_q   <= stop_units && learn_ctl.busy;
      reset_model_q  <= cold_taken;
      ramp_down_q    <= trip_new;
      ramp_up_q      <= trip_clear;
      trip_clear_q   <= trip_clear;
    end
  end

  assign capctl.arm             = arm_q;
  assign capctl.stop            = cap_stop_q;
  assign alignctl.start         = align_start_q;
  assign alignctl.stop          = align_stop_q;
  assign pachar_ctl.start       = pachar_start_q;
  assign pachar_ctl.stop        = pachar_stop_q;
  assign pachar_ctl.reset_model = reset_model_q;
  assign learn_ctl.start        = learn_start_q;
  assign learn_ctl.stop         = learn_stop_q;
  assign learn_ctl.reset_model  = reset_model_q;
  assign gain.ramp_down         = ramp_down_q;
  assign gain.ramp_up           = ramp_up_q;
  assign trip.clear             = trip_clear_q;

endmodule
