// =============================================================================
// tdpd_coef_prop.sv : bank exclusivity and swap proof harness
// =============================================================================

module tdpd_coef_prop
  import tdpd_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    // configuration apply
    input logic                     apply,
    input logic                     structure_change,
    input logic                     running,
    // bank operations
    input logic                     op_copy,
    input logic                     op_swap,
    input logic                     op_commit,
    input logic                     op_rollback,
    input logic                     op_confirm,
    input logic                     op_baseline,
    input logic  [            15:0] op_nmse,
    // learning write-back
    input logic                     wb_open,
    input logic                     wb_valid,
    input logic  [   SlotWidth-1:0] wb_slot,
    input coef_t                    wb_value,
    input logic                     wb_close,
    input logic                     wb_abort,
    // register window
    input logic                     win_req,
    input logic                     win_write,
    input logic  [WinAddrWidth-1:0] win_addr,
    input logic  [            31:0] win_wdata,
    input logic  [             3:0] win_wstrb,
    // symbolic slot, sampled in the reset cycle
    input logic  [   SlotWidth-1:0] probe
);

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  tdpd_cfg_if cfg ();
  tdpd_ctl_if ctl ();
  tdpd_coef_if coef ();
  tdpd_bankctl_if bankctl ();
  tdpd_bankwr_if bankwr ();
  tdpd_win_if win ();

  assign cfg.cfg              = '0;
  assign cfg.apply            = apply;
  assign cfg.structure_change = structure_change;
  assign cfg.drain_req        = 1'b0;
  assign ctl.running          = running;

  assign bankctl.copy         = op_copy;
  assign bankctl.swap         = op_swap;
  assign bankctl.commit       = op_commit;
  assign bankctl.rollback     = op_rollback;
  assign bankctl.confirm      = op_confirm;
  assign bankctl.baseline     = op_baseline;
  assign bankctl.nmse         = op_nmse;

  assign bankwr.open          = wb_open;
  assign bankwr.valid         = wb_valid;
  assign bankwr.slot          = wb_slot;
  assign bankwr.value         = wb_value;
  assign bankwr.close         = wb_close;
  assign bankwr.abort         = wb_abort;

  assign win.req              = win_req;
  assign win.write            = win_write;
  assign win.addr             = win_addr;
  assign win.wdata            = win_wdata;
  assign win.wstrb            = win_wstrb;

  tdpd_coef u_coef (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .ctl    (ctl),
      .coef   (coef),
      .bankctl(bankctl),
      .bankwr (bankwr),
      .win    (win)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The proof starts in reset. The initial value belongs to the harness only.
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  always_comb begin
    if (first) begin
      assume (!rst_n);
    end
  end

  // a structure change comes only at the safe point
  always_comb begin
    if (apply && structure_change) begin
      assume (bankctl.verified && !wb_open);
    end
  end

  // One symbolic slot, taken in the reset cycle and held, stands for every slot.
  logic [SlotWidth-1:0] slot;
  logic [SlotWidth-1:0] slot_q;

  always_ff @(posedge clk) begin
    if (first) begin
      slot_q <= probe;
    end
  end

  assign slot = slot_q;

  always_comb begin
    assume (slot < SlotWidth'(Slots));
  end

  // ---------------------------------------------------------------------------
  // Previous-cycle values
  // ---------------------------------------------------------------------------
  localparam coef_t IdentitySlot = '{im: '0, re: CoefOne};

  coef_set_t bank0;
  coef_set_t bank1;
  coef_t identity_slot;
  coef_t out_slot;
  coef_t shadow_slot;
  coef_t last_good_slot;
  logic last_good;

  assign bank0          = u_coef.bank_q[0];
  assign bank1          = u_coef.bank_q[1];
  assign identity_slot  = (slot == '0) ? IdentitySlot : '0;
  assign out_slot       = coef.coef[slot];
  assign last_good      = u_coef.last_good_q;
  assign shadow_slot    = coef.tag ? bank0[slot] : bank1[slot];
  assign last_good_slot = last_good ? bank1[slot] : bank0[slot];

  logic  run_q;
  logic  tag_q;
  logic  last_good_q;
  logic  open_q;
  logic  busy_q;
  logic  structure_q;
  logic  structure_q2;
  coef_t out_q;
  coef_t shadow_q;
  coef_t last_good_set_q;

  always_ff @(posedge clk) begin
    run_q           <= rst_n;
    tag_q           <= coef.tag;
    last_good_q     <= last_good;
    open_q          <= wb_open;
    busy_q          <= bankctl.busy;
    structure_q     <= apply && structure_change;
    structure_q2    <= structure_q;
    out_q           <= out_slot;
    shadow_q        <= shadow_slot;
    last_good_set_q <= last_good_slot;
  end

  // both edges of the step under check are out of reset
  logic step;

  assign step = rst_n && run_q;

  // ---------------------------------------------------------------------------
  // Reference bank roles, kept from the operations and the write-back port
  // ---------------------------------------------------------------------------
  logic       ref_active_q;
  logic       ref_last_good_q;
  logic [2:0] ref_held_op;

  tdpd_coef_ref u_ref (
      .clk          (clk),
      .rst_n        (rst_n),
      .rollback     (op_rollback),
      .commit       (op_commit),
      .swap         (op_swap),
      .copy         (op_copy),
      .confirm      (op_confirm),
      .baseline     (op_baseline),
      .wb_open      (wb_open),
      .structure_now(apply && structure_change),
      .active       (ref_active_q),
      .last_good    (ref_last_good_q),
      .held_op      (ref_held_op)
  );

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    c_commit_after_writeback :
    cover (step && (coef.tag != tag_q) && !structure_q && u_coef.learned_q[coef.tag]);
  end

  always_comb begin
    c_held_operation_runs : cover (step && busy_q && !bankctl.busy && (coef.tag != tag_q));
  end

  always_comb begin
    c_structure_swap : cover (step && structure_q && (coef.tag != tag_q));
  end

  always_comb begin
    c_operation_after_structure :
    cover (step && structure_q2 && busy_q && !bankctl.busy && (coef.tag != tag_q));
  end

`ifdef PROVE_EXCLUSIVITY
  // ---------------------------------------------------------------------------
  // Bank exclusivity
  // ---------------------------------------------------------------------------
  always_comb begin
    a_active_never_written : assert (!rst_n || !u_coef.bank_write[u_coef.active_q]);
  end

  always_comb begin
    a_last_good_never_written : assert (!rst_n || !u_coef.bank_write[u_coef.last_good_q]);
  end

  always_comb begin
    a_active_set_stable : assert (!step || (coef.tag != tag_q) || (out_slot == out_q));
  end

  always_comb begin
    a_last_good_set_stable :
    assert (!step || (last_good != last_good_q) || (last_good_slot == last_good_set_q));
  end

`endif

`ifdef PROVE_SWAP
  // ---------------------------------------------------------------------------
  // Swap atomicity
  // ---------------------------------------------------------------------------
  always_comb begin
    a_tag_is_active : assert (first || (coef.tag == ref_active_q));
  end

  always_comb begin
    a_output_is_active_bank :
    assert (first || (out_slot == (ref_active_q ? bank1[slot] : bank0[slot])));
  end

  always_comb begin
    a_verified_is_last_good :
    assert (first || (bankctl.verified == (ref_active_q == ref_last_good_q)));
  end

  always_comb begin
    a_busy_is_held : assert (first || (bankctl.busy == (ref_held_op != '0)));
  end

  // The held operation of the reference is the unit's own, for induction.
  always_comb begin
    a_inv_held_op : assert (first || (u_coef.held_q == ref_held_op));
  end

  always_comb begin
    a_no_write_at_swap :
    assert (!rst_n || (u_coef.bank_write == '0) || (u_coef.active_d == u_coef.active_q) ||
            u_coef.structure);
  end

  always_comb begin
    a_swap_takes_whole_shadow :
    assert (!step || (coef.tag == tag_q) ||
            (structure_q ? (out_slot == identity_slot) : (out_slot == shadow_q)));
  end

  always_comb begin
    a_swap_not_in_writeback : assert (!step || (coef.tag == tag_q) || !open_q);
  end

  // ---------------------------------------------------------------------------
  // Held operations
  // ---------------------------------------------------------------------------
  always_comb begin
    a_busy_ends_with_writeback :
    assert (!step || !busy_q || open_q || structure_q || !bankctl.busy);
  end

  always_comb begin
    a_busy_needs_writeback : assert (!step || busy_q || !bankctl.busy || open_q || structure_q);
  end
`endif

endmodule
