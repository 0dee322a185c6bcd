// =============================================================================
// tdpd_pachar_pkg.sv : PA characterization widths and slot helpers
// =============================================================================

package tdpd_pachar_pkg;
  import tdpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned PaLanes = 8;
  localparam int unsigned PaGroups = (PaSlots + PaLanes - 1) / PaLanes;
  localparam int unsigned GroupWidth = $clog2(PaGroups);
  localparam int unsigned PaOrders = MaxOrder;
  localparam int unsigned LaneWidthBits = $clog2(PaLanes);
  localparam int unsigned GroupSlots = 1 << (GroupWidth + LaneWidthBits);

  localparam int unsigned BasisWidth = 18;
  localparam int unsigned ErrorWidth = 17;
  localparam int unsigned ExtraFrac = 20;
  localparam int unsigned WorkWidth = CoefWidth + ExtraFrac;
  localparam int unsigned StepWidth = 6;
  localparam int unsigned StepShiftWidth = 6;
  localparam int unsigned MaxShift = 6;
  localparam int unsigned EnergyWidth = 48;
  localparam int unsigned AccWidth = 51;

  localparam logic [StepWidth-1:0] StepMin = StepWidth'(3);
  localparam logic [StepWidth-1:0] StepMax = StepWidth'(34);
  localparam logic [StepWidth-1:0] StepReset = StepWidth'(12);

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [BasisWidth-1:0] im;
    logic signed [BasisWidth-1:0] re;
  } basis_t;

  typedef struct packed {
    logic signed [WorkWidth-1:0] im;
    logic signed [WorkWidth-1:0] re;
  } work_t;

  typedef struct packed {
    logic signed [ErrorWidth-1:0] im;
    logic signed [ErrorWidth-1:0] re;
  } error_t;

  typedef basis_t [PaOrders-1:0] basis_row_t;
  typedef basis_t [PaLanes-1:0] basis_group_t;
  typedef coef_t [PaLanes-1:0] coef_group_t;
  typedef work_t [PaLanes-1:0] work_group_t;
  typedef logic [StepWidth-1:0] step_t;
  typedef step_t [PaLanes-1:0] step_group_t;
  typedef logic [2:0] shift_t;

  // ---------------------------------------------------------------------------
  // Slot map
  // ---------------------------------------------------------------------------
  function automatic int unsigned slot_order(input int unsigned slot);
    return slot % PaOrders;
  endfunction

  function automatic int unsigned slot_shift(input int unsigned slot);
    return order_shift(slot_order(slot));
  endfunction

  // s_p of every slot, indexed by {group, lane}. The table is filled for
  // every value of that index, so a group past PaGroups still reads inside it.
  function automatic shift_t [GroupSlots-1:0] shift_table();
    shift_t [GroupSlots-1:0] table_value;
    for (int unsigned slot = 0; slot < GroupSlots; slot++) begin
      table_value[slot] = shift_t'(slot_shift(slot));
    end
    return table_value;
  endfunction

  localparam shift_t [GroupSlots-1:0] ShiftTable = shift_table();

  // rounded coefficient of a working value
  function automatic coef_t round_work(input work_t value);
    coef_t result;
    result.re = round_component(value.re);
    result.im = round_component(value.im);
    return result;
  endfunction

  function automatic logic signed [CoefWidth-1:0] round_component(
      input logic signed [WorkWidth-1:0] value);
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [WorkWidth:0] sum;
    /* verilator lint_on UNUSEDSIGNAL */
    logic signed [CoefWidth:0] rounded;
    sum     = (WorkWidth + 1)'(value) + (WorkWidth + 1)'(1 << (ExtraFrac - 1));
    rounded = sum[WorkWidth:ExtraFrac];
    if (rounded > (CoefWidth + 1)'((1 << (CoefWidth - 1)) - 1)) begin
      return {1'b0, {(CoefWidth - 1) {1'b1}}};
    end
    return rounded[CoefWidth-1:0];
  endfunction

endpackage
