// =============================================================================
// tdpd_learn_win.sv : learning engine register window and steps
// =============================================================================

module tdpd_learn_win
  import tdpd_pkg::*;
  import tdpd_learn_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
           tdpd_win_if.dev                   win,
    input  logic                             locked,
    input  logic           [            4:0] status,
    input  logic           [           31:0] tuples,
    input  logic           [           31:0] cycles,
    input  logic           [           31:0] period,
    input  logic           [EnergyWidth-1:0] err_energy,
    input  logic           [EnergyWidth-1:0] ref_energy,
    input  logic           [  WinEvents-1:0] events,
    output step_t          [      Slots-1:0] steps
);

  localparam int unsigned WordWidth = WinAddrWidth - 2;
  localparam int unsigned PageWidth = 4;
  localparam int unsigned IndexWidth = WordWidth - PageWidth;

  typedef enum logic [PageWidth-1:0] {
    PAGE_STATUS = 4'h0,
    PAGE_STEP   = 4'h2
  } page_e;

  typedef enum logic [IndexWidth-1:0] {
    WORD_STATUS = IndexWidth'(0),
    WORD_TUPLES = IndexWidth'(1),
    WORD_CYCLES = IndexWidth'(2),
    WORD_PERIOD = IndexWidth'(3),
    WORD_ERR_LO = IndexWidth'(4),
    WORD_ERR_HI = IndexWidth'(5),
    WORD_REF_LO = IndexWidth'(6),
    WORD_REF_HI = IndexWidth'(7)
  } word_e;

  // ---------------------------------------------------------------------------
  // Request register
  // ---------------------------------------------------------------------------
  logic                    req_q;
  logic                    write_q;
  logic [WinAddrWidth-1:2] addr_q;
  logic [   StepWidth-1:0] wdata_q;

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
      wdata_q <= win.wdata[StepWidth-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  page_e                  page;
  logic  [IndexWidth-1:0] index;
  logic  [ SlotWidth-1:0] step_slot;
  logic                   step_in_range;
  logic  [ SlotWidth-1:0] step_index;
  logic                   mapped;
  logic                   writable;
  logic                   refused;
  logic  [          31:0] read_value;

  assign page      = page_e'(addr_q[WinAddrWidth-1-:PageWidth]);
  assign index     = addr_q[2+:IndexWidth];
  assign step_slot = addr_q[2+:SlotWidth];
  assign step_in_range = step_slot < SlotWidth'(Slots);
  assign step_index = step_in_range ? step_slot : '0;

  always_comb begin
    mapped     = 1'b1;
    writable   = 1'b0;
    read_value = '0;
    case (page)
      PAGE_STATUS: begin
        case (index)
          WORD_STATUS: read_value = 32'(status);
          WORD_TUPLES: read_value = tuples;
          WORD_CYCLES: read_value = cycles;
          WORD_PERIOD: read_value = period;
          WORD_ERR_LO: read_value = err_energy[31:0];
          WORD_ERR_HI: read_value = 32'(err_energy[EnergyWidth-1:32]);
          WORD_REF_LO: read_value = ref_energy[31:0];
          WORD_REF_HI: read_value = 32'(ref_energy[EnergyWidth-1:32]);
          default:     mapped = 1'b0;
        endcase
      end
      PAGE_STEP: begin
        mapped = (addr_q[WinAddrWidth-PageWidth-1:2+SlotWidth] == '0) && step_in_range;
        writable = 1'b1;
        read_value = mapped ? 32'(steps[step_index]) : '0;
      end
      default: mapped = 1'b0;
    endcase
    if (!mapped) begin
      read_value = '0;
    end
  end

  always_comb begin
    refused = !mapped;
    if (write_q) begin
      if (!writable || locked || wdata_q < StepMin || wdata_q > StepMax) begin
        refused = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < Slots; s++) begin
        steps[s] <= StepReset;
      end
    end else if (req_q && write_q && !refused) begin
      steps[step_index] <= wdata_q;
    end
  end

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
