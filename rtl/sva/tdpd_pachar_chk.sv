// =============================================================================
// tdpd_pachar_chk.sv : PA characterization handshake and block checks
// =============================================================================

module tdpd_pachar_chk
  import tdpd_pkg::*;
  import tdpd_pachar_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       valid,
    input logic                       take_pachar,
    input logic                       take_learn,
    input logic                       ready,
    input logic                       ready_learn,
    input sample_t                    yc,
    input logic                       last,
    input logic                       observed,
    input logic                       start,
    input logic                       stop,
    input logic                       busy,
    input logic                       done,
    input logic                       consume,
    input logic                       work_write,
    input logic                       round_write,
    input logic    [  GroupWidth-1:0] round_group,
    input pa_set_t                    model,
    input logic                       window_write,
    input logic                       saturated,
    input logic    [  GroupWidth-1:0] forward_group,
    input logic    [  GroupWidth-1:0] update_group,
    input logic                       win_req,
    input logic                       win_write,
    input logic                       win_ack,
    input logic                       win_err,
    input logic    [            31:0] win_rdata,
    input logic    [WinAddrWidth-1:0] win_addr,
    input logic    [   WinEvents-1:0] win_events,
    input logic                       eng_busy,
    input logic                       eng_saturated
);

  default clocking cb @(posedge clk);
  endclocking

  // An attempt at the last reset edge is not disabled, and $past at the next
  // edge reads the state before reset, so checks across an edge take rst_n.
  default disable iff (!rst_n);

  logic take;
  logic started;
  logic stop_seen;
  logic stop_q;
  logic held;
  logic last_taken_q;

  assign take = valid && take_pachar && ready && (!take_learn || ready_learn);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started      <= 1'b0;
      stop_seen    <= 1'b0;
      stop_q       <= 1'b0;
      held         <= 1'b0;
      last_taken_q <= 1'b0;
    end else begin
      if (start && !busy) begin
        last_taken_q <= 1'b0;
      end else if (take && last) begin
        last_taken_q <= 1'b1;
      end
      stop_q <= stop && busy;
      if (start && !busy) begin
        started   <= 1'b1;
        stop_seen <= 1'b0;
      end else if (done) begin
        started <= 1'b0;
      end
      if (stop && busy) begin
        stop_seen <= 1'b1;
      end
      if (take) begin
        held <= 1'b1;
      end else if (consume) begin
        held <= 1'b0;
      end
    end
  end

  // aligned stream
  // The stream withdraws a tuple held at a stop two cycles after the pulse,
  // so the cycle after the stop is the only exempt one.
  a_tuple_held :
  assert property (rst_n && valid && take_pachar && !take && !stop_q |=> valid && $stable(yc));

  a_no_take_idle :
  assert property (take |-> busy);

  a_no_take_after_last :
  assert property (ready |-> !last_taken_q);

  a_no_take_after_stop :
  assert property (ready |-> !stop_seen);

  // the input buffer holds one tuple, from its take until its row is consumed
  a_one_tuple_buffered :
  assert property (take |-> !held);

  a_buffer_empty_when_idle :
  assert property (!busy |-> !held);

  // block
  a_start_raises_busy :
  assert property (rst_n && start && !busy |=> busy);

  a_done_once :
  assert property (done |-> started && !busy);

  a_done_pulse :
  assert property (done |=> !done);

  a_no_done_when_stopped :
  assert property (done |-> !stop_seen);

  a_done_ends_busy :
  assert property (rst_n && busy ##1 !busy && !stop_seen |-> done);

  // model
  a_update_while_busy :
  assert property (work_write || round_write |-> busy);

  a_window_write_idle :
  assert property (window_write |-> !busy);

  a_saturated_cleared_at_start :
  assert property (start && !busy |=> !saturated);

  // group indices of the shift table and the slot enables
  a_forward_group_range :
  assert property (forward_group < GroupWidth'(PaGroups));

  a_update_group_range :
  assert property (update_group < GroupWidth'(PaGroups));

  // register window
  a_window_answer :
  assert property (rst_n && win_req |-> ##2 win_ack);

  a_window_ack_requested :
  assert property (win_ack |-> $past(win_req, 2));

  a_window_write_refused_busy :
  assert property (win_req && win_write ##1 busy |=> win_err);

  a_window_quiet_without_ack :
  assert property (!win_ack |-> !win_err && win_rdata == '0);

  // ---------------------------------------------------------------------------
  // Unobserved samples
  // ---------------------------------------------------------------------------
  // The flags of the taken tuples wait in order for the writes of their
  // update. The groups of one update are written from the top down, so a
  // write to a group not below the last one starts the next sample.
  localparam int unsigned FlagDepth = 8;
  localparam int unsigned FlagWidth = $clog2(FlagDepth);

  logic [ FlagDepth-1:0] flags_q;
  logic [ FlagWidth-1:0] flag_head_q;
  logic [   FlagWidth:0] flag_count_q;
  logic [GroupWidth-1:0] written_group_q;
  logic                  written_any_q;
  logic                  sample_observed_q;
  logic                  sample_start;
  logic                  sample_observed;

  assign sample_start = round_write && (!written_any_q || round_group >= written_group_q);
  assign sample_observed = sample_start ? flags_q[flag_head_q] : sample_observed_q;

  always_ff @(posedge clk) begin
    if (!rst_n || (start && !busy)) begin
      flag_head_q   <= '0;
      flag_count_q  <= '0;
      written_any_q <= 1'b0;
    end else begin
      if (take) begin
        flags_q[FlagWidth'(flag_head_q+flag_count_q)] <= observed;
      end
      if (sample_start) begin
        flag_head_q <= flag_head_q + 1'b1;
      end
      flag_count_q <= flag_count_q + (FlagWidth + 1)'(take) - (FlagWidth + 1)'(sample_start);
      if (round_write) begin
        written_any_q     <= 1'b1;
        written_group_q   <= round_group;
        sample_observed_q <= sample_observed;
      end
    end
  end

  a_flags_bounded :
  assert property (flag_count_q < (FlagWidth + 1)'(FlagDepth));

  a_update_of_taken_sample :
  assert property (sample_start |-> flag_count_q != '0);

  a_every_sample_updated :
  assert property (done |-> flag_count_q == '0);

  // the write of an unobserved sample leaves every coefficient as it was
  a_unobserved_no_change :
  assert property (rst_n && round_write && !sample_observed |=> $stable(model));

  // ---------------------------------------------------------------------------
  // Window events and status
  // ---------------------------------------------------------------------------
  localparam int unsigned EventDone = 0;
  localparam int unsigned EventSaturated = 1;

  logic block_done_q;
  logic status_read_q;
  logic status_read_qq;

  // a start in the cycle of done leaves the flag set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_done_q   <= 1'b0;
      status_read_q  <= 1'b0;
      status_read_qq <= 1'b0;
    end else begin
      if (done) begin
        block_done_q <= 1'b1;
      end else if (start && !eng_busy) begin
        block_done_q <= 1'b0;
      end
      status_read_q  <= win_req && !win_write && win_addr == '0;
      status_read_qq <= status_read_q;
    end
  end

  a_done_event :
  assert property (win_events[EventDone] == done);

  a_saturation_event :
  assert property (win_events[EventSaturated] == (eng_saturated && !$past(eng_saturated)));

  // the status word shows the cycle after the request
  a_status_busy :
  assert property (win_ack && status_read_qq |-> win_rdata[0] == $past(eng_busy));

  a_status_saturated :
  assert property (win_ack && status_read_qq |-> win_rdata[1] == $past(eng_saturated));

  a_status_block_done :
  assert property (win_ack && status_read_qq && !$past(
      done
  ) |-> win_rdata[2] == $past(
      block_done_q
  ));

endmodule

bind tdpd_pachar tdpd_pachar_chk u_pachar_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .valid        (aligned.valid),
    .take_pachar  (aligned.take_pachar),
    .take_learn   (aligned.take_learn),
    .ready        (aligned.ready_pachar),
    .ready_learn  (aligned.ready_learn),
    .yc           (aligned.yc),
    .start        (engctl.start),
    .stop         (engctl.stop),
    .busy         (busy),
    .done         (engctl.done),
    .last         (aligned.last),
    .observed     (aligned.observed),
    .consume      (consume),
    .work_write   (work_write),
    .round_write  (round_write),
    .round_group  (round_group),
    .model        (hmodel.h),
    .window_write (window_write_re || window_write_im || window_write_step),
    .saturated    (saturated),
    .forward_group(forward_group),
    .update_group (update_group),
    .win_req      (win.req),
    .win_write    (win.write),
    .win_ack      (win.ack),
    .win_err      (win.err),
    .win_rdata    (win.rdata),
    .win_addr     (win.addr),
    .win_events   (win.events),
    .eng_busy     (engctl.busy),
    .eng_saturated(engctl.saturated)
);
