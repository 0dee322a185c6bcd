// =============================================================================
// tdpd_env_chk.sv : envelope stream, table protection and settings checks
// =============================================================================

module tdpd_env_chk
  import tdpd_pkg::*;
  import tdpd_env_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            apply,
    input env_cfg_t                                        env,
    input logic                                            shadow_bank,
    input logic                                            tvalid,
    input logic        [EnvBeatWidth-1:0]                  tdata,
    input logic                                            clamped,
    input logic                                            win_req,
    input logic                                            win_write,
    input logic        [WinAddrWidth-1:0]                  win_addr,
    input logic                                            win_ack,
    input logic                                            win_err,
    input logic        [            31:0]                  win_rdata,
    input logic        [   WinEvents-1:0]                  win_events,
    input shape_bank_t [       Banks-1:0]                  tables,
    input logic                                            shape_bank,
    input logic        [ EnvFirCoefs-1:0][EnvFirWidth-1:0] fir,
    input logic        [  StartWidth-1:0]                  start,
    input logic        [   DelayTaps-1:0][WeightWidth-1:0] weights,
    input logic                                            enable,
    input code_t                                           const_code,
    input code_t                                           floor_code,
    input code_t                                           ceiling_code
);

  // Edges after the apply pulse at which each stage's settings change, from
  // the stage table of the specification.
  localparam int unsigned ShapeAge = 6;
  localparam int unsigned FilterAge = 5;
  localparam int unsigned DelayAge = 14;
  localparam int unsigned WeightAge = 15;
  localparam int unsigned ClampAge = 18;
  localparam int unsigned RunWidth = 5;
  localparam int unsigned HeldAfter = EnvSettleEdges - 1;
  localparam int unsigned FillWidth = $clog2(EnvFillCycles + 1);

  localparam int unsigned TransmitCycles = LatClip + LatAct + LatOutput;

  default clocking cb @(posedge clk);
  endclocking

  // An attempt at the last reset edge is not disabled, and $past at the next
  // edge reads the state before reset, so checks across an edge take rst_n.
  default disable iff (!rst_n);

  // the path and its look-ahead make up the transmit latency from the clip input
  if (EnvPathCycles + EnvLookahead != TransmitCycles) begin : g_path_budget
    $error("envelope path of %0d cycles does not end with the transmit path", EnvPathCycles);
  end

  // ---------------------------------------------------------------------------
  // Edges since reset
  // ---------------------------------------------------------------------------
  logic [ RunWidth-1:0] run_q;
  logic [FillWidth-1:0] fill_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q  <= '0;
      fill_q <= '0;
    end else begin
      if (run_q != '1) run_q <= run_q + 1'b1;
      if (fill_q != FillWidth'(EnvFillCycles)) fill_q <= fill_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stream
  // ---------------------------------------------------------------------------
  // these two hold in reset as well
  a_invalid_in_reset :
  assert property (disable iff (1'b0) !rst_n |=> !tvalid && tdata == '1 && !clamped);

  a_valid_after_reset :
  assert property (disable iff (1'b0) rst_n |=> tvalid);

  a_fill_highest_supply :
  assert property (fill_q != FillWidth'(EnvFillCycles) |=> tdata == '1 && !clamped);

  a_known_outputs :
  assert property (!$isunknown({tvalid, tdata, clamped, win_ack, win_err, win_rdata, win_events}));

  a_delay_in_range :
  assert property (int'(env.delay) >= EnvDelayMin && int'(env.delay) <= EnvDelayMax);

  // ---------------------------------------------------------------------------
  // Apply spacing
  // ---------------------------------------------------------------------------
  logic [RunWidth-1:0] since_apply_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_apply_q <= '1;
    end else if (apply) begin
      since_apply_q <= '0;
    end else if (since_apply_q != '1) begin
      since_apply_q <= since_apply_q + 1'b1;
    end
  end

  a_apply_spacing :
  assert property (apply |-> since_apply_q >= RunWidth'(EnvSettleEdges - 1));

  // ---------------------------------------------------------------------------
  // Table protection
  // ---------------------------------------------------------------------------
  // A bank left by an apply stays protected for the 20 edges after the apply
  // edge. Reset ends the protection along with the rest of the state.
  logic [HeldAfter-1:0] apply_history_q;
  logic [HeldAfter-1:0] left_history_q;
  logic                 bank_before_q;
  logic [    Banks-1:0] protected_bank;
  logic                 addressed_bank;
  logic                 mapped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply_history_q <= '0;
      left_history_q  <= '0;
      bank_before_q   <= 1'b0;
    end else begin
      apply_history_q <= {apply_history_q[HeldAfter-2:0], apply};
      left_history_q  <= {left_history_q[HeldAfter-2:0], bank_before_q};
      bank_before_q   <= env.bank;
    end
  end

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      protected_bank[b] = (env.bank == 1'(b)) || (shadow_bank == 1'(b)) ||
          (apply && bank_before_q == 1'(b));
      for (int i = 0; i < HeldAfter; i++) begin
        if (apply_history_q[i] && left_history_q[i] == 1'(b)) protected_bank[b] = 1'b1;
      end
    end
  end

  assign mapped         = win_addr < WinAddrWidth'(Banks * EnvSegments * 4) && win_addr[1:0] == '0;
  assign addressed_bank = win_addr[$clog2(EnvSegments*4)];

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    a_protected_bank_stable :
    assert property (rst_n && protected_bank[b] |=> $stable(tables[b]));

    a_table_changes_by_write :
    assert property (rst_n && !(win_req && win_write && mapped && addressed_bank == 1'(b)) |=>
                     $stable(
        tables[b]
    ));
  end

  a_refused_write_errs :
  assert property (rst_n && win_req && win_write && mapped && protected_bank[addressed_bank] |=>
                   win_err);

  a_accepted_write_completes :
  assert property (win_req && win_write && mapped && !protected_bank[addressed_bank] |=> !win_err);

  a_unmapped_errs :
  assert property (rst_n && win_req && !mapped |=> win_err);

  // ---------------------------------------------------------------------------
  // Settings travel with the groups
  // ---------------------------------------------------------------------------
  // A setting may change only where the apply pulse reaches its stage, and
  // not in the first cycle after reset, where the compare spans the reset.
  logic shape_load;
  logic filter_load;
  logic delay_load;
  logic weight_load;
  logic clamp_load;
  logic running;

  assign shape_load  = apply_history_q[ShapeAge-1];
  assign filter_load = apply_history_q[FilterAge-1];
  assign delay_load  = apply_history_q[DelayAge-1];
  assign weight_load = apply_history_q[WeightAge-1];
  assign clamp_load  = apply_history_q[ClampAge-1];
  assign running     = run_q != '0;

  a_shape_bank_at_apply :
  assert property (running && $changed(shape_bank) |-> shape_load);

  a_shape_bank_value :
  assert property (shape_load |-> shape_bank == $past(env.bank));

  a_filter_at_apply :
  assert property (running && $changed(fir) |-> filter_load);

  a_filter_value :
  assert property (filter_load |-> fir == $past(env.fir));

  a_delay_at_apply :
  assert property (running && $changed(start) |-> delay_load);

  // the start of the selected window is floor(-d / 64) + 48
  a_delay_value :
  assert property (delay_load |-> int'(start) == ((-int'($past(
      env.delay
  ))) >>> 6) + int'(LagSamples));

  a_weights_at_apply :
  assert property (running && $changed(weights) |-> weight_load);

  a_clamp_at_apply :
  assert property (running && $changed(
      {enable, const_code, floor_code, ceiling_code}
  ) |-> clamp_load);

  a_clamp_value :
  assert property (clamp_load |-> {enable, const_code, floor_code, ceiling_code} == $past(
      {env.enable, env.const_code, env.floor_code, env.ceiling_code}
  ));

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  a_ack_follows_request :
  assert property (rst_n && win_req |=> win_ack);

  a_ack_only_after_request :
  assert property (win_ack |-> $past(win_req));

  a_error_with_ack :
  assert property (win_err |-> win_ack);

  a_rdata_only_with_ack :
  assert property (!win_ack |-> win_rdata == '0);

  a_no_events :
  assert property (win_events == '0);

endmodule

bind tdpd_env tdpd_env_chk u_env_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .apply       (cfg.apply),
    .env         (cfg.cfg.env),
    .shadow_bank (cfg.env_shadow_bank),
    .tvalid      (m_axis_env_tvalid),
    .tdata       (m_axis_env_tdata),
    .clamped     (clamped),
    .win_req     (win.req),
    .win_write   (win.write),
    .win_addr    (win.addr),
    .win_ack     (win.ack),
    .win_err     (win.err),
    .win_rdata   (win.rdata),
    .win_events  (win.events),
    .tables      (tables),
    .shape_bank  (shape_bank_q),
    .fir         (fir_q),
    .start       (start_q),
    .weights     (weights_q),
    .enable      (enable_q),
    .const_code  (const_code_q),
    .floor_code  (floor_code_q),
    .ceiling_code(ceiling_code_q)
);
