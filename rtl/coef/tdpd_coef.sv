// =============================================================================
// tdpd_coef.sv : coefficient banks
// =============================================================================

module tdpd_coef
  import tdpd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    tdpd_cfg_if.unit cfg,
    tdpd_ctl_if.mon ctl,
    tdpd_coef_if.bank coef,
    tdpd_bankctl_if.bank bankctl,
    tdpd_bankwr_if.bank bankwr,
    tdpd_win_if.dev win
);

  localparam int unsigned Banks = 2;
  localparam int unsigned NmseWidth = 16;
  localparam logic [NmseWidth-1:0] NmseUnknown = 16'h7FFF;

  // ---------------------------------------------------------------------------
  // Window map
  // ---------------------------------------------------------------------------
  localparam int unsigned SlotAddrLsb = 3;
  localparam int unsigned BankAddrBit = 12;
  localparam int unsigned PartAddrBit = 2;

  localparam int unsigned EvRefused = 0;
  localparam int unsigned EvChanged = 1;
  localparam int unsigned EvRolledBack = 2;
  localparam int unsigned EvConfirmed = 3;

  typedef enum logic [2:0] {
    OP_NONE     = 3'd0,
    OP_ROLLBACK = 3'd1,
    OP_COMMIT   = 3'd2,
    OP_SWAP     = 3'd3,
    OP_COPY     = 3'd4,
    OP_CONFIRM  = 3'd5,
    OP_BASELINE = 3'd6
  } op_e;

  typedef struct packed {
    logic writeback;
    logic running;
    logic protect;
    logic active;
  } flags_t;

  typedef struct packed {
    logic [NmseWidth-1:0] nmse;
    logic [8:0]           reserved;
    logic                 learned_shadow;
    logic                 nmse_known;
    logic                 busy;
    logic                 learned_active;
    logic                 verified;
    logic                 last_good;
    logic                 active;
  } status_t;

  function automatic coef_set_t identity_set();
    coef_set_t set;
    set       = '0;
    set[0].re = CoefOne;
    return set;
  endfunction

  localparam coef_set_t IdentitySet = identity_set();

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  coef_set_t                 bank_q       [Banks];
  logic                      active_q;
  logic                      last_good_q;
  logic      [NmseWidth-1:0] nmse_q;
  logic                      nmse_known_q;
  logic      [    Banks-1:0] learned_q;
  op_e                       held_q;
  logic      [NmseWidth-1:0] held_nmse_q;
  flags_t                    flags_q;
  logic                      wb_clean_q;

  logic                      shadow;
  logic                      protect;
  logic                      busy;

  assign shadow  = ~active_q;
  assign protect = (last_good_q == shadow);
  assign busy    = (held_q != OP_NONE);

  // ---------------------------------------------------------------------------
  // Operation select and hold
  // ---------------------------------------------------------------------------
  logic structure;
  op_e  op_new;
  op_e  op_exec;
  op_e  held_d;

  assign structure = cfg.apply & cfg.structure_change;

  always_comb begin
    if (bankctl.rollback) begin
      op_new = OP_ROLLBACK;
    end else if (bankctl.commit) begin
      op_new = OP_COMMIT;
    end else if (bankctl.swap) begin
      op_new = OP_SWAP;
    end else if (bankctl.copy) begin
      op_new = OP_COPY;
    end else if (bankctl.confirm) begin
      op_new = OP_CONFIRM;
    end else if (bankctl.baseline) begin
      op_new = OP_BASELINE;
    end else begin
      op_new = OP_NONE;
    end
  end

  // A bank-changing operation waits for the write-back to close, and anything
  // arriving meanwhile is dropped. The structure change goes first and holds
  // an operation of its cycle for one edge, so that none is lost.
  always_comb begin
    op_exec = OP_NONE;
    held_d  = held_q;
    if (structure) begin
      if (!busy) begin
        held_d = op_new;
      end
    end else if (busy) begin
      if (!bankwr.open) begin
        op_exec = held_q;
        held_d  = OP_NONE;
      end
    end else if (op_new == OP_CONFIRM || op_new == OP_BASELINE || !bankwr.open) begin
      op_exec = op_new;
    end else begin
      held_d = op_new;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank roles and NMSE
  // ---------------------------------------------------------------------------
  logic                 active_d;
  logic                 last_good_d;
  logic [NmseWidth-1:0] nmse_d;
  logic                 nmse_known_d;
  logic [NmseWidth-1:0] op_nmse;

  // only a confirm or baseline held over a structure change uses the kept value
  assign op_nmse = busy ? held_nmse_q : bankctl.nmse;

  always_comb begin
    active_d     = active_q;
    last_good_d  = last_good_q;
    nmse_d       = nmse_q;
    nmse_known_d = nmse_known_q;
    if (structure) begin
      active_d     = shadow;
      last_good_d  = shadow;
      nmse_d       = NmseUnknown;
      nmse_known_d = 1'b0;
    end else begin
      unique case (op_exec)
        OP_SWAP: begin
          active_d     = shadow;
          last_good_d  = shadow;
          nmse_d       = NmseUnknown;
          nmse_known_d = 1'b0;
        end
        OP_COMMIT: begin
          active_d = shadow;
        end
        OP_ROLLBACK: begin
          active_d = last_good_q;
        end
        OP_CONFIRM: begin
          last_good_d  = active_q;
          nmse_d       = op_nmse;
          nmse_known_d = 1'b1;
        end
        OP_BASELINE: begin
          nmse_d       = op_nmse;
          nmse_known_d = 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Learning write-back
  // ---------------------------------------------------------------------------
  logic wb_accept;
  logic wb_refused;
  logic wb_close_ok;

  assign wb_accept = bankwr.valid & bankwr.open & ~protect & ~structure &
      (bankwr.slot < SlotWidth'(Slots));
  assign wb_refused = bankwr.valid & ~wb_accept;
  assign wb_close_ok = bankwr.close & bankwr.open & ~bankwr.abort & ~protect & wb_clean_q &
      ~wb_refused & ~structure;

  // ---------------------------------------------------------------------------
  // Window request
  // ---------------------------------------------------------------------------
  logic                       win_pend_q;
  logic                       win_write_q;
  logic    [WinAddrWidth-1:0] win_addr_q;
  logic    [            31:0] win_wdata_q;

  logic                       win_go;
  logic                       win_is_slot;
  logic    [   SlotWidth-1:0] win_slot;
  logic                       win_bank;
  logic                       win_part_im;
  logic                       apb_blocked;

  logic                       apb_write;
  logic                       apb_copy;
  flags_t                     apb_refuse;
  logic    [            31:0] win_rdata_d;
  logic                       win_err_d;
  logic                       flags_clear;
  coef_t                      read_coef;
  status_t                    status;

  // Hold the request while a bank operation executes, so an APB write never
  // shares an edge with a change of the active bank.
  assign win_go = win_pend_q & ~structure & (op_exec == OP_NONE);

  assign win_slot = win_addr_q[SlotAddrLsb+:SlotWidth];
  assign win_bank = win_addr_q[BankAddrBit];
  assign win_part_im = win_addr_q[PartAddrBit];
  assign win_is_slot = (win_addr_q[WinAddrWidth-1:BankAddrBit+1] == '0) &
      ~win_addr_q[BankAddrBit-1] & (win_slot < SlotWidth'(Slots));
  assign apb_blocked = ctl.running | bankwr.open | busy;

  assign read_coef = (win_slot < SlotWidth'(Slots)) ? bank_q[win_bank][win_slot] : '0;

  always_comb begin
    status                = '0;
    status.nmse           = nmse_q;
    status.learned_shadow = learned_q[shadow];
    status.nmse_known     = nmse_known_q;
    status.busy           = busy;
    status.learned_active = learned_q[active_q];
    status.verified       = (active_q == last_good_q);
    status.last_good      = last_good_q;
    status.active         = active_q;
  end

  always_comb begin
    apb_write   = 1'b0;
    apb_copy    = 1'b0;
    apb_refuse  = '0;
    win_rdata_d = '0;
    win_err_d   = 1'b0;
    flags_clear = 1'b0;
    if (win_go) begin
      if (win_is_slot) begin
        if (!win_write_q) begin
          win_rdata_d = win_part_im ? 32'(read_coef.im) : 32'(read_coef.re);
        end else if (apb_blocked) begin
          apb_refuse.running = 1'b1;
        end else if (win_bank == active_q) begin
          apb_refuse.active = 1'b1;
        end else if (protect) begin
          apb_refuse.protect = 1'b1;
        end else begin
          apb_write = 1'b1;
        end
      end else if (win_addr_q == BankControlAddr) begin
        if (win_write_q && win_wdata_q[0]) begin
          if (apb_blocked) begin
            apb_refuse.running = 1'b1;
          end else if (protect) begin
            apb_refuse.protect = 1'b1;
          end else begin
            apb_copy = 1'b1;
          end
        end
      end else if (win_addr_q == BankStatusAddr) begin
        if (win_write_q) begin
          win_err_d = 1'b1;
        end else begin
          win_rdata_d = 32'(status);
        end
      end else if (win_addr_q == BankFlagsAddr) begin
        if (win_write_q) begin
          flags_clear = 1'b1;
        end else begin
          win_rdata_d = 32'(flags_q);
        end
      end else begin
        win_err_d = 1'b1;
      end
      if (apb_refuse != '0) begin
        win_err_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_pend_q  <= 1'b0;
      win_write_q <= 1'b0;
      win_addr_q  <= '0;
      win_wdata_q <= '0;
      win.ack     <= 1'b0;
      win.rdata   <= '0;
      win.err     <= 1'b0;
    end else begin
      if (win_go) begin
        win_pend_q <= 1'b0;
      end
      if (win.req) begin
        win_pend_q  <= 1'b1;
        win_write_q <= win.write;
        win_addr_q  <= win.addr;
        win_wdata_q <= win.wdata;
      end
      win.ack   <= win_go;
      win.rdata <= win_rdata_d;
      win.err   <= win_err_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank writes
  // ---------------------------------------------------------------------------
  logic             copy_sup;
  logic             copy_refused;
  logic             load_copy;
  logic [Banks-1:0] bank_write;

  assign copy_sup     = (op_exec == OP_COPY) & ~protect;
  assign copy_refused = (op_exec == OP_COPY) & protect;
  assign load_copy    = copy_sup | apb_copy;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      bank_write[b] = ((shadow == 1'(b)) & (structure | load_copy | wb_accept)) |
          (apb_write & (win_bank == 1'(b)));
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    // the source of a copy into bank b is always the other bank
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bank_q[b] <= IdentitySet;
      end else if (structure && shadow == 1'(b)) begin
        bank_q[b] <= IdentitySet;
      end else if (load_copy && shadow == 1'(b)) begin
        bank_q[b] <= bank_q[Banks-1-b];
      end else if (wb_accept && shadow == 1'(b)) begin
        bank_q[b][bankwr.slot] <= bankwr.value;
      end else if (apb_write && win_bank == 1'(b)) begin
        if (win_part_im) begin
          bank_q[b][win_slot].im <= win_wdata_q[CoefWidth-1:0];
        end else begin
          bank_q[b][win_slot].re <= win_wdata_q[CoefWidth-1:0];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank state, flags and events
  // ---------------------------------------------------------------------------
  logic   [    Banks-1:0] learned_d;
  flags_t                 flags_set;
  logic   [WinEvents-1:0] events_d;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      learned_d[b] = learned_q[b] & ~bank_write[b];
      if (wb_close_ok && shadow == 1'(b)) begin
        learned_d[b] = 1'b1;
      end
    end
  end

  always_comb begin
    flags_set           = apb_refuse;
    flags_set.protect   = apb_refuse.protect | copy_refused;
    flags_set.writeback = wb_refused;
  end

  always_comb begin
    events_d               = '0;
    events_d[EvRefused]    = (apb_refuse != '0) | copy_refused | wb_refused;
    events_d[EvChanged]    = (active_d != active_q);
    events_d[EvRolledBack] = (op_exec == OP_ROLLBACK) & (active_d != active_q);
    events_d[EvConfirmed]  = (op_exec == OP_CONFIRM);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q       <= 1'b0;
      last_good_q    <= 1'b0;
      nmse_q         <= NmseUnknown;
      nmse_known_q   <= 1'b0;
      learned_q      <= '0;
      held_q         <= OP_NONE;
      held_nmse_q    <= NmseUnknown;
      flags_q        <= '0;
      wb_clean_q     <= 1'b1;
      bankwr.refused <= 1'b0;
      win.events     <= '0;
    end else begin
      active_q     <= active_d;
      last_good_q  <= last_good_d;
      nmse_q       <= nmse_d;
      nmse_known_q <= nmse_known_d;
      learned_q    <= learned_d;
      held_q       <= held_d;
      if (!busy) begin
        held_nmse_q <= bankctl.nmse;
      end
      if (flags_clear) begin
        flags_q <= (flags_q & ~flags_t'(win_wdata_q[$bits(flags_t)-1:0])) | flags_set;
      end else begin
        flags_q <= flags_q | flags_set;
      end
      if (bankwr.close || bankwr.abort || !bankwr.open) begin
        wb_clean_q <= 1'b1;
      end else if (wb_refused) begin
        wb_clean_q <= 1'b0;
      end
      bankwr.refused <= wb_refused;
      win.events     <= events_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign coef.coef              = active_q ? bank_q[1] : bank_q[0];
  assign coef.tag               = active_q;
  assign coef.learned           = learned_q[active_q];
  assign bankctl.busy           = busy;
  assign bankctl.active         = active_q;
  assign bankctl.last_good      = last_good_q;
  assign bankctl.last_good_nmse = nmse_q;
  assign bankctl.verified       = (active_q == last_good_q);
  assign bankctl.learned_active = learned_q[active_q];

  logic unused;
  assign unused = ^{win.wstrb, win_wdata_q[31:CoefWidth]};

endmodule
