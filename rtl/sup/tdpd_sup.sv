// =============================================================================
// tdpd_sup.sv : adaptation supervisor
// =============================================================================

module tdpd_sup
  import tdpd_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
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

  // not built yet: outputs hold their reset values
  assign ctl.safe              = 1'b1;
  assign ctl.running           = 1'b0;
  assign bankctl.copy          = 1'b0;
  assign bankctl.swap          = 1'b0;
  assign bankctl.commit        = 1'b0;
  assign bankctl.rollback      = 1'b0;
  assign bankctl.confirm       = 1'b0;
  assign bankctl.baseline      = 1'b0;
  assign bankctl.nmse          = '0;
  assign gain.ramp_down        = 1'b0;
  assign gain.ramp_up          = 1'b0;
  assign capctl.arm            = 1'b0;
  assign capctl.stop           = 1'b0;
  assign alignctl.start        = 1'b0;
  assign alignctl.pass         = PASS_EVALUATE;
  assign alignctl.cap_length   = '0;
  assign alignctl.stop         = 1'b0;
  assign pachar_ctl.start      = 1'b0;
  assign pachar_ctl.stop       = 1'b0;
  assign pachar_ctl.reset_model = 1'b0;
  assign learn_ctl.start       = 1'b0;
  assign learn_ctl.stop        = 1'b0;
  assign learn_ctl.reset_model = 1'b0;
  assign trip.clear            = 1'b0;

  // window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win.ack <= 1'b0;
    end else begin
      win.ack <= win.req;
    end
  end

  assign win.rdata  = '0;
  assign win.err    = 1'b1;
  assign win.events = '0;

endmodule
