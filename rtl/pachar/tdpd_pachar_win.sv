// =============================================================================
// tdpd_pachar_win.sv : PA characterization register window
// =============================================================================

module tdpd_pachar_win
  import tdpd_pkg::*;
  import tdpd_pachar_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          tdpd_win_if.dev win,

    input logic                      locked,
    input logic                      busy,
    input logic                      saturated,
    input logic                      block_done,
    input logic    [           31:0] tuples,
    input logic    [           31:0] cycles,
    input logic    [EnergyWidth-1:0] err_energy,
    input logic    [EnergyWidth-1:0] ref_energy,
    input pa_set_t                   model,
    input step_t   [    PaSlots-1:0] steps,
    input logic    [  WinEvents-1:0] events,

    output logic                   write_re,
    output logic                   write_im,
    output logic                   write_step,
    output logic [PaSlotWidth-1:0] write_slot,
    output logic [  CoefWidth-1:0] write_data
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam int unsigned WordWidth = WinAddrWidth - 2;
  localparam int unsigned PageWidth = 4;
  localparam int unsigned IndexWidth = WordWidth - PageWidth;

  typedef enum logic [PageWidth-1:0] {
    PAGE_STATUS = 4'h0,
    PAGE_MODEL  = 4'h1,
    PAGE_STEP   = 4'h2
  } page_e;

  typedef enum logic [IndexWidth-1:0] {
    WORD_STATUS = IndexWidth'(0),
    WORD_TUPLES = IndexWidth'(1),
    WORD_CYCLES = IndexWidth'(2),
    WORD_ERR_LO = IndexWidth'(4),
    WORD_ERR_HI = IndexWidth'(5),
    WORD_REF_LO = IndexWidth'(6),
    WORD_REF_HI = IndexWidth'(7)
  } word_e;

  localparam int unsigned StatusBusy = 0;
  localparam int unsigned StatusSaturated = 1;
  localparam int unsigned StatusDone = 2;

  // ---------------------------------------------------------------------------
  // Request register
  // ---------------------------------------------------------------------------
  logic                    req_q;
  logic                    write_q;
  logic [WinAddrWidth-1:2] addr_q;
  logic [   CoefWidth-1:0] wdata_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_q <= 1'b0;
    end else begin
      req_q <= win.req;
    end
  end

  always_ff @(posedge clk) begin
    if (win.req) begin
      write_q <= win.write;
      addr_q  <= win.addr[WinAddrWidth-1:2];
      wdata_q <= win.wdata[CoefWidth-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  page_e                   page;
  logic  [ IndexWidth-1:0] index;
  logic  [PaSlotWidth-1:0] model_slot;
  logic                    model_im;
  logic                    mapped;
  logic                    writable;
  logic                    refused;
  logic  [           31:0] read_value;
  coef_t                   model_read;
  logic  [  StepWidth-1:0] step_wdata;
  logic  [PaSlotWidth-1:0] step_slot;
  step_t                   step_read;

  assign page       = page_e'(addr_q[WinAddrWidth-1-:PageWidth]);
  assign index      = addr_q[2+:IndexWidth];
  assign model_slot = addr_q[3+:PaSlotWidth];
  assign model_im   = addr_q[2];
  assign model_read = (model_slot < PaSlotWidth'(PaSlots)) ? model[model_slot] : '0;
  assign step_wdata = wdata_q[StepWidth-1:0];
  assign step_slot  = addr_q[2+:PaSlotWidth];
  assign step_read  = (step_slot < PaSlotWidth'(PaSlots)) ? steps[step_slot] : '0;

  always_comb begin
    mapped     = 1'b1;
    writable   = 1'b0;
    read_value = '0;
    case (page)
      PAGE_STATUS: begin
        case (index)
          WORD_STATUS: begin
            read_value[StatusBusy]      = busy;
            read_value[StatusSaturated] = saturated;
            read_value[StatusDone]      = block_done;
          end
          WORD_TUPLES: read_value = tuples;
          WORD_CYCLES: read_value = cycles;
          WORD_ERR_LO: read_value = err_energy[31:0];
          WORD_ERR_HI: read_value = 32'(err_energy[EnergyWidth-1:32]);
          WORD_REF_LO: read_value = ref_energy[31:0];
          WORD_REF_HI: read_value = 32'(ref_energy[EnergyWidth-1:32]);
          default:     mapped = 1'b0;
        endcase
      end
      PAGE_MODEL: begin
        mapped = (addr_q[IndexWidth+1:3+PaSlotWidth] == '0) && (model_slot < PaSlotWidth'(PaSlots));
        writable = 1'b1;
        read_value = model_im ? 32'(model_read.im) : 32'(model_read.re);
      end
      PAGE_STEP: begin
        mapped = (addr_q[IndexWidth+1:2+PaSlotWidth] == '0) && (step_slot < PaSlotWidth'(PaSlots));
        writable = 1'b1;
        read_value = 32'(step_read);
      end
      default: mapped = 1'b0;
    endcase
    if (!mapped) begin
      read_value = '0;
    end
  end

  // writes need an idle engine with adaptation stopped
  always_comb begin
    refused = !mapped;
    if (write_q) begin
      if (!writable || locked) begin
        refused = 1'b1;
      end
      if (page == PAGE_STEP && (step_wdata < StepMin || step_wdata > StepMax)) begin
        refused = 1'b1;
      end
    end
  end

  assign write_re   = req_q && write_q && !refused && page == PAGE_MODEL && !model_im;
  assign write_im   = req_q && write_q && !refused && page == PAGE_MODEL && model_im;
  assign write_step = req_q && write_q && !refused && page == PAGE_STEP;
  assign write_slot = (page == PAGE_STEP) ? step_slot : model_slot;
  assign write_data = wdata_q;

  // ---------------------------------------------------------------------------
  // Answer
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win.ack   <= 1'b0;
      win.err   <= 1'b0;
      win.rdata <= '0;
    end else begin
      win.ack   <= req_q;
      win.err   <= req_q && refused;
      win.rdata <= (req_q && !write_q) ? read_value : '0;
    end
  end

  assign win.events = events;

endmodule
