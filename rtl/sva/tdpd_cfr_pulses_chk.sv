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
    input logic                      peak_valid,
    input logic [    Generators-1:0] start,
    input logic [   OffsetWidth-1:0] offset,
    input logic [    Generators-1:0] busy,
    input logic [    Generators-1:0] last,
    input logic [    Generators-1:0] table_ce,
    input logic                      pending,
    input logic                      cancelled,
    input logic [PeakCountWidth-1:0] dropped
);

  localparam int unsigned AgeWidth = $clog2(PhaseWords + 1);

  logic [AgeWidth-1:0] age[Generators];

  default clocking cb @(posedge clk);
  endclocking

  // cycles since each generator was started, cleared by reset like the generators
  always_ff @(posedge clk) begin
    for (int g = 0; g < Generators; g++) begin
      if (!rst_n) age[g] <= '0;
      else if (start[g]) age[g] <= AgeWidth'(1);
      else if (age[g] != '0 && age[g] < AgeWidth'(PhaseWords)) age[g] <= age[g] + 1'b1;
      else age[g] <= '0;
    end
  end

  default disable iff (!rst_n);

  // allocation
  a_one_start :
  assert property ($onehot0(start));

  a_no_start_while_draining :
  assert property (drain_req |-> start == '0);

  a_no_start_while_disabled :
  assert property (!enable |-> start == '0);

  // a reset clears the count flag at the edge that cancels the allocation
  a_cancel_follows_start :
  assert property ($past(rst_n) |-> cancelled == $past(|start));

  a_drops_bounded :
  assert property (int'(dropped) <= Phases / 2);

  // a larger offset would wrap the generator's slot index
  a_offset_in_range :
  assert property (|start |-> offset <= OffsetWidth'(Lanes));

  for (genvar g = 0; g < Generators; g++) begin : g_generator
    a_start_free :
    assert property (start[g] |-> !busy[g] && GeneratorWidth'(g) < generators);

    localparam logic [Generators-1:0] Below = Generators'((1 << g) - 1);

    // the lowest free generator takes the peak
    a_lowest_free :
    assert property (start[g] |-> (busy & Below) == Below);

    // a peak is dropped only when every generator in use is busy
    a_free_generator_taken :
    assert property (peak_valid && enable && !drain_req && !busy[g] &&
                     GeneratorWidth'(g) < generators |-> start != '0);

    // every pulse reads its 32 words without a break
    a_pulse_length :
    assert property (busy[g] == (age[g] != '0));

    a_last_word :
    assert property (last[g] |=> !busy[g]);

    a_table_exclusive :
    assert property (table_ce[g] |-> !busy[g]);
  end

  // table access
  a_access_idle :
  assert property (pending |-> busy == '0);

  // cover points
  c_all_busy :
  cover property (busy == '1);

  c_drop_with_free_generator :
  cover property (dropped != '0 && busy != '1);

  c_start_while_one_ends :
  cover property (|start && |last);

  c_table_access :
  cover property (pending);

endmodule

bind tdpd_cfr_pulses tdpd_cfr_pulses_chk u_pulses_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .enable    (enable),
    .generators(generators),
    .drain_req (drain_req),
    .peak_valid(stage_q[WeightDepth-1].valid),
    .start     (start),
    .offset    (pulse.offset),
    .busy      (busy),
    .last      (last),
    .table_ce  (table_ce),
    .pending   (pending),
    .cancelled (cancelled),
    .dropped   (dropped)
);
