// =============================================================================
// tdpd_learn_chk.sv : learning engine stream, block and write-back checks
// =============================================================================

module tdpd_learn_chk
  import tdpd_pkg::*;
  import tdpd_learn_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         valid,
    input logic                         take_learn,
    input logic                         take_pachar,
    input logic                         ready_pachar,
    input logic                         ready,
    input logic                         last,
    input sample_t                      u,
    input sample_t                      yc,
    input sample_t                      z,
    input logic                         observed,
    input coef_set_t                    load_set,
    input coef_t                        value,
    input logic                         start,
    input logic                         stop,
    input logic                         reset_model,
    input logic                         busy,
    input logic                         done,
    input logic                         saturated,
    input logic                         kept,
    input logic                         open,
    input logic                         beat,
    input logic        [ SlotWidth-1:0] slot,
    input logic                         close,
    input logic                         abort,
    input logic        [GroupWidth-1:0] group,
    input logic                         pop,
    input logic                         in_available,
    input logic                         in_empty,
    input int unsigned                  in_stored,
    input int unsigned                  in_pending
);

  localparam int unsigned BeatCountWidth = SlotWidth + 1;
  localparam int unsigned SampleBits = $bits(sample_t);
  localparam int unsigned BufferDepth = 4;

  default clocking cb @(posedge clk);
  endclocking

  // An attempt at the last reset edge is not disabled, and $past at the next
  // edge reads the state before reset, so checks across an edge take rst_n.
  default disable iff (!rst_n);

  logic                             take;
  logic        [  3*SampleBits+1:0] tuple;
  logic                             started;
  logic                             stop_seen;
  logic                             block_q;
  logic                             last_taken_q;
  logic        [BeatCountWidth-1:0] beats;
  int unsigned                      failures = 0;

  // failures is read by the unit testbench before it reports a pass
  function automatic void fail(input string name);
    failures++;
    $error("tdpd_learn_chk: %s failed", name);
  endfunction

  assign take  = valid && take_learn && ready && (!take_pachar || ready_pachar);
  assign tuple = {u, yc, z, observed, last};

  // window position and row order that each lane of a group reads, before
  // the array's clamps
  function automatic logic select_in_range(input logic [GroupWidth-1:0] issue_group);
    term_t term;
    for (int unsigned lane = 0; lane < LearnLanes; lane++) begin
      term = SlotTerms[{issue_group, ($clog2(LearnLanes))'(lane)}];
      if (slot_position(term.kind, term.offset) >= WindowDepth) return 1'b0;
      if (int'(term.order) >= MaxOrder) return 1'b0;
    end
    return 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started   <= 1'b0;
      stop_seen <= 1'b0;
    end else begin
      if (start && !busy) begin
        started   <= 1'b1;
        stop_seen <= 1'b0;
      end else if (done) begin
        started <= 1'b0;
      end
      if (stop && busy) begin
        stop_seen <= 1'b1;
      end
    end
  end

  // block from an accepted start to its done, or to the fall of busy after a stop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_q      <= 1'b0;
      last_taken_q <= 1'b0;
    end else begin
      if (start && !busy) begin
        block_q      <= 1'b1;
        last_taken_q <= 1'b0;
      end else if (done || (stop_seen && !busy)) begin
        block_q <= 1'b0;
      end
      if (take && last) begin
        last_taken_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !open) begin
      beats <= '0;
    end else if (beat) begin
      beats <= beats + 1'b1;
    end
  end

  // aligned stream
  a_tuple_held :
  assert property (rst_n && valid && take_learn && !take && busy && !stop |=> valid && $stable(
      tuple
  ))
  else fail("a_tuple_held");

  a_no_take_idle :
  assert property (take |-> block_q && busy)
  else fail("a_no_take_idle");

  a_ready_idle :
  assert property (ready |-> block_q && busy)
  else fail("a_ready_idle");

  a_no_take_after_last :
  assert property (ready |-> !last_taken_q)
  else fail("a_no_take_after_last");

  a_last_closes_stream :
  assert property (take && last |=> !ready)
  else fail("a_last_closes_stream");

  a_no_take_after_stop :
  assert property (stop && busy |=> !ready)
  else fail("a_no_take_after_stop");

  // look-ahead buffer, four tuples counted from the cycle they are taken
  a_buffer_bound :
  assert property (in_pending <= BufferDepth)
  else fail("a_buffer_bound");

  a_buffer_stored :
  assert property (in_stored <= in_pending)
  else fail("a_buffer_stored");

  a_pad_after_last :
  assert property (pop && !in_available |-> last_taken_q && in_empty)
  else fail("a_pad_after_last");

  // write-back framing
  a_beat_in_open :
  assert property (beat |-> open)
  else fail("a_beat_in_open");

  a_close_in_open :
  assert property (close |-> open)
  else fail("a_close_in_open");

  a_abort_in_open :
  assert property (abort |-> open)
  else fail("a_abort_in_open");

  a_close_or_abort :
  assert property (!(close && abort))
  else fail("a_close_or_abort");

  a_open_holds :
  assert property (rst_n && open && !close && !abort |=> open)
  else fail("a_open_holds");

  a_close_ends_open :
  assert property (close |=> !open)
  else fail("a_close_ends_open");

  a_abort_ends_open :
  assert property (abort |=> !open)
  else fail("a_abort_ends_open");

  a_open_begins :
  assert property ($rose(open) |-> beat || abort)
  else fail("a_open_begins");

  a_open_busy :
  assert property (open |-> busy)
  else fail("a_open_busy");

  // write-back beats
  a_first_slot :
  assert property ($rose(open) && beat |-> slot == '0)
  else fail("a_first_slot");

  a_slot_order :
  assert property (beat ##1 beat |-> slot == $past(slot) + 1'b1)
  else fail("a_slot_order");

  a_slot_range :
  assert property (beat |-> slot < SlotWidth'(Slots))
  else fail("a_slot_range");

  a_close_after_last_beat :
  assert property (close |-> !beat && beats == BeatCountWidth'(Slots) && $past(beat))
  else fail("a_close_after_last_beat");

  a_abort_no_beat :
  assert property (abort |-> !beat)
  else fail("a_abort_no_beat");

  a_close_unsaturated :
  assert property (close |-> !saturated)
  else fail("a_close_unsaturated");

  // operand select indices
  a_group_range :
  assert property (group < GroupWidth'(WeightGroups))
  else fail("a_group_range");

  a_select_in_range :
  assert property (select_in_range(group))
  else fail("a_select_in_range");

  // block
  a_start_raises_busy :
  assert property (rst_n && start && !busy |=> busy)
  else fail("a_start_raises_busy");

  a_idle_not_busy :
  assert property (busy |-> block_q)
  else fail("a_idle_not_busy");

  a_busy_in_block :
  assert property (block_q && !done && !stop_seen |-> busy)
  else fail("a_busy_in_block");

  a_done_pulse :
  assert property (done |=> !done)
  else fail("a_done_pulse");

  a_done_once :
  assert property (done |-> started && !busy)
  else fail("a_done_once");

  a_no_done_when_stopped :
  assert property (done |-> !stop_seen)
  else fail("a_no_done_when_stopped");

  a_done_after_frame :
  assert property (done |-> $past(close || abort))
  else fail("a_done_after_frame");

  a_close_then_done :
  assert property (rst_n && close && !(stop && busy) |=> done)
  else fail("a_close_then_done");

  a_abort_then_done :
  assert property (rst_n && abort && !stop_seen && !(stop && busy) |=> done)
  else fail("a_abort_then_done");

  a_done_ends_busy :
  assert property (rst_n && busy ##1 !busy && !stop_seen |-> done)
  else fail("a_done_ends_busy");

  // stop
  a_stop_ends_busy :
  assert property (stop && busy ##1 !(start && !busy) |=> !busy)
  else fail("a_stop_ends_busy");

  a_stop_no_beat :
  assert property (stop && busy |=> !beat)
  else fail("a_stop_no_beat");

  a_stop_aborts_open :
  assert property (rst_n && stop && busy && beat |=> abort)
  else fail("a_stop_aborts_open");

  // flags
  a_saturated_cleared_at_start :
  assert property (start && !busy |=> !saturated)
  else fail("a_saturated_cleared_at_start");

  a_saturated_held :
  assert property (rst_n && saturated && !(start && !busy) |=> saturated)
  else fail("a_saturated_held");

  a_kept_cleared_at_start :
  assert property (start && !busy |=> !kept)
  else fail("a_kept_cleared_at_start");

  a_kept_cleared_by_reset_model :
  assert property (reset_model && !busy |=> !kept)
  else fail("a_kept_cleared_by_reset_model");

  // ---------------------------------------------------------------------------
  // Unobserved tuples
  // ---------------------------------------------------------------------------
  // The weights are seen only at the write-back, so a block in which no
  // taken tuple was observed must write back the set it started from.
  coef_set_t start_set_q;
  logic      observed_any_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      observed_any_q <= 1'b0;
    end else if (start && !busy) begin
      start_set_q    <= load_set;
      observed_any_q <= 1'b0;
    end else if (take && observed) begin
      observed_any_q <= 1'b1;
    end
  end

  a_unobserved_block_unchanged :
  assert property (beat && !observed_any_q |-> value == start_set_q[slot])
  else fail("a_unobserved_block_unchanged");

endmodule

bind tdpd_learn tdpd_learn_chk u_learn_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .valid       (aligned.valid),
    .take_learn  (aligned.take_learn),
    .take_pachar (aligned.take_pachar),
    .ready_pachar(aligned.ready_pachar),
    .ready       (aligned.ready_learn),
    .last        (aligned.last),
    .u           (aligned.u),
    .yc          (aligned.yc),
    .z           (aligned.z),
    .observed    (aligned.observed),
    .load_set    (coef.coef),
    .value       (bankwr.value),
    .start       (engctl.start),
    .stop        (engctl.stop),
    .reset_model (engctl.reset_model),
    .busy        (engctl.busy),
    .done        (engctl.done),
    .saturated   (engctl.saturated),
    .kept        (kept),
    .open        (bankwr.open),
    .beat        (bankwr.valid),
    .slot        (bankwr.slot),
    .close       (bankwr.close),
    .abort       (bankwr.abort),
    .group       (group),
    .pop         (pop),
    .in_available(in_available),
    .in_empty    (in_empty),
    .in_stored   (32'(u_input.stored)),
    .in_pending  (32'(u_input.pending))
);
