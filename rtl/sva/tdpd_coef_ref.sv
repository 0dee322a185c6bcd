// =============================================================================
// tdpd_coef_ref.sv : reference bank roles for checks
// =============================================================================

module tdpd_coef_ref (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       rollback,
    input  logic       commit,
    input  logic       swap,
    input  logic       copy,
    input  logic       confirm,
    input  logic       baseline,
    input  logic       wb_open,
    input  logic       structure_now,
    output logic       active,
    output logic       last_good,
    output logic [2:0] held_op
);

  typedef enum logic [2:0] {
    REF_NONE,
    REF_ROLLBACK,
    REF_COMMIT,
    REF_SWAP,
    REF_COPY,
    REF_CONFIRM,
    REF_BASELINE
  } ref_op_e;

  ref_op_e ref_new;
  ref_op_e ref_exec;
  ref_op_e ref_held_d;
  ref_op_e ref_held_q;
  logic    ref_active_d;
  logic    ref_active_q;
  logic    ref_last_good_d;
  logic    ref_last_good_q;

  // operation of this cycle
  always_comb begin
    if (rollback) begin
      ref_new = REF_ROLLBACK;
    end else if (commit) begin
      ref_new = REF_COMMIT;
    end else if (swap) begin
      ref_new = REF_SWAP;
    end else if (copy) begin
      ref_new = REF_COPY;
    end else if (confirm) begin
      ref_new = REF_CONFIRM;
    end else if (baseline) begin
      ref_new = REF_BASELINE;
    end else begin
      ref_new = REF_NONE;
    end
  end

  // held until the write-back port closes, or over a structure change
  always_comb begin
    ref_exec        = REF_NONE;
    ref_held_d      = ref_held_q;
    ref_active_d    = ref_active_q;
    ref_last_good_d = ref_last_good_q;

    if (structure_now) begin
      if (ref_held_q == REF_NONE) begin
        ref_held_d = ref_new;
      end
    end else if (ref_held_q != REF_NONE) begin
      if (!wb_open) begin
        ref_exec   = ref_held_q;
        ref_held_d = REF_NONE;
      end
    end else if (ref_new == REF_CONFIRM || ref_new == REF_BASELINE || !wb_open) begin
      ref_exec = ref_new;
    end else begin
      ref_held_d = ref_new;
    end

    if (structure_now || ref_exec == REF_SWAP) begin
      ref_active_d    = !ref_active_q;
      ref_last_good_d = !ref_active_q;
    end else if (ref_exec == REF_COMMIT) begin
      ref_active_d = !ref_active_q;
    end else if (ref_exec == REF_ROLLBACK) begin
      ref_active_d = ref_last_good_q;
    end else if (ref_exec == REF_CONFIRM) begin
      ref_last_good_d = ref_active_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_held_q      <= REF_NONE;
      ref_active_q    <= 1'b0;
      ref_last_good_q <= 1'b0;
    end else begin
      ref_held_q      <= ref_held_d;
      ref_active_q    <= ref_active_d;
      ref_last_good_q <= ref_last_good_d;
    end
  end

  assign active    = ref_active_q;
  assign last_good = ref_last_good_q;
  assign held_op   = 3'(ref_held_q);

endmodule
