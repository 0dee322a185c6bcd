// =============================================================================
// tdpd_regs_chk.sv : APB4 protocol and window handshake checks
// =============================================================================

module tdpd_regs_chk
  import tdpd_pkg::*;
#(
    parameter int unsigned Windows = 13
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [ApbAddrWidth-1:0] paddr,
    input logic [            31:0] pwdata,
    input logic [             3:0] pstrb,
    input logic                    pready,
    input logic                    pslverr,
    input logic [            31:0] prdata,
    input logic                    irq,
    input logic [     Windows-1:0] win_req,
    input logic [     Windows-1:0] win_ack,
    input logic                    wait_window,
    input win_e                    target,
    input logic                    apply,
    input logic                    drain_req,
    input logic                    drained,
    input logic [  DecimWidth-1:0] obs_decimation
);

  default clocking cb @(posedge clk);
  endclocking

  // An attempt at the last reset edge is not disabled, and $past at the next
  // edge reads the state before reset, so checks across an edge take rst_n.
  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // APB master rules
  // ---------------------------------------------------------------------------
  a_apb_enable_needs_select :
  assert property (penable |-> psel);

  a_apb_setup_then_access :
  assert property (rst_n && psel && !penable |=> psel && penable);

  // pwdata is free in a read, and pstrb is held low through one
  a_apb_access_held :
  assert property (rst_n && psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pstrb
  ) && (!pwrite || $stable(
      pwdata
  )));

  a_apb_access_ends :
  assert property (psel && penable && pready |=> !penable);

  // ---------------------------------------------------------------------------
  // APB slave rules
  // ---------------------------------------------------------------------------
  a_apb_ready_in_access :
  assert property (pready |-> psel && penable);

  a_apb_error_with_ready :
  assert property (rst_n && pslverr |-> pready);

  a_apb_ready_one_cycle :
  assert property (pready |=> !pready);

  a_apb_read_data_idle :
  assert property (rst_n && !pready |-> prdata == '0);

  // ---------------------------------------------------------------------------
  // Window handshake
  // ---------------------------------------------------------------------------
  logic [Windows-1:0] open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      open_q <= (open_q & ~win_ack) | win_req;
    end
  end

  a_window_one_request :
  assert property ($onehot0(win_req));

  a_window_one_outstanding :
  assert property (win_req != '0 |-> open_q == '0);

  a_window_ack_when_open :
  assert property ((win_ack & ~open_q) == '0);

  a_window_ack_once :
  assert property ($onehot0(win_ack));

  // a forwarded transfer waits only on a unit window
  a_window_target_mapped :
  assert property (wait_window |-> target != WIN_REGS && int'(target) < Windows);

  // ---------------------------------------------------------------------------
  // Apply sequence
  // ---------------------------------------------------------------------------
  a_apply_after_drain :
  assert property (apply |-> $past(drain_req && drained));

  a_drain_drops_at_apply :
  assert property (apply |-> !drain_req);

  // the envelope path takes one apply into every stage before the next
  a_apply_spacing :
  assert property (apply |=> !apply [* EnvSettleEdges - 1]);

  // ---------------------------------------------------------------------------
  // Observation decimation
  // ---------------------------------------------------------------------------
  localparam logic [ApbAddrWidth-1:0] DecimationShadow = 20'h0015C;
  localparam logic [ApbAddrWidth-1:0] DecimationActive = 20'h0035C;
  localparam logic [31:0] MaxDecimation = 32'd3;

  logic decimation_done;
  logic decimation_low_byte;

  assign decimation_done = psel && penable && pready &&
      (paddr == DecimationShadow || paddr == DecimationActive);
  assign decimation_low_byte = pwrite && pstrb[0] && paddr == DecimationShadow;

  a_decimation_at_apply :
  assert property ($past(rst_n) && !$stable(obs_decimation) |-> apply);

  a_decimation_read_range :
  assert property (decimation_done && !pwrite && !pslverr |-> prdata <= MaxDecimation);

  a_decimation_refused :
  assert property (decimation_done && decimation_low_byte && pwdata[2:0] > 3'(MaxDecimation)
                   |-> pslverr);

  // ---------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------
  a_reset_outputs_low :
  assert property (@(posedge clk) disable iff (1'b0) $past(!rst_n) |-> !pready && !irq);

endmodule

bind tdpd_regs tdpd_regs_chk #(
    .Windows(Windows)
) u_regs_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .pstrb         (pstrb),
    .pready        (pready),
    .pslverr       (pslverr),
    .prdata        (prdata),
    .irq           (irq),
    .win_req       (req_q),
    .win_ack       (win_ack[Windows-1:0]),
    .wait_window   (wait_q),
    .target        (target_q),
    .apply         (cfg.apply),
    .drain_req     (cfg.drain_req),
    .drained       (cfg.drained),
    .obs_decimation(cfg.cfg.cap.obs_decimation)
);
