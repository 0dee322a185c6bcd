// =============================================================================
// tdpd_regs.sv : APB4 register file
// =============================================================================

module tdpd_regs
  import tdpd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [ApbAddrWidth-1:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,
    output logic irq,
    tdpd_cfg_if.regs cfg,
    tdpd_ctl_if.regs ctl,
    tdpd_win_if.host win_act,
    tdpd_win_if.host win_cfr,
    tdpd_win_if.host win_coef,
    tdpd_win_if.host win_pachar,
    tdpd_win_if.host win_learn,
    tdpd_win_if.host win_align,
    tdpd_win_if.host win_sup,
    tdpd_win_if.host win_stat,
    tdpd_win_if.host win_cap,
    tdpd_win_if.host win_cap_u,
    tdpd_win_if.host win_cap_y,
    tdpd_win_if.host win_cap_obs,
    tdpd_win_if.host win_env
);

  // The envelope window defines no events, so the interrupt registers cover
  // windows 0 to 12 only and IRQ_ENABLE3 keeps its single byte.
  localparam int unsigned Windows = 14;
  localparam int unsigned IrqWindows = 13;
  localparam int unsigned WindowCodes = 1 << $bits(win_e);
  localparam int unsigned IrqWords = 4;
  localparam int unsigned IrqBits = IrqWindows * WinEvents;
  localparam int unsigned IrqWordSel = $clog2(IrqWords);

  // ---------------------------------------------------------------------------
  // Global register map
  // ---------------------------------------------------------------------------
  localparam logic [31:0] IdValue = 32'h5444_5044;
  localparam logic [31:0] VersionValue = 32'h0001_0002;

  localparam logic [WinAddrWidth-1:0] RegId = 16'h0000;
  localparam logic [WinAddrWidth-1:0] RegVersion = 16'h0004;
  localparam logic [WinAddrWidth-1:0] RegLatency = 16'h0008;
  localparam logic [WinAddrWidth-1:0] RegCommand = 16'h000C;
  localparam logic [WinAddrWidth-1:0] RegStatus = 16'h0010;
  localparam logic [WinAddrWidth-1:0] RegIrqStatus = 16'h0020;
  localparam logic [WinAddrWidth-1:0] RegIrqEnable = 16'h0030;
  localparam logic [WinAddrWidth-1:0] RegIrqPending = 16'h0040;
  localparam logic [WinAddrWidth-1:0] IrqBlockMask = 16'hFFF0;

  // bank state lives in the coefficient window
  localparam int unsigned BankStatusBits = 6;

  localparam int unsigned EvApplyDone = 0;
  localparam int unsigned EvAccessError = 1;

  typedef struct packed {
    logic [25:0] reserved;
    logic        apply;
    logic        clear_trip;
    logic        swap;
    logic        cold_start;
    logic        stop;
    logic        start;
  } command_t;

  typedef struct packed {
    logic [17:0]               reserved_high;
    logic [BankStatusBits-1:0] bank;
    logic [3:0]                reserved_low;
    logic                      running;
    logic                      safe;
    logic                      draining;
    logic                      apply_pending;
  } status_t;

  // ---------------------------------------------------------------------------
  // Window ports as vectors, index = window number
  // ---------------------------------------------------------------------------
  logic [     Windows-1:0] req_q;
  logic                    req_write_q;
  logic [WinAddrWidth-1:0] req_addr_q;
  logic [            31:0] req_wdata_q;
  logic [             3:0] req_wstrb_q;

  logic [ WindowCodes-1:0] win_ack;
  logic [ WindowCodes-1:0] win_err;
  logic [            31:0] win_rdata   [WindowCodes];
  logic [   WinEvents-1:0] win_events  [ IrqWindows];

  // Codes without a unit answer at once with an error, so a stray target can
  // never hang the bus. Decode never sends a transfer to them.
  for (genvar code = Windows; code < WindowCodes; code++) begin : g_no_window
    assign win_ack[code]   = 1'b1;
    assign win_err[code]   = 1'b1;
    assign win_rdata[code] = '0;
  end

  assign win_ack[WIN_REGS]       = 1'b0;
  assign win_err[WIN_REGS]       = 1'b0;
  assign win_rdata[WIN_REGS]     = '0;
  assign win_events[WIN_REGS]    = '0;

  assign win_act.req             = req_q[WIN_ACT];
  assign win_act.write           = req_write_q;
  assign win_act.addr            = req_addr_q;
  assign win_act.wdata           = req_wdata_q;
  assign win_act.wstrb           = req_wstrb_q;
  assign win_ack[WIN_ACT]        = win_act.ack;
  assign win_err[WIN_ACT]        = win_act.err;
  assign win_rdata[WIN_ACT]      = win_act.rdata;
  assign win_events[WIN_ACT]     = win_act.events;

  assign win_cfr.req             = req_q[WIN_CFR];
  assign win_cfr.write           = req_write_q;
  assign win_cfr.addr            = req_addr_q;
  assign win_cfr.wdata           = req_wdata_q;
  assign win_cfr.wstrb           = req_wstrb_q;
  assign win_ack[WIN_CFR]        = win_cfr.ack;
  assign win_err[WIN_CFR]        = win_cfr.err;
  assign win_rdata[WIN_CFR]      = win_cfr.rdata;
  assign win_events[WIN_CFR]     = win_cfr.events;

  assign win_coef.req            = req_q[WIN_COEF];
  assign win_coef.write          = req_write_q;
  assign win_coef.addr           = req_addr_q;
  assign win_coef.wdata          = req_wdata_q;
  assign win_coef.wstrb          = req_wstrb_q;
  assign win_ack[WIN_COEF]       = win_coef.ack;
  assign win_err[WIN_COEF]       = win_coef.err;
  assign win_rdata[WIN_COEF]     = win_coef.rdata;
  assign win_events[WIN_COEF]    = win_coef.events;

  assign win_pachar.req          = req_q[WIN_PACHAR];
  assign win_pachar.write        = req_write_q;
  assign win_pachar.addr         = req_addr_q;
  assign win_pachar.wdata        = req_wdata_q;
  assign win_pachar.wstrb        = req_wstrb_q;
  assign win_ack[WIN_PACHAR]     = win_pachar.ack;
  assign win_err[WIN_PACHAR]     = win_pachar.err;
  assign win_rdata[WIN_PACHAR]   = win_pachar.rdata;
  assign win_events[WIN_PACHAR]  = win_pachar.events;

  assign win_learn.req           = req_q[WIN_LEARN];
  assign win_learn.write         = req_write_q;
  assign win_learn.addr          = req_addr_q;
  assign win_learn.wdata         = req_wdata_q;
  assign win_learn.wstrb         = req_wstrb_q;
  assign win_ack[WIN_LEARN]      = win_learn.ack;
  assign win_err[WIN_LEARN]      = win_learn.err;
  assign win_rdata[WIN_LEARN]    = win_learn.rdata;
  assign win_events[WIN_LEARN]   = win_learn.events;

  assign win_align.req           = req_q[WIN_ALIGN];
  assign win_align.write         = req_write_q;
  assign win_align.addr          = req_addr_q;
  assign win_align.wdata         = req_wdata_q;
  assign win_align.wstrb         = req_wstrb_q;
  assign win_ack[WIN_ALIGN]      = win_align.ack;
  assign win_err[WIN_ALIGN]      = win_align.err;
  assign win_rdata[WIN_ALIGN]    = win_align.rdata;
  assign win_events[WIN_ALIGN]   = win_align.events;

  assign win_sup.req             = req_q[WIN_SUP];
  assign win_sup.write           = req_write_q;
  assign win_sup.addr            = req_addr_q;
  assign win_sup.wdata           = req_wdata_q;
  assign win_sup.wstrb           = req_wstrb_q;
  assign win_ack[WIN_SUP]        = win_sup.ack;
  assign win_err[WIN_SUP]        = win_sup.err;
  assign win_rdata[WIN_SUP]      = win_sup.rdata;
  assign win_events[WIN_SUP]     = win_sup.events;

  assign win_stat.req            = req_q[WIN_STAT];
  assign win_stat.write          = req_write_q;
  assign win_stat.addr           = req_addr_q;
  assign win_stat.wdata          = req_wdata_q;
  assign win_stat.wstrb          = req_wstrb_q;
  assign win_ack[WIN_STAT]       = win_stat.ack;
  assign win_err[WIN_STAT]       = win_stat.err;
  assign win_rdata[WIN_STAT]     = win_stat.rdata;
  assign win_events[WIN_STAT]    = win_stat.events;

  assign win_cap_u.req           = req_q[WIN_CAP_U];
  assign win_cap_u.write         = req_write_q;
  assign win_cap_u.addr          = req_addr_q;
  assign win_cap_u.wdata         = req_wdata_q;
  assign win_cap_u.wstrb         = req_wstrb_q;
  assign win_ack[WIN_CAP_U]      = win_cap_u.ack;
  assign win_err[WIN_CAP_U]      = win_cap_u.err;
  assign win_rdata[WIN_CAP_U]    = win_cap_u.rdata;
  assign win_events[WIN_CAP_U]   = win_cap_u.events;

  assign win_cap_y.req           = req_q[WIN_CAP_Y];
  assign win_cap_y.write         = req_write_q;
  assign win_cap_y.addr          = req_addr_q;
  assign win_cap_y.wdata         = req_wdata_q;
  assign win_cap_y.wstrb         = req_wstrb_q;
  assign win_ack[WIN_CAP_Y]      = win_cap_y.ack;
  assign win_err[WIN_CAP_Y]      = win_cap_y.err;
  assign win_rdata[WIN_CAP_Y]    = win_cap_y.rdata;
  assign win_events[WIN_CAP_Y]   = win_cap_y.events;

  assign win_cap_obs.req         = req_q[WIN_CAP_OBS];
  assign win_cap_obs.write       = req_write_q;
  assign win_cap_obs.addr        = req_addr_q;
  assign win_cap_obs.wdata       = req_wdata_q;
  assign win_cap_obs.wstrb       = req_wstrb_q;
  assign win_ack[WIN_CAP_OBS]    = win_cap_obs.ack;
  assign win_err[WIN_CAP_OBS]    = win_cap_obs.err;
  assign win_rdata[WIN_CAP_OBS]  = win_cap_obs.rdata;
  assign win_events[WIN_CAP_OBS] = win_cap_obs.events;

  assign win_cap.req             = req_q[WIN_CAP];
  assign win_cap.write           = req_write_q;
  assign win_cap.addr            = req_addr_q;
  assign win_cap.wdata           = req_wdata_q;
  assign win_cap.wstrb           = req_wstrb_q;
  assign win_ack[WIN_CAP]        = win_cap.ack;
  assign win_err[WIN_CAP]        = win_cap.err;
  assign win_rdata[WIN_CAP]      = win_cap.rdata;
  assign win_events[WIN_CAP]     = win_cap.events;

  assign win_env.req             = req_q[WIN_ENV];
  assign win_env.write           = req_write_q;
  assign win_env.addr            = req_addr_q;
  assign win_env.wdata           = req_wdata_q;
  assign win_env.wstrb           = req_wstrb_q;
  assign win_ack[WIN_ENV]        = win_env.ack;
  assign win_err[WIN_ENV]        = win_env.err;
  assign win_rdata[WIN_ENV]      = win_env.rdata;

  // ---------------------------------------------------------------------------
  // Transfer decode
  // ---------------------------------------------------------------------------
  // up_q keeps the slave deaf in the first cycle after reset, so a transfer
  // set up in that cycle is decoded in its first access cycle instead.
  logic                    up_q;
  logic                    wait_q;
  win_e                    target_q;
  logic                    status_read_q;
  logic                    pready_q;
  logic                    pslverr_q;
  logic [            31:0] prdata_q;

  logic                    start;
  win_e                    window;
  logic [WinAddrWidth-1:0] offset;
  logic                    unaligned;
  logic                    global_access;
  logic [            31:0] byte_mask;

  assign start         = up_q & psel & ~pready_q & ~wait_q;
  assign window        = window_of(paddr[ApbAddrWidth-1:WinAddrWidth]);
  assign offset        = paddr[WinAddrWidth-1:0];
  assign unaligned     = (paddr[1:0] != 2'b00);
  assign global_access = start & ~unaligned & (window == WIN_REGS);

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      byte_mask[8*i+:8] = {8{pstrb[i]}};
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration registers and apply
  // ---------------------------------------------------------------------------
  logic            cfg_hit;
  logic            cfg_refuse;
  logic     [31:0] cfg_rdata;
  logic            apply_done;
  command_t        command_q;

  tdpd_regs_cfg u_cfg (
      .clk             (clk),
      .rst_n           (rst_n),
      .offset          (offset),
      .write           (global_access & pwrite),
      .wdata           (pwdata),
      .wstrb           (pstrb),
      .hit             (cfg_hit),
      .refuse          (cfg_refuse),
      .rdata           (cfg_rdata),
      .apply_cmd       (command_q.apply),
      .safe            (ctl.safe),
      .drained         (cfg.drained),
      .active          (cfg.cfg),
      .apply           (cfg.apply),
      .structure_change(cfg.structure_change),
      .drain_req       (cfg.drain_req),
      .apply_pending   (ctl.apply_pending),
      .apply_done      (apply_done),
      .env_shadow_bank (cfg.env_shadow_bank)
  );

  // ---------------------------------------------------------------------------
  // Interrupt status
  // ---------------------------------------------------------------------------
  logic [    IrqBits-1:0] irq_status_q;
  logic [    IrqBits-1:0] irq_enable_q;
  logic [IrqWords*32-1:0] irq_status_wide;
  logic [IrqWords*32-1:0] irq_enable_wide;
  logic [    IrqBits-1:0] irq_word_mask;
  logic [    IrqBits-1:0] irq_events;
  logic [  WinEvents-1:0] own_events;
  logic [ IrqWindows-1:0] irq_window_pending;
  logic [ IrqWordSel-1:0] irq_word;
  logic                   irq_q;

  assign irq_status_wide = (IrqWords * 32)'(irq_status_q);
  assign irq_enable_wide = (IrqWords * 32)'(irq_enable_q);
  assign irq_word        = offset[2+:IrqWordSel];
  assign irq_word_mask   = IrqBits'((IrqWords * 32)'(pwdata & byte_mask) << (32 * irq_word));

  always_comb begin
    for (int w = 0; w < IrqWindows; w++) begin
      irq_events[w*WinEvents+:WinEvents] = (w == int'(WIN_REGS)) ? own_events : win_events[w];
      irq_window_pending[w] = |(irq_status_q[w*WinEvents+:WinEvents] &
                                irq_enable_q[w*WinEvents+:WinEvents]);
    end
  end

  // ---------------------------------------------------------------------------
  // Global read, write and forwarding decode
  // ---------------------------------------------------------------------------
  logic           local_err;
  logic    [31:0] local_rdata;
  logic           local_forward;
  logic           status_forward;
  logic           command_write;
  logic           irq_status_write;
  logic           irq_enable_write;
  status_t        status_local;

  always_comb begin
    status_local               = '0;
    status_local.apply_pending = ctl.apply_pending;
    status_local.draining      = cfg.drain_req;
    status_local.safe          = ctl.safe;
    status_local.running       = ctl.running;
  end

  always_comb begin
    local_err        = 1'b0;
    local_rdata      = '0;
    local_forward    = 1'b0;
    command_write    = 1'b0;
    irq_status_write = 1'b0;
    irq_enable_write = 1'b0;
    if (offset == RegId || offset == RegVersion || offset == RegLatency ||
        offset == RegIrqPending) begin
      if (pwrite) begin
        local_err = 1'b1;
      end else if (offset == RegId) begin
        local_rdata = IdValue;
      end else if (offset == RegVersion) begin
        local_rdata = VersionValue;
      end else if (offset == RegLatency) begin
        local_rdata = 32'(LatTotal);
      end else begin
        local_rdata = {irq_q, (31 - IrqWindows)'(0), irq_window_pending};
      end
    end else if (offset == RegCommand) begin
      command_write = pwrite;
    end else if (offset == RegStatus) begin
      if (pwrite) begin
        local_err = 1'b1;
      end else begin
        local_forward = 1'b1;
      end
    end else if ((offset & IrqBlockMask) == RegIrqStatus) begin
      if (pwrite) begin
        irq_status_write = 1'b1;
      end else begin
        local_rdata = irq_status_wide[32*irq_word+:32];
      end
    end else if ((offset & IrqBlockMask) == RegIrqEnable) begin
      if (pwrite) begin
        irq_enable_write = 1'b1;
      end else begin
        local_rdata = irq_enable_wide[32*irq_word+:32];
      end
    end else if (cfg_hit) begin
      local_err   = cfg_refuse;
      local_rdata = pwrite ? '0 : cfg_rdata;
    end else begin
      local_err = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Transfer state
  // ---------------------------------------------------------------------------
  logic    done_local;
  logic    done_error;
  logic    done_window;
  logic    error_event;
  status_t status_merged;

  assign status_forward = global_access & local_forward;
  assign done_local = global_access & ~local_forward;
  assign done_error = start & (unaligned | (window == WIN_NONE));
  assign done_window = wait_q & win_ack[target_q];
  assign error_event = done_error | (done_local & local_err) | (done_window & win_err[target_q]);

  always_comb begin
    status_merged      = status_local;
    status_merged.bank = win_rdata[WIN_COEF][BankStatusBits-1:0];
  end

  always_comb begin
    own_events                = '0;
    own_events[EvApplyDone]   = apply_done;
    own_events[EvAccessError] = error_event;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up_q          <= 1'b0;
      wait_q        <= 1'b0;
      target_q      <= WIN_NONE;
      status_read_q <= 1'b0;
      pready_q      <= 1'b0;
      pslverr_q     <= 1'b0;
      prdata_q      <= '0;
      req_q         <= '0;
      req_write_q   <= 1'b0;
      req_addr_q    <= '0;
      req_wdata_q   <= '0;
      req_wstrb_q   <= '0;
      command_q     <= '0;
    end else begin
      up_q      <= 1'b1;
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
      req_q     <= '0;
      command_q <= '0;

      if (done_error) begin
        pready_q  <= 1'b1;
        pslverr_q <= 1'b1;
      end else if (done_local) begin
        pready_q  <= 1'b1;
        pslverr_q <= local_err;
        prdata_q  <= local_err ? '0 : local_rdata;
        if (command_write && pstrb[0]) begin
          command_q <= command_t'(32'(pwdata[5:0]));
        end
      end else if (start) begin
        // forward to a unit window, or read the bank state for STATUS
        wait_q        <= 1'b1;
        status_read_q <= status_forward;
        req_write_q   <= status_forward ? 1'b0 : pwrite;
        req_addr_q    <= status_forward ? BankStatusAddr : offset;
        req_wdata_q   <= pwdata;
        req_wstrb_q   <= pstrb;
        if (status_forward) begin
          target_q        <= WIN_COEF;
          req_q[WIN_COEF] <= 1'b1;
        end else begin
          target_q      <= window;
          req_q[window] <= 1'b1;
        end
      end else if (done_window) begin
        wait_q    <= 1'b0;
        pready_q  <= 1'b1;
        pslverr_q <= win_err[target_q];
        if (win_err[target_q]) begin
          prdata_q <= '0;
        end else if (status_read_q) begin
          prdata_q <= 32'(status_merged);
        end else begin
          prdata_q <= win_rdata[target_q];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      // an event in the clearing cycle keeps its bit
      if (done_local && irq_status_write) begin
        irq_status_q <= (irq_status_q & ~irq_word_mask) | irq_events;
      end else begin
        irq_status_q <= irq_status_q | irq_events;
      end
      if (done_local && irq_enable_write) begin
        irq_enable_q <= (irq_enable_q & ~IrqBits'((IrqWords * 32)'(byte_mask) << (32 * irq_word))) |
            irq_word_mask;
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign prdata             = prdata_q;
  assign pready             = pready_q && rst_n;
  assign pslverr            = pslverr_q;
  assign irq                = irq_q;

  assign ctl.cmd_start      = command_q.start;
  assign ctl.cmd_stop       = command_q.stop;
  assign ctl.cmd_cold_start = command_q.cold_start;
  assign ctl.cmd_swap       = command_q.swap;
  assign ctl.cmd_clear_trip = command_q.clear_trip;

  logic unused;
  assign unused = ^{pprot, penable, command_q.reserved, status_local.reserved_high,
                    status_local.reserved_low, win_rdata[WIN_COEF][31:BankStatusBits],
                    win_env.events};

endmodule
