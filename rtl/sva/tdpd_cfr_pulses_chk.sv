// =============================================================================
// tdpd_cfr_pulses_chk.sv : CFR allocation, generator and table checks
// =============================================================================

module tdpd_cfr_pulses_chk
  import tdpd_pkg::*;
  import tdpd_cfr_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      enable,
    input logic [GeneratorWidth-1:0] generators,
    input logic                      drain_req,
    input logic [    Generators-1:0] start,
    input logic [    Generators-1:0] busy,
    input logic [    Generators-1:0] last,
    input logic [    Generators-1:0] table_ce,
    input logic                      pending,
    input logic                      cancelled,
    input logic [PeakCountWidth-1:0] dropped
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // allocation
  a_one_start :
  assert property ($onehot0(start));

  a_no_start_while_draining :
  assert property (drain_req |-> start == '0);

  a_no_start_while_disabled :
  assert property (!enable |-> start == '0);

  a_cancel_follows_start :
  assert property (cancelled == $past(|start));

  a_drops_bounded :
  assert property (int'(dropped) <= Phases / 2);

  for (genvar g = 0; g < Generators; g++) begin : g_generator
    a_start_free :
    assert property (start[g] |-> !busy[g] && GeneratorWidth'(g) < generators);

    localparam logic [Generators-1:0] Below = Generators'((1 << g) - 1);

    // the lowest free generator takes the peak
    a_lowest_free :
    assert property (start[g] |-> (busy & Below) == Below || generators <= GeneratorWidth'(g));

    // every pulse reads its 32 words without a break
    a_pulse_length :
    assert property (start[g] |=> busy[g] [* PhaseWords] ##1 !busy[g]);

    a_last_word :
    assert property (last[g] |=> !busy[g]);

    a_table_exclusive :
    assert property (table_ce[g] |-> !busy[g]);
  end

  // table access
  a_access_idle :
  assert property (pending |-> busy == '0);

endmodule

bind tdpd_cfr_pulses tdpd_cfr_pulses_chk u_pulses_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .enable    (enable),
    .generators(generators),
    .drain_req (drain_req),
    .start     (start),
    .busy      (busy),
    .last      (last),
    .table_ce  (table_ce),
    .pending   (pending),
    .cancelled (cancelled),
    .dropped   (dropped)
);
