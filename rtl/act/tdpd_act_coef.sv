// =============================================================================
// tdpd_act_coef.sv : coefficient sampling and slot enables
// =============================================================================

// Slots outside the programmed structure are cleared here, so the datapath
// behind this register always sums every slot. The structure is registered
// once more than the set because the bank unit swaps in the identity set one
// edge after the apply that changes the structure, and both must reach the
// same group.
module tdpd_act_coef
  import tdpd_pkg::*;
(
    input  logic            clk,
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

  localparam int unsigned LagGroups = MaxCross;

  // ---------------------------------------------------------------------------
  // Structure, one edge ahead of the set
  // ---------------------------------------------------------------------------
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

  // main terms a_kq
  for (genvar q = 0; q <= MaxMemory; q++) begin : g_memory
    for (genvar k = 0; k < MaxOrder; k++) begin : g_order
      if (q == 0) begin : g_center
        assign enabled[main_slot(k, q)] = (k < order_q);
      end else begin : g_tap
        assign enabled[main_slot(k, q)] = (k < order_q) && (q <= memory_q);
      end
    end
  end

  // cross terms b_km and c_km
  for (genvar group = 0; group < CrossGroups; group++) begin : g_cross
    localparam int unsigned Distance = (group < LagGroups) ? group + 1 : group - LagGroups + 1;
    logic depth_ok;

    if (group < LagGroups) begin : g_lag
      assign depth_ok = (Distance <= lag_q);
    end else begin : g_lead
      assign depth_ok = (Distance <= lead_q);
    end

    for (genvar k = 1; k <= MaxCrossOrder; k++) begin : g_order
      assign enabled[cross_slot(group, k)] = depth_ok && (k <= cross_order_q) && (k < order_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Masked set and tag
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      coef_out[slot] <= enabled[slot] ? coef_in[slot] : '0;
    end
    tag_out <= tag_in;
  end

endmodule
