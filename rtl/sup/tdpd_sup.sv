// =============================================================================
// tdpd_sup.sv : adaptation supervisor
// =============================================================================

module tdpd_sup
  import tdpd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    tdpd_cfg_if.unit cfg,
    tdpd_ctl_if.sup ctl,
    tdpd_bankctl_if.sup bankctl,
    tdpd_gain_if.sup gain,
    tdpd_capctl_if.sup capctl,
    tdpd_alignctl_if.sup alignctl,
    tdpd_engctl_if.sup pachar_ctl,
    tdpd_engctl_if.sup learn_ctl,
    tdpd_trip_if.sup trip,
    tdpd_win_if.dev win
);

  // ---------------------------------------------------------------------------
  // Window map and events
  // ---------------------------------------------------------------------------
  localparam logic [WinAddrWidth-1:0] AddrStatus = 16'h0000;

  localparam int unsigned EvStartRefused = 0;

  typedef struct packed {
    logic [30:0] reserved;
    logic        start_refused;
  } status_t;

  // ---------------------------------------------------------------------------
  // Adaptation state
  // ---------------------------------------------------------------------------
  // Adaptation stays stopped, so the safe point holds from the first cycle
  // after reset.
  logic safe_q;
  logic running_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      safe_q    <= 1'b0;
      running_q <= 1'b0;
    end else begin
      safe_q    <= 1'b1;
      running_q <= 1'b0;
    end
  end

  assign ctl.safe    = safe_q;
  assign ctl.running = running_q;

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  logic start_refused;

  assign start_refused = ctl.cmd_start | ctl.cmd_cold_start;

  // firmware swap, held until the bank unit is free
  logic swap_pending_q;
  logic swap_issue;

  assign swap_issue = swap_pending_q & ~bankctl.busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      swap_pending_q <= 1'b0;
    end else if (ctl.cmd_swap) begin
      swap_pending_q <= 1'b1;
    end else if (swap_issue) begin
      swap_pending_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank commands
  // ---------------------------------------------------------------------------
  assign bankctl.copy           = 1'b0;
  assign bankctl.swap           = swap_issue;
  assign bankctl.commit         = 1'b0;
  assign bankctl.rollback       = 1'b0;
  assign bankctl.confirm        = 1'b0;
  assign bankctl.baseline       = 1'b0;
  assign bankctl.nmse           = '0;

  // ---------------------------------------------------------------------------
  // Engines, capture and gain at rest
  // ---------------------------------------------------------------------------
  assign gain.ramp_down         = 1'b0;
  assign gain.ramp_up           = 1'b0;
  assign capctl.arm             = 1'b0;
  assign capctl.stop            = 1'b0;
  assign alignctl.start         = 1'b0;
  assign alignctl.pass          = PASS_EVALUATE;
  assign alignctl.cap_length    = '0;
  assign alignctl.stop          = 1'b0;
  assign pachar_ctl.start       = 1'b0;
  assign pachar_ctl.stop        = 1'b0;
  assign pachar_ctl.reset_model = 1'b0;
  assign learn_ctl.start        = 1'b0;
  assign learn_ctl.stop         = 1'b0;
  assign learn_ctl.reset_model  = 1'b0;
  assign trip.clear             = 1'b0;

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  status_t                 status_q;
  logic                    status_hit;
  logic                    status_clear;
  logic    [WinEvents-1:0] events_d;

  assign status_hit   = (win.addr == AddrStatus);
  assign status_clear = win.req & win.write & status_hit & win.wdata[0];

  always_comb begin
    events_d                 = '0;
    events_d[EvStartRefused] = start_refused;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_q   <= '0;
      win.ack    <= 1'b0;
      win.rdata  <= '0;
      win.err    <= 1'b0;
      win.events <= '0;
    end else begin
      // a refusal in the clearing cycle keeps the bit
      if (start_refused) begin
        status_q.start_refused <= 1'b1;
      end else if (status_clear) begin
        status_q.start_refused <= 1'b0;
      end
      win.ack    <= win.req;
      win.rdata  <= (win.req && !win.write && status_hit) ? 32'(status_q) : '0;
      win.err    <= win.req & ~status_hit;
      win.events <= events_d;
    end
  end

  // inputs that the adaptation sequence will read
  logic unused;
  assign unused = ^{
    cfg.cfg,
    cfg.apply,
    cfg.structure_change,
    ctl.cmd_stop,
    ctl.cmd_clear_trip,
    ctl.apply_pending,
    bankctl.active,
    bankctl.last_good,
    bankctl.last_good_nmse,
    bankctl.verified,
    bankctl.learned_active,
    gain.at_unity,
    gain.at_floor,
    capctl.busy,
    capctl.done,
    capctl.reason,
    capctl.length,
    capctl.overrange_count,
    alignctl.busy,
    alignctl.done,
    alignctl.fail,
    alignctl.reason,
    alignctl.err_energy,
    alignctl.ref_energy,
    alignctl.obs_energy,
    alignctl.block_length,
    pachar_ctl.busy,
    pachar_ctl.done,
    pachar_ctl.saturated,
    pachar_ctl.err_energy,
    pachar_ctl.ref_energy,
    learn_ctl.busy,
    learn_ctl.done,
    learn_ctl.saturated,
    learn_ctl.err_energy,
    learn_ctl.ref_energy,
    trip.trip,
    win.wstrb,
    win.wdata[31:1]
  };

endmodule
