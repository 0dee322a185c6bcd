// =============================================================================
// tdpd_align_chk.sv : alignment unit assertions
// =============================================================================

module tdpd_align_chk
  import tdpd_pkg::*;
#(
    localparam int unsigned DelayWidth = AlignLagWidth + FracBits
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            req_valid,
    input logic                            req_ready,
    input cap_buf_e                        req_buf,
    input logic        [ CapWordWidth-1:0] req_word,
    input logic                            rsp_valid,
    input logic                            rsp_expected,
    input logic        [   CapAddrWidth:0] length,
    input logic                            stream_valid,
    input logic                            take_pachar,
    input logic                            take_learn,
    input logic                            ready_pachar,
    input logic                            ready_learn,
    input sample_t                         stream_u,
    input sample_t                         stream_yc,
    input sample_t                         stream_z,
    input logic                            stream_first,
    input logic                            stream_last,
    input logic                            stream_observed,
    input logic        [   DecimWidth-1:0] cap_decimation,
    input logic signed [ObsFirstWidth-1:0] cap_obs_first,
    input pass_e                           pass,
    input logic                            start,
    input logic                            busy,
    input logic                            done,
    input logic                            manual,
    input logic                            stop,
    input logic                            flush,
    input logic                            solve_finish,
    input logic signed [       FracBits:0] parabola,
    input logic signed [       FracBits:0] refined,
    input logic signed [AlignLagWidth-1:0] peak_lag,
    input logic signed [AlignLagWidth-1:0] tap_lag,
    input logic signed [   DelayWidth-1:0] delay,
    input logic signed [   DelayWidth-1:0] applied,
    input logic                            apply,
    input logic                            hold,
    input logic                            delay_hold,
    input logic        [              1:0] reader_turn,
    input logic        [              1:0] refine_degree,
    input logic                            refine_select,
    input logic        [              3:0] refine_late_base,
    input logic        [              3:0] refine_early_base,
    input logic        [              3:0] refine_issue,
    input logic        [              4:0] cordic_index,
    input logic        [              2:0] queue_push,
    input logic        [              2:0] queue_pop,
    input logic        [              2:0] queue_full,
    input logic        [              2:0] queue_empty,
    input logic                            tag_push,
    input logic                            tag_pop,
    input logic                            tag_full,
    input logic                            out_push,
    input logic                            out_pop,
    input logic                            out_full
);

  localparam int DelayReach = 64 * (AlignMaxLag + 1);
  localparam int MeasureWidth = DelayWidth + 1;

  logic signed [MeasureWidth-1:0] measured;
  logic signed [MeasureWidth-1:0] applied_wide;

  assign measured     = (MeasureWidth'(peak_lag) <<< FracBits) + MeasureWidth'(refined);
  assign applied_wide = MeasureWidth'(applied);

  // the update lands in applied one cycle after the solver ends
  logic                           update_q;
  logic signed [  DelayWidth-1:0] delay_q;
  logic signed [MeasureWidth-1:0] measured_q;

  always_ff @(posedge clk) begin
    update_q   <= rst_n && solve_finish && !stop;
    delay_q    <= delay;
    measured_q <= measured;
  end

  logic pending;
  logic stop_q;
  logic apply_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || !busy) begin
      apply_seen <= 1'b0;
    end else if (apply) begin
      apply_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_q <= 1'b0;
    end else begin
      stop_q <= stop;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else if (start && !busy) begin
      pending <= 1'b1;
    end else if (done) begin
      pending <= 1'b0;
    end
  end

  // capture read port
  logic                                     req_held;
  logic [$bits(cap_buf_e)+CapWordWidth-1:0] request;

  assign req_held = req_valid && !req_ready && !flush;
  assign request  = {req_buf, req_word};

  // An attempt at the last reset edge is not disabled, and $past at the next
  // edge reads the state before reset, so checks across an edge take rst_n.
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && req_held |=> req_valid && $stable(
      request
  ));

  a_rsp_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> rsp_expected);

  a_req_in_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> ((32'(req_word) + 1) * Lanes <= 32'(length)));

  // read queues, response tags and the stream queue
  a_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_push & queue_full & ~queue_pop) == '0);

  a_queue_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_pop & queue_empty) == '0);

  a_tag_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(tag_push && tag_full && !tag_pop));

  a_out_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(out_push && out_full && !out_pop));

  // aligned stream
  logic                         stream_taken;
  logic                         held;
  logic [3*$bits(sample_t)+2:0] tuple;

  // A tuple held at a stop stays for the cycle after the stop and is
  // withdrawn in the cycle after that, so only that one cycle is exempt.
  assign stream_taken = (!take_pachar || ready_pachar) && (!take_learn || ready_learn);
  assign held = stream_valid && !stream_taken && !stop_q;
  assign tuple = {stream_u, stream_yc, stream_z, stream_first, stream_last, stream_observed};

  a_stream_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && held |=> stream_valid && $stable(
      tuple
  ));

  // A block begins after a start, after its last tuple is taken and after a
  // held tuple is withdrawn at a stop.
  logic block_open_q;
  logic offered_q;
  logic block_end;

  assign block_end = (start && !busy) || (stream_valid && stream_taken && stream_last) ||
      (offered_q && !stream_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_open_q <= 1'b0;
      offered_q    <= 1'b0;
    end else begin
      offered_q <= stream_valid && !stream_taken;
      if (block_end) begin
        block_open_q <= 1'b0;
      end else if (stream_valid && stream_taken) begin
        block_open_q <= 1'b1;
      end
    end
  end

  // Observed positions. R and n_0 are taken from the capture at the start of
  // every evaluate pass, and tuple t of a block stands at the observation
  // index t + 264 + l_i at R > 1.
  localparam int unsigned PhaseWidth = (1 << DecimWidth) - 1;
  localparam int StreamOffset = CapLeadIn + 4;

  typedef logic [PhaseWidth-1:0] phase_t;

  logic                            start_q;
  pass_e                           pass_q;
  logic                            busy_q;
  logic        [   DecimWidth-1:0] cap_decimation_q;
  logic signed [ObsFirstWidth-1:0] cap_obs_first_q;
  logic        [   DecimWidth-1:0] block_decimation;
  logic signed [ObsFirstWidth-1:0] block_obs_first;
  logic                            evaluate_start;
  logic        [ CapAddrWidth-1:0] tuple_count;
  logic        [ CapAddrWidth-1:0] tuple_index;
  phase_t                          rate_mask;
  phase_t                          tuple_phase;

  assign evaluate_start = busy && !busy_q && (!start_q || (pass_q == PASS_EVALUATE));
  assign tuple_index = stream_first ? '0 : tuple_count;
  assign rate_mask = phase_t'((1 << block_decimation) - 1);
  assign tuple_phase = phase_t'(int'(tuple_index) + StreamOffset + (int'(applied) >>> FracBits)
      - int'(block_obs_first)) & rate_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q          <= 1'b0;
      pass_q           <= PASS_EVALUATE;
      busy_q           <= 1'b0;
      cap_decimation_q <= '0;
      cap_obs_first_q  <= '0;
      block_decimation <= '0;
      block_obs_first  <= '0;
      tuple_count      <= '0;
    end else begin
      start_q          <= start && !busy;
      pass_q           <= pass;
      busy_q           <= busy;
      cap_decimation_q <= cap_decimation;
      cap_obs_first_q  <= cap_obs_first;
      if (evaluate_start) begin
        block_decimation <= cap_decimation_q;
        block_obs_first  <= cap_obs_first_q;
      end
      if (stream_valid && stream_taken) begin
        tuple_count <= tuple_index + 1'b1;
      end
    end
  end

  a_observed_position :
  assert property (@(posedge clk) disable iff (!rst_n)
    stream_valid && (block_decimation != '0) |-> stream_observed == (tuple_phase == '0));

  a_unobserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    stream_valid && !stream_observed |-> stream_z == '0);

  a_full_rate_observed :
  assert property (@(posedge clk) disable iff (!rst_n)
    stream_valid && (block_decimation == '0) |-> stream_observed);

  a_first_marks_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    stream_valid |-> stream_first == !block_open_q);

  // one done for every accepted start
  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> pending && !manual);

  a_done_single :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  // refinement at most 16 steps from the parabola, stream lag from the applied delay
  a_refine_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
    solve_finish |-> (refined - parabola <= 16) && (parabola - refined <= 16));

  a_refine_lag :
  assert property (@(posedge clk) disable iff (!rst_n)
    solve_finish |-> tap_lag == AlignLagWidth'(delay >>> FracBits));

  // delay hold
  a_delay_near_refined :
  assert property (@(posedge clk) disable iff (!rst_n)
    update_q |-> (applied == delay_q) && (applied_wide - measured_q <= 64)
      && (measured_q - applied_wide <= 64));

  a_hold_after_update :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && solve_finish && !stop && !apply && !apply_seen |=> hold && delay_hold);

  a_apply_releases_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    solve_finish && (apply || apply_seen) |=> !hold && !delay_hold);

  // keeps the delay clamp of the solver out of reach
  a_peak_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    solve_finish |-> (int'(peak_lag) >= -int'(AlignMaxLag)) && (int'(peak_lag) <= int'(AlignMaxLag)));

  a_delay_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (int'(applied) >= -DelayReach) && (int'(applied) < DelayReach));

  // array reads in range
  localparam int ReaderBuffers = 3;
  localparam int CordicIterations = 18;

  logic [4:0] late_index_q;
  logic [4:0] early_index_q;

  always_ff @(posedge clk) begin
    late_index_q  <= 5'(refine_late_base) + 5'(refine_issue);
    early_index_q <= 5'(refine_early_base) + 5'(refine_issue);
  end

  a_reader_turn :
  assert property (@(posedge clk) disable iff (!rst_n) int'(reader_turn) < ReaderBuffers);

  a_refine_degree :
  assert property (@(posedge clk) disable iff (!rst_n) refine_degree != 2'd0);

  // select is the registered read of the dot step, so the index is a cycle old
  a_refine_neighbour :
  assert property (@(posedge clk) disable iff (!rst_n)
    refine_select |-> (int'(late_index_q) < AlignNeighbours)
      && (int'(early_index_q) < AlignNeighbours));

  a_cordic_index :
  assert property (@(posedge clk) disable iff (!rst_n) int'(cordic_index) < CordicIterations);

  a_busy_until_done :
  assert property (@(posedge clk) disable iff (!rst_n) pending && !busy |-> done || $past(done));

endmodule

bind tdpd_align tdpd_align_chk u_align_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .req_valid        (caprd.req_valid),
    .req_ready        (caprd.req_ready),
    .req_buf          (caprd.req_buf),
    .req_word         (caprd.req_word),
    .rsp_valid        (caprd.rsp_valid),
    .rsp_expected     (!u_reader.tag_empty),
    .length           (length),
    .stream_valid     (aligned.valid),
    .take_pachar      (aligned.take_pachar),
    .take_learn       (aligned.take_learn),
    .ready_pachar     (aligned.ready_pachar),
    .ready_learn      (aligned.ready_learn),
    .stream_u         (aligned.u),
    .stream_yc        (aligned.yc),
    .stream_z         (aligned.z),
    .stream_first     (aligned.first),
    .stream_last      (aligned.last),
    .stream_observed  (aligned.observed),
    .cap_decimation   (capctl.decimation),
    .cap_obs_first    (capctl.obs_first),
    .pass             (alignctl.pass),
    .start            (alignctl.start),
    .busy             (alignctl.busy),
    .done             (alignctl.done),
    .manual           (manual),
    .stop             (stop_request),
    .flush            (reader_flush),
    .solve_finish     ((state == ALIGN_SOLVE) && solve_done && !solve_fail),
    .parabola         (solve_fraction),
    .refined          (solve_refined),
    .peak_lag         (peak_lag),
    .tap_lag          (tap_lag),
    .delay            (solve_delay),
    .applied          (applied),
    .apply            (cfg.apply),
    .hold             (hold),
    .delay_hold       (delay_hold),
    .reader_turn      (u_reader.turn),
    .refine_degree    (u_solve.u_refine.degree),
    .refine_select    (u_solve.u_refine.select_valid),
    .refine_late_base (u_solve.u_refine.late_base),
    .refine_early_base(u_solve.u_refine.early_base),
    .refine_issue     (u_solve.u_refine.issue),
    .cordic_index     (u_solve.u_cordic.index),
    .queue_push       (u_reader.push),
    .queue_pop        (u_reader.word_pop),
    .queue_full       (u_reader.queue_full_unused),
    .queue_empty      (u_reader.queue_empty_unused),
    .tag_push         (u_reader.handshake),
    .tag_pop          (caprd.rsp_valid && !u_reader.tag_empty),
    .tag_full         (u_reader.tag_full_unused),
    .out_push         (u_stream.norm_valid),
    .out_pop          (u_stream.take),
    .out_full         (u_stream.queue_full_unused)
);
