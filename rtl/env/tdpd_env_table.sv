// =============================================================================
// tdpd_env_table.sv : shaping table banks and their window
// =============================================================================

module tdpd_env_table
  import tdpd_pkg::*;
  import tdpd_env_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
           tdpd_win_if.dev             win,
    input  logic                       apply,
    input  logic                       active_bank,
    input  logic                       shadow_bank,
    output shape_bank_t    [Banks-1:0] tables
);

  localparam int unsigned WordBytes = 4;
  localparam int unsigned EntryLsb = $clog2(WordBytes);
  localparam int unsigned BankLsb = EntryLsb + SegmentBits;
  localparam int unsigned HoldWidth = $clog2(EnvSettleEdges);
  localparam logic [HoldWidth-1:0] HoldEdges = HoldWidth'(EnvSettleEdges - 1);
  localparam logic [EnvCodeWidth-1:0] ResetSlope = EnvCodeWidth'(1024);

  // ---------------------------------------------------------------------------
  // Bank replaced by an apply
  // ---------------------------------------------------------------------------
  // The apply pulse is high in the cycle after the apply edge, and the bank
  // register then still holds the bank that was active before that edge.
  logic                 previous_bank_q;
  logic                 replaced_bank_q;
  logic [HoldWidth-1:0] hold_q;
  logic                 replaced_held;
  logic                 replaced_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      previous_bank_q <= 1'b0;
      replaced_bank_q <= 1'b0;
      hold_q          <= '0;
    end else begin
      previous_bank_q <= active_bank;
      if (apply) begin
        replaced_bank_q <= previous_bank_q;
        hold_q          <= HoldEdges;
      end else if (hold_q != '0) begin
        hold_q <= hold_q - 1'b1;
      end
    end
  end

  assign replaced_held = apply || (hold_q != '0);
  assign replaced_bank = apply ? previous_bank_q : replaced_bank_q;

  // ---------------------------------------------------------------------------
  // Decode and protection
  // ---------------------------------------------------------------------------
  logic                   mapped;
  logic                   bank;
  logic [SegmentBits-1:0] entry;
  logic [      Banks-1:0] writable;
  logic                   accept_write;
  logic [      Banks-1:0] table_write;

  assign mapped = (win.addr[WinAddrWidth-1:BankLsb+1] == '0) && (win.addr[EntryLsb-1:0] == '0);
  assign bank   = win.addr[BankLsb];
  assign entry  = win.addr[BankLsb-1:EntryLsb];

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      writable[b] = (1'(b) != active_bank) && (1'(b) != shadow_bank) &&
          !(replaced_held && (1'(b) == replaced_bank));
    end
  end

  assign accept_write = win.req && win.write && mapped && writable[bank];

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      table_write[b] = accept_write && (1'(b) == bank);
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < Banks; b++) begin
        for (int i = 0; i < EnvSegments; i++) begin
          tables[b][i].value <= EnvCodeWidth'(1024 * i);
          tables[b][i].slope <= ResetSlope;
        end
      end
    end else begin
      for (int b = 0; b < Banks; b++) begin
        if (table_write[b]) begin
          for (int k = 0; k < WordBytes; k++) begin
            if (win.wstrb[k]) begin
              tables[b][entry][8*k+:8] <= win.wdata[8*k+:8];
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Answer
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win.ack   <= 1'b0;
      win.rdata <= '0;
      win.err   <= 1'b0;
    end else begin
      win.ack   <= win.req;
      win.rdata <= (win.req && !win.write && mapped) ? 32'(tables[bank][entry]) : '0;
      win.err   <= win.req && !(mapped && (!win.write || writable[bank]));
    end
  end

  assign win.events = '0;

endmodule
