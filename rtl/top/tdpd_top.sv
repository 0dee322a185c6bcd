// =============================================================================
// tdpd_top.sv : Tamarisk-DPD top level
// =============================================================================

module tdpd_top
  import tdpd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // transmit input
    input  logic                 s_axis_tx_tvalid,
    output logic                 s_axis_tx_tready,
    input  logic [BeatWidth-1:0] s_axis_tx_tdata,

    // transmit output
    output logic                 m_axis_tx_tvalid,
    output logic [BeatWidth-1:0] m_axis_tx_tdata,

    // supply codes
    output logic                    m_axis_env_tvalid,
    output logic [EnvBeatWidth-1:0] m_axis_env_tdata,

    // observation input
    input  logic                 s_axis_obs_tvalid,
    output logic                 s_axis_obs_tready,
    input  logic [BeatWidth-1:0] s_axis_obs_tdata,

    // APB4
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [ApbAddrWidth-1:0] paddr,
    input  logic [            31:0] pwdata,
    input  logic [             3:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [            31:0] prdata,
    output logic                    pready,
    output logic                    pslverr,

    output logic irq
);

  // ---------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------
  tdpd_stream_if tx_in ();
  tdpd_stream_if act_in ();
  tdpd_stream_if tx_out ();
  tdpd_stream_if obs_in ();

  tdpd_cfg_if cfg_link ();
  tdpd_ctl_if ctl ();
  tdpd_coef_if coef_link ();
  tdpd_bankctl_if bankctl ();
  tdpd_bankwr_if bankwr ();
  tdpd_gain_if gain ();
  tdpd_capctl_if capctl ();
  tdpd_caprd_if caprd ();
  tdpd_alignctl_if alignctl ();
  tdpd_aligned_if aligned ();
  tdpd_engctl_if pachar_ctl ();
  tdpd_engctl_if learn_ctl ();
  tdpd_hmodel_if hmodel ();
  tdpd_trip_if trip_link ();
  tdpd_stat_ev_if stat_events ();
  tdpd_envsrc_if env_src ();

  tdpd_win_if win_act ();
  tdpd_win_if win_cfr ();
  tdpd_win_if win_coef ();
  tdpd_win_if win_pachar ();
  tdpd_win_if win_learn ();
  tdpd_win_if win_align ();
  tdpd_win_if win_sup ();
  tdpd_win_if win_stat ();
  tdpd_win_if win_cap ();
  tdpd_win_if win_cap_u ();
  tdpd_win_if win_cap_y ();
  tdpd_win_if win_cap_obs ();
  tdpd_win_if win_env ();

  // ---------------------------------------------------------------------------
  // Flat ports
  // ---------------------------------------------------------------------------
  assign tx_in.valid      = s_axis_tx_tvalid;
  assign tx_in.data       = group_t'(s_axis_tx_tdata);
  assign obs_in.valid     = s_axis_obs_tvalid;
  assign obs_in.data      = group_t'(s_axis_obs_tdata);
  assign m_axis_tx_tvalid = tx_out.valid;
  assign m_axis_tx_tdata  = BeatWidth'(tx_out.data);

  // ---------------------------------------------------------------------------
  // Transmit path
  // ---------------------------------------------------------------------------
  tdpd_cfr u_cfr (
      .clk     (clk),
      .rst_n   (rst_n),
      .tx_ready(s_axis_tx_tready),
      .cfg     (cfg_link.cfr),
      .in      (tx_in.snk),
      .out     (act_in.src),
      .win     (win_cfr.dev),
      .env_src (env_src.cfr)
  );

  tdpd_act u_act (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_link.unit),
      .in   (act_in.snk),
      .out  (tx_out.src),
      .coef (coef_link.act),
      .gain (gain.act),
      .win  (win_act.dev)
  );

  tdpd_coef u_coef (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg_link.unit),
      .ctl    (ctl.mon),
      .coef   (coef_link.bank),
      .bankctl(bankctl.bank),
      .bankwr (bankwr.bank),
      .win    (win_coef.dev)
  );

  // ---------------------------------------------------------------------------
  // Envelope-tracking supply
  // ---------------------------------------------------------------------------
  logic env_clamped;

  tdpd_env u_env (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg_link.env),
      .src              (env_src.env),
      .win              (win_env.dev),
      .m_axis_env_tvalid(m_axis_env_tvalid),
      .m_axis_env_tdata (m_axis_env_tdata),
      .clamped          (env_clamped)
  );

  // ---------------------------------------------------------------------------
  // Adaptation loop
  // ---------------------------------------------------------------------------
  tdpd_cap u_cap (
      .clk      (clk),
      .rst_n    (rst_n),
      .obs_ready(s_axis_obs_tready),
      .cfg      (cfg_link.unit),
      .u_tap    (act_in.mon),
      .y_tap    (tx_out.mon),
      .obs      (obs_in.snk),
      .capctl   (capctl.cap),
      .caprd    (caprd.cap),
      .win      (win_cap.dev),
      .win_u    (win_cap_u.dev),
      .win_y    (win_cap_y.dev),
      .win_obs  (win_cap_obs.dev)
  );

  tdpd_align u_align (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg_link.unit),
      .alignctl(alignctl.align),
      .capctl  (capctl.align),
      .caprd   (caprd.reader),
      .aligned (aligned.src),
      .win     (win_align.dev)
  );

  tdpd_pachar u_pachar (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg_link.unit),
      .ctl    (ctl.mon),
      .engctl (pachar_ctl.eng),
      .aligned(aligned.pachar),
      .hmodel (hmodel.pachar),
      .win    (win_pachar.dev)
  );

  tdpd_learn u_learn (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg_link.unit),
      .ctl    (ctl.mon),
      .engctl (learn_ctl.eng),
      .aligned(aligned.learn),
      .hmodel (hmodel.learn),
      .coef   (coef_link.learn),
      .bankwr (bankwr.learn),
      .win    (win_learn.dev)
  );

  tdpd_sup u_sup (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg_link.unit),
      .ctl       (ctl.sup),
      .bankctl   (bankctl.sup),
      .gain      (gain.sup),
      .capctl    (capctl.sup),
      .alignctl  (alignctl.sup),
      .pachar_ctl(pachar_ctl.sup),
      .learn_ctl (learn_ctl.sup),
      .trip      (trip_link.sup),
      .win       (win_sup.dev)
  );

  // ---------------------------------------------------------------------------
  // Statistics and registers
  // ---------------------------------------------------------------------------
  // counted events, taken from the windows' event lines and the bank commands
  assign stat_events.act_saturated = win_act.events[tdpd_stat_pkg::ActEvSaturated];
  assign stat_events.cfr_clipped = win_cfr.events[tdpd_stat_pkg::CfrEvClipped];
  assign stat_events.cfr_dropped =
      win_cfr.events[tdpd_stat_pkg::CfrEvDroppedA] | win_cfr.events[tdpd_stat_pkg::CfrEvDroppedB];
  assign stat_events.eng_saturated = win_sup.events[tdpd_stat_pkg::SupEvSaturated];
  assign stat_events.commit = bankctl.commit;
  assign stat_events.rollback = bankctl.rollback;
  assign stat_events.frozen = win_sup.events[tdpd_stat_pkg::SupEvFrozen];
  assign stat_events.env_clamped = env_clamped;

  tdpd_stat u_stat (
      .clk      (clk),
      .rst_n    (rst_n),
      .tx_ready (s_axis_tx_tready),
      .obs_ready(s_axis_obs_tready),
      .cfg      (cfg_link.unit),
      .tx_tap   (tx_in.mon),
      .act_tap  (act_in.mon),
      .out_tap  (tx_out.mon),
      .obs_tap  (obs_in.mon),
      .events   (stat_events.stat),
      .trip     (trip_link.stat),
      .win      (win_stat.dev)
  );

  tdpd_regs u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .irq        (irq),
      .cfg        (cfg_link.regs),
      .ctl        (ctl.regs),
      .win_act    (win_act.host),
      .win_cfr    (win_cfr.host),
      .win_coef   (win_coef.host),
      .win_pachar (win_pachar.host),
      .win_learn  (win_learn.host),
      .win_align  (win_align.host),
      .win_sup    (win_sup.host),
      .win_stat   (win_stat.host),
      .win_cap    (win_cap.host),
      .win_cap_u  (win_cap_u.host),
      .win_cap_y  (win_cap_y.host),
      .win_cap_obs(win_cap_obs.host),
      .win_env    (win_env.host)
  );

endmodule
