// =============================================================================
// tdpd_coef_chk.sv : coefficient bank exclusivity and swap checks
// =============================================================================

module tdpd_coef_chk
  import tdpd_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            copy,
    input logic            swap,
    input logic            commit,
    input logic            rollback,
    input logic            confirm,
    input logic            baseline,
    input logic            busy,
    input logic            verified,
    input logic      [1:0] bank_write,
    input coef_set_t       bank0,
    input coef_set_t       bank1,
    input coef_set_t       coef_out,
    input logic            tag,
    input logic            apply,
    input logic            structure_change,
    input logic            wb_open,
    input logic            wb_valid,
    input logic            wb_refused,
    input logic            win_req,
    input logic            win_ack
);

  default clocking cb @(posedge clk);
  endclocking

  // An attempt at the last reset edge is not disabled, and $past at the next
  // edge reads the state before reset, so checks across an edge take rst_n.
  default disable iff (!rst_n);

  function automatic coef_set_t identity_set();
    coef_set_t set;
    set       = '0;
    set[0].re = CoefOne;
    return set;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference bank roles, kept from the operations and the write-back port
  // ---------------------------------------------------------------------------
  logic       ref_active_q;
  logic       ref_last_good_q;
  logic [2:0] ref_held_op;
  logic       structure_now;

  assign structure_now = apply && structure_change;

  tdpd_coef_ref u_ref (
      .clk          (clk),
      .rst_n        (rst_n),
      .rollback     (rollback),
      .commit       (commit),
      .swap         (swap),
      .copy         (copy),
      .confirm      (confirm),
      .baseline     (baseline),
      .wb_open      (wb_open),
      .structure_now(structure_now),
      .active       (ref_active_q),
      .last_good    (ref_last_good_q),
      .held_op      (ref_held_op)
  );

  // ---------------------------------------------------------------------------
  // Bank roles at the ports
  // ---------------------------------------------------------------------------
  // The swap proof holds the same two properties against the same reference.
  a_tag_is_active :
  assert property (tag == ref_active_q);

  a_output_is_active_bank :
  assert property (coef_out == (ref_active_q ? bank1 : bank0));

  a_verified_is_last_good :
  assert property (verified == (ref_active_q == ref_last_good_q));

  a_busy_is_held :
  assert property (busy == (ref_held_op != '0));

  // exclusivity
  a_active_never_written :
  assert property (!bank_write[ref_active_q]);

  a_last_good_never_written :
  assert property (!bank_write[ref_last_good_q]);

  a_active_set_stable :
  assert property (##1 $past(rst_n) && $stable(tag) |-> $stable(coef_out));

  a_last_good_bank0_stable :
  assert property (##1 $past(
      rst_n
  ) && (ref_last_good_q == 1'b0) && $stable(
      ref_last_good_q
  ) |-> $stable(
      bank0
  ));

  a_last_good_bank1_stable :
  assert property (##1 $past(
      rst_n
  ) && (ref_last_good_q == 1'b1) && $stable(
      ref_last_good_q
  ) |-> $stable(
      bank1
  ));

  // swap atomicity
  a_no_write_at_swap :
  assert property (rst_n && bank_write != '0 && !structure_now |=> $stable(tag));

  a_swap_not_in_writeback :
  assert property (##1 $past(rst_n) && $changed(tag) |-> !$past(wb_open));

  // bank 0 with the identity set from the first cycle after reset
  a_reset_set :
  assert property ($past(!rst_n) |-> !tag && coef_out == identity_set());

  a_swap_takes_whole_shadow :
  assert property (##1 $past(
      rst_n
  ) && $changed(
      tag
  ) |-> coef_out == ($past(
      structure_now
  ) ? identity_set() : $past(
      tag ? bank0 : bank1
  )));

  // held operation runs once the write-back closes
  a_busy_only_in_writeback :
  assert property (busy && !wb_open && !structure_now |=> !busy);

  a_busy_needs_writeback :
  assert property (!$past(busy) && busy |-> $past(wb_open) || $past(structure_now));

  // no operation is lost at a structure change
  a_structure_keeps_operation :
  assert property (structure_now && !busy && (rollback || commit || swap || copy || confirm ||
      baseline) |=> busy);

  // environment: a structure change only comes at the safe point
  a_structure_at_safe_point :
  assert property (apply && structure_change |-> ref_active_q == ref_last_good_q && !wb_open);

  // write-back refusal follows a beat
  a_refused_after_beat :
  assert property (##1 wb_refused |-> $past(wb_valid));

  // window: one request at a time, one ack per request
  logic window_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_open <= 1'b0;
    end else if (win_req) begin
      window_open <= 1'b1;
    end else if (win_ack) begin
      window_open <= 1'b0;
    end
  end

  // a new request may meet the ack of the one before
  a_window_one_request :
  assert property (win_req |-> !window_open || win_ack);

  a_window_ack_after_request :
  assert property (win_ack |-> window_open);

endmodule

bind tdpd_coef tdpd_coef_chk u_coef_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .copy            (bankctl.copy),
    .swap            (bankctl.swap),
    .commit          (bankctl.commit),
    .rollback        (bankctl.rollback),
    .confirm         (bankctl.confirm),
    .baseline        (bankctl.baseline),
    .busy            (bankctl.busy),
    .verified        (bankctl.verified),
    .bank_write      (bank_write),
    .bank0           (bank_q[0]),
    .bank1           (bank_q[1]),
    .coef_out        (coef.coef),
    .tag             (coef.tag),
    .apply           (cfg.apply),
    .structure_change(cfg.structure_change),
    .wb_open         (bankwr.open),
    .wb_valid        (bankwr.valid),
    .wb_refused      (bankwr.refused),
    .win_req         (win.req),
    .win_ack         (win.ack)
);
