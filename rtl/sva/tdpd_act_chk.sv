// =============================================================================
// tdpd_act_chk.sv : actuator latency, gain, tag and window checks
// =============================================================================

module tdpd_act_chk
  import tdpd_pkg::*;
#(
    parameter int unsigned OutStage  = LatAct + LatOutput,
    parameter int unsigned CoefStage = 9,
    parameter int unsigned GainWidth = 17
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      in_valid,
    input logic                      out_valid,
    input group_t                    out_data,
    input logic                      bank_tag,
    input act_cfg_t                  act_cfg,
    input coef_set_t                 coef_set,
    input logic                      coef_tag,
    input logic                      out_tag,
    input logic      [GainWidth-1:0] gain,
    input logic                      ramp_down,
    input logic                      ramp_up,
    input logic                      at_unity,
    input logic                      at_floor,
    input logic                      win_req,
    input logic                      win_ack,
    input logic                      win_err,
    input logic      [         31:0] win_rdata,
    input logic      [WinEvents-1:0] win_events,
    input logic      [         31:0] sat_count,
    input logic                      sat_clear
);

  localparam logic [GainWidth-1:0] Unity = GainWidth'(1) << (GainWidth - 1);
  localparam int unsigned CountWidth = $clog2(OutStage + 1);

  default clocking cb @(posedge clk);
  endclocking

  // An attempt at the last reset edge is not disabled, and $past at the next
  // edge reads the state before reset, so checks across an edge take rst_n.
  default disable iff (!rst_n);

  // cycles since reset, up to the pipeline depth
  logic [CountWidth-1:0] age;
  logic                  settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age <= '0;
    end else if (!settled) begin
      age <= age + 1'b1;
    end
  end

  assign settled = (age == CountWidth'(OutStage));

  // input valid and bank tag delayed to the output
  logic [            OutStage:1] valid_delay;
  logic [OutStage-CoefStage+1:1] tag_delay;

  always_ff @(posedge clk) begin
    valid_delay <= {valid_delay[OutStage-1:1], in_valid};
    tag_delay   <= {tag_delay[OutStage-CoefStage:1], bank_tag};
  end

  logic [GainWidth-1:0] floor_level;
  assign floor_level = (act_cfg.gain_floor > Unity) ? Unity : act_cfg.gain_floor;

  // expected gain from the ramp commands
  logic                 ramp_falling;
  logic                 falling_now;
  logic [GainWidth-1:0] expected_gain;
  logic [GainWidth-1:0] ramp_target;
  logic [GainWidth-1:0] distance;
  logic [GainWidth-1:0] move;

  assign falling_now = ramp_down || (ramp_falling && !ramp_up);
  assign ramp_target = falling_now ? floor_level : Unity;
  assign distance = (expected_gain > ramp_target) ? expected_gain - ramp_target :
                                                    ramp_target - expected_gain;
  assign move = (distance < GainWidth'(act_cfg.gain_step)) ? distance :
                                                            GainWidth'(act_cfg.gain_step);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ramp_falling  <= 1'b0;
      expected_gain <= Unity;
    end else begin
      ramp_falling  <= falling_now;
      expected_gain <= (expected_gain > ramp_target) ? expected_gain - move : expected_gain + move;
    end
  end

  // the fields whose change brings the identity set
  logic [15:0] structure;
  assign structure = {
    act_cfg.order, act_cfg.memory, act_cfg.lag, act_cfg.lead, act_cfg.cross_order
  };

  // latency
  a_valid_latency :
  assert property (settled |-> out_valid == valid_delay[OutStage]);

  a_valid_quiet_after_reset :
  assert property (!settled |-> !out_valid);

  a_data_zero_when_idle :
  assert property (!out_valid |-> out_data == '0);

  // output gain
  a_gain_follows_ramp :
  assert property (gain == expected_gain);

  a_at_unity :
  assert property (at_unity == (expected_gain == Unity));

  a_at_floor :
  assert property (at_floor == (expected_gain == floor_level));

  // one coefficient set and one tag per group
  a_tag_with_group :
  assert property (settled |-> out_tag == tag_delay[OutStage-CoefStage+1]);

  a_set_changes_with_tag :
  assert property (settled && $stable(coef_tag) |-> $stable(coef_set));

  // The actuator delays the structure by one edge on the assumption that the
  // bank unit swaps in the identity set on the edge after a structure change.
  a_structure_change_swaps_bank :
  assert property (rst_n && settled && $changed(structure) |=> $changed(bank_tag));

  // window
  a_ack_follows_request :
  assert property (rst_n && win_req |=> win_ack);

  a_ack_needs_request :
  assert property (##1 win_ack |-> $past(win_req));

  a_quiet_without_ack :
  assert property (!win_ack |-> !win_err && win_rdata == '0);

  a_sat_count_rises :
  assert property (##1 $past(rst_n) && !$past(sat_clear) |-> sat_count >= $past(sat_count));

  // no unknown outputs out of reset
  a_outputs_known :
  assert property (!$isunknown(
      {out_valid, out_data, at_unity, at_floor, win_ack, win_err, win_rdata, win_events}
  ));

endmodule

bind tdpd_act tdpd_act_chk #(
    .OutStage (OutStage),
    .CoefStage(CoefStage),
    .GainWidth(GainWidth)
) u_act_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in.valid),
    .out_valid (out.valid),
    .out_data  (out.data),
    .bank_tag  (coef.tag),
    .act_cfg   (cfg.cfg.act),
    .coef_set  (coef_set),
    .coef_tag  (coef.tag),
    .out_tag   (tag_pipe[OutStage]),
    .gain      (gain_value),
    .ramp_down (gain.ramp_down),
    .ramp_up   (gain.ramp_up),
    .at_unity  (gain.at_unity),
    .at_floor  (gain.at_floor),
    .win_req   (win.req),
    .win_ack   (win.ack),
    .win_err   (win.err),
    .win_rdata (win.rdata),
    .win_events(win.events),
    .sat_count (u_win.sat_count),
    .sat_clear (u_win.clear)
);
