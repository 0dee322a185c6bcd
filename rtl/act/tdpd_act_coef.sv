// =============================================================================
// tdpd_act_coef.sv : coefficient sampling and slot enables
// =============================================================================

module tdpd_act_coef
  import tdpd_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic      [3:0] order,
    input  logic      [2:0] memory,
    input  logic      [2:0] lag,
    input  logic      [2:0] lead,
    input  logic      [2:0] cross_order,
    input  coef_set_t       coef_in,
    input  logic            tag_in,
    output coef_set_t       coef_out,
    output logic            tag_out
);

  // ---------------------------------------------------------------------------
  // Structure, one edge ahead of the set
  // ---------------------------------------------------------------------------
  // The bank unit swaps in the identity set one edge after the apply that
  // changes the structure, so the structure is held back one edge to reach
  // the same group as that set.
  logic [3:0] order_q;
  logic [2:0] memory_q;
  logic [2:0] lag_q;
  logic [2:0] lead_q;
  logic [2:0] cross_order_q;

  always_ff @(posedge clk) begin
    order_q       <= order;
    memory_q      <= memory;
    lag_q         <= lag;
    lead_q        <= lead;
    cross_order_q <= cross_order;
  end

  // ---------------------------------------------------------------------------
  // Slot enables
  // ---------------------------------------------------------------------------
  logic [Slots-1:0] enabled;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    assign enabled[slot] = act_slot_enabled(slot, order_q, memory_q, lag_q, lead_q, cross_order_q);
  end

  // ---------------------------------------------------------------------------
  // Masked set and tag
  // ---------------------------------------------------------------------------
  // Disabled slots are cleared here, so the datapath behind sums every slot.
  // The set leaves unregistered because each lane registers its own copy, and
  // the tag leaves registered to stay with those copies.
  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      coef_out[slot] = enabled[slot] ? coef_in[slot] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_out <= 1'b0;
    end else begin
      tag_out <= tag_in;
    end
  end

endmodule
