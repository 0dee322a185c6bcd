// =============================================================================
// tdpd_pachar_hist.sv : basis history of the memory polynomial
// =============================================================================

// Slot s holds phi of slot s for the current sample. A group shifts when the
// update pass reads it, taking slot s - 13 or the new row, so passes must
// visit groups in descending order.
module tdpd_pachar_hist
  import tdpd_pkg::*;
  import tdpd_pachar_pkg::*;
(
    input  logic                          clk,
    input  logic                          load,
    input  logic                          capture,
    input  logic                          shift,
    input  logic         [GroupWidth-1:0] shift_group,
    input  basis_row_t                    row,
    input  logic         [GroupWidth-1:0] forward_group,
    output basis_group_t                  forward_basis,
    output basis_group_t                  update_basis
);

  basis_t     [PaSlots-1:0] basis;
  basis_row_t               row_hold;

  // the update pass shifts the next row in group by group
  always_ff @(posedge clk) begin
    if (capture) begin
      row_hold <= row;
    end
  end

  // ---------------------------------------------------------------------------
  // Shift and load
  // ---------------------------------------------------------------------------
  for (genvar slot = 0; slot < PaSlots; slot++) begin : g_slot
    localparam int unsigned Group = slot / PaLanes;

    basis_t next;

    if (slot < PaOrders) begin : g_new
      assign next = load ? row[slot] : row_hold[slot];
    end else begin : g_old
      assign next = load ? '0 : basis[slot-PaOrders];
    end

    always_ff @(posedge clk) begin
      if (load || (shift && shift_group == GroupWidth'(Group))) begin
        basis[slot] <= next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Group reads
  // ---------------------------------------------------------------------------
  always_comb begin
    forward_basis = '0;
    update_basis  = '0;
    for (int unsigned group = 0; group < PaGroups; group++) begin
      if (forward_group == GroupWidth'(group)) begin
        forward_basis = basis[PaLanes*group+:PaLanes];
      end
      if (shift_group == GroupWidth'(group)) begin
        update_basis = basis[PaLanes*group+:PaLanes];
      end
    end
  end

endmodule
