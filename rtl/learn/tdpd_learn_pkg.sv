// =============================================================================
// tdpd_learn_pkg.sv : learning engine widths, types and slot decode
// =============================================================================

package tdpd_learn_pkg;
  import tdpd_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned LearnLanes = 16;
  localparam int unsigned WeightGroups = (Slots + LearnLanes - 1) / LearnLanes;
  localparam int unsigned PaGroups = (PaSlots + LearnLanes - 1) / LearnLanes;
  localparam int unsigned GroupWidth = $clog2(WeightGroups);
  localparam int unsigned Taps = MaxMemory + 1;
  localparam int unsigned Lookahead = MaxCross;
  localparam int unsigned WindowDepth = Taps + Lookahead;
  localparam int unsigned UpdateDelay = 4;
  localparam int unsigned ChainDepth = WindowDepth + MaxMemory + UpdateDelay;
  localparam int unsigned DiffLag = 2;
  localparam int unsigned YcDepth = Lookahead + DiffLag + Taps;
  localparam int unsigned EpsDepth = 16;
  localparam int unsigned EpsIndexWidth = $clog2(EpsDepth);

  localparam int unsigned RowWidth = PowWidth;
  localparam int unsigned OperandWidth = 23;
  localparam int unsigned FactorWidth = 26;
  localparam int unsigned ProductWidth = FactorWidth + OperandWidth;
  localparam int unsigned SumWidth = 64;
  localparam int unsigned ExtraFrac = 20;
  localparam int unsigned WorkWidth = CoefWidth + ExtraFrac;
  localparam int unsigned GainWidth = 24;
  localparam int unsigned WideGainWidth = 26;
  localparam int unsigned ErrorWidth = 17;
  localparam int unsigned EpsWidth = 28;
  localparam int unsigned StepWidth = 6;
  localparam int unsigned ShiftWidth = 6;
  localparam int unsigned EnergyWidth = 48;

  localparam logic [StepWidth-1:0] StepMin = StepWidth'(1);
  localparam logic [StepWidth-1:0] StepMax = StepWidth'(40);
  localparam logic [StepWidth-1:0] StepReset = StepWidth'(12);

  localparam logic signed [WorkWidth-1:0] WorkMin = {1'b1, {(WorkWidth - 1) {1'b0}}};
  localparam logic signed [WorkWidth-1:0] WorkMax =
      {1'b0, {(WorkWidth - 1) {1'b1}}} - WorkWidth'(1 << (ExtraFrac - 1));

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef logic [MaxOrder-1:0][RowWidth-1:0] rows_t;

  typedef struct packed {
    sample_t value;
    rows_t   rows;
  } entry_t;

  typedef struct packed {
    logic signed [FactorWidth-1:0] im;
    logic signed [FactorWidth-1:0] re;
  } factor_t;

  typedef struct packed {
    logic signed [SumWidth-1:0] im;
    logic signed [SumWidth-1:0] re;
  } sum_t;

  typedef struct packed {
    logic signed [WorkWidth-1:0] im;
    logic signed [WorkWidth-1:0] re;
  } work_t;

  typedef struct packed {
    logic signed [ErrorWidth-1:0] im;
    logic signed [ErrorWidth-1:0] re;
  } error_t;

  typedef struct packed {
    logic signed [RowWidth-1:0] im;
    logic signed [RowWidth-1:0] re;
  } narrow_t;

  typedef sum_t [Taps-1:0] bins_t;
  typedef factor_t [Taps-1:0] terms_t;
  typedef logic [StepWidth-1:0] step_t;

  typedef enum logic [1:0] {
    PASS_FWD  = 2'd0,
    PASS_DIFF = 2'd1,
    PASS_GRAD = 2'd2
  } lane_pass_e;

  typedef enum logic [1:0] {
    TERM_MAIN = 2'd0,
    TERM_LAG  = 2'd1,
    TERM_LEAD = 2'd2
  } term_e;

  typedef struct packed {
    term_e      kind;
    logic [3:0] order;
    logic [2:0] offset;
  } term_t;

  // actuator structure fields that enable a weight slot
  typedef struct packed {
    logic [3:0] order;
    logic [2:0] memory;
    logic [2:0] lag;
    logic [2:0] lead;
    logic [2:0] cross_order;
  } shape_t;

  // ---------------------------------------------------------------------------
  // Slot decode
  // ---------------------------------------------------------------------------
  // Decode of every {group, lane} index, counted through the slots in order.
  // Indexes past the last slot decode as main slot 0, so that every read of
  // the array stays inside its window and rows.
  localparam int unsigned GroupSlots = (1 << GroupWidth) * LearnLanes;

  function automatic term_t [GroupSlots-1:0] term_table();
    term_t [GroupSlots-1:0] table_value;
    term_t                  term;
    term.kind   = TERM_MAIN;
    term.order  = 4'd0;
    term.offset = 3'd0;
    table_value = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      table_value[slot] = term;
      if (term.kind == TERM_MAIN) begin
        if (int'(term.order) == MaxOrder - 1) begin
          term.order  = 4'd0;
          term.offset = term.offset + 3'd1;
          if (slot == MainSlots - 1) begin
            term.kind   = TERM_LAG;
            term.order  = 4'd1;
            term.offset = 3'd1;
          end
        end else begin
          term.order = term.order + 4'd1;
        end
      end else if (int'(term.order) == MaxCrossOrder) begin
        term.order  = 4'd1;
        term.offset = term.offset + 3'd1;
        if (int'(term.offset) > MaxCross) begin
          term.kind   = TERM_LEAD;
          term.offset = 3'd1;
        end
      end else begin
        term.order = term.order + 4'd1;
      end
    end
    return table_value;
  endfunction

  localparam term_t [GroupSlots-1:0] SlotTerms = term_table();

  // window position of the row a slot reads, sample n + Lookahead first
  function automatic int unsigned slot_position(input term_e kind, input logic [2:0] offset);
    case (kind)
      TERM_LAG:  return Lookahead + int'(offset);
      TERM_LEAD: return Lookahead - int'(offset);
      default:   return Lookahead + int'(offset);
    endcase
  endfunction

  function automatic logic weight_enabled(input int unsigned slot, input shape_t act);
    return act_slot_enabled(slot, act.order, act.memory, act.lag, act.lead, act.cross_order);
  endfunction

  function automatic logic model_enabled(input int unsigned slot, input eng_cfg_t eng);
    return pa_slot_enabled(slot, eng.pa_order, eng.pa_memory);
  endfunction

endpackage
