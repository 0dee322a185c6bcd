// =============================================================================
// tdpd_pachar_coef.sv : working, rounded and step arrays of the model
// =============================================================================

module tdpd_pachar_coef
  import tdpd_pkg::*;
  import tdpd_pachar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // clears
    input logic               clear_all,
    input logic               clear_disabled,
    input logic [PaSlots-1:0] enabled,

    // forward pass
    input  logic        [GroupWidth-1:0] forward_group,
    output coef_group_t                  forward_coef,

    // update pass
    input  logic        [GroupWidth-1:0] step_group,
    output step_group_t                  step_read,
    input  logic        [GroupWidth-1:0] work_group,
    output work_group_t                  work_read,
    input  logic                         work_write,
    input  logic        [GroupWidth-1:0] work_write_group,
    input  logic        [   PaLanes-1:0] work_lanes,
    input  work_group_t                  work_data,
    input  logic                         round_write,
    input  logic        [GroupWidth-1:0] round_group,
    input  logic        [   PaLanes-1:0] round_lanes,
    input  coef_group_t                  round_data,

    // register window
    input logic                   window_write_re,
    input logic                   window_write_im,
    input logic                   window_write_step,
    input logic [PaSlotWidth-1:0] window_slot,
    input logic [  CoefWidth-1:0] window_data,

    output pa_set_t               model,
    output step_t   [PaSlots-1:0] steps
);

  work_t [PaSlots-1:0] work;

  // ---------------------------------------------------------------------------
  // Slot storage
  // ---------------------------------------------------------------------------
  for (genvar slot = 0; slot < PaSlots; slot++) begin : g_slot
    localparam int unsigned Group = slot / PaLanes;
    localparam int unsigned Lane = slot % PaLanes;

    logic window_hit;

    assign window_hit = (window_slot == PaSlotWidth'(slot));

    always_ff @(posedge clk) begin
      if (!rst_n || clear_all || (clear_disabled && !enabled[slot])) begin
        work[slot]  <= '0;
        model[slot] <= '0;
      end else begin
        if (work_write && work_write_group == GroupWidth'(Group) && work_lanes[Lane]) begin
          work[slot] <= work_data[Lane];
        end
        if (round_write && round_group == GroupWidth'(Group) && round_lanes[Lane]) begin
          model[slot] <= round_data[Lane];
        end
        if (window_write_re && window_hit) begin
          work[slot].re  <= {window_data[CoefWidth-1:0], ExtraFrac'(0)};
          model[slot].re <= window_data[CoefWidth-1:0];
        end
        if (window_write_im && window_hit) begin
          work[slot].im  <= {window_data[CoefWidth-1:0], ExtraFrac'(0)};
          model[slot].im <= window_data[CoefWidth-1:0];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        steps[slot] <= StepReset;
      end else if (window_write_step && window_hit) begin
        steps[slot] <= window_data[StepWidth-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Group reads
  // ---------------------------------------------------------------------------
  always_comb begin
    forward_coef = '0;
    step_read    = '0;
    work_read    = '0;
    for (int unsigned group = 0; group < PaGroups; group++) begin
      if (forward_group == GroupWidth'(group)) begin
        forward_coef = model[PaLanes*group+:PaLanes];
      end
      if (step_group == GroupWidth'(group)) begin
        step_read = steps[PaLanes*group+:PaLanes];
      end
      if (work_group == GroupWidth'(group)) begin
        work_read = work[PaLanes*group+:PaLanes];
      end
    end
  end

endmodule
