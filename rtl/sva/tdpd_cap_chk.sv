// =============================================================================
// tdpd_cap_chk.sv : capture handshake, port and result checks
// =============================================================================

module tdpd_cap_chk
  import tdpd_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           busy,
    input logic                           done,
    input cap_reason_e                    reason,
    input logic        [  CapAddrWidth:0] length,
    input logic        [             4:0] length_k,
    input logic                           req_valid,
    input logic                           req_ready,
    input cap_buf_e                       req_buf,
    input logic        [CapWordWidth-1:0] req_word,
    input logic                           rsp_valid,
    input logic        [             2:0] write_enable,
    input logic        [CapWordWidth-1:0] write_word_u,
    input logic        [CapWordWidth-1:0] write_word_y,
    input logic        [CapWordWidth-1:0] write_word_obs,
    input logic        [             2:0] engine_take,
    input logic        [             2:0] window_grant,
    input logic        [             2:0] window_pending,
    input logic        [             2:0] window_req,
    input logic        [             2:0] window_write,
    input logic        [             2:0] window_ack,
    input logic        [             2:0] window_err,
    input logic                           register_req,
    input logic                           register_ack,
    input logic        [             2:0] ram_enable,
    input logic        [             1:0] obs_lane,
    input group_t                         obs_older,
    input group_t                         obs_newer,
    input group_t                         obs_word
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Engine read port
  // ---------------------------------------------------------------------------
  a_request_held :
  assert property (req_valid && !req_ready |=> req_valid);

  a_request_stable :
  assert property (req_valid && !req_ready |=> $stable(req_buf) && $stable(req_word));

  a_response_latency :
  assert property (req_valid && req_ready |-> ##3 rsp_valid);

  a_response_requested :
  assert property (rsp_valid |-> $past(req_valid && req_ready, 3));

  a_no_engine_read_busy :
  assert property (busy |-> !(req_valid && req_ready));

  // ---------------------------------------------------------------------------
  // Shared buffer ports
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < 3; b++) begin : g_port
    a_no_read_while_writing :
    assert property (write_enable[b] |-> !engine_take[b] && !window_grant[b]);

    a_one_reader :
    assert property (!(engine_take[b] && window_grant[b]));

    a_write_only_busy :
    assert property (write_enable[b] |-> busy);

    // a pending window read is granted within two cycles
    a_window_not_starved :
    assert property (window_pending[b] && $past(
        window_pending[b]
    ) |-> !$past(
        window_pending[b], 2
    ));

    // an engine request that loses once wins the next cycle
    a_engine_not_starved :
    assert property (
      req_valid && req_buf == cap_buf_e'(b) && !busy && !req_ready
      |=> !(req_valid && req_buf == cap_buf_e'(b) && !busy && !req_ready));

    a_window_ack_pulse :
    assert property (window_ack[b] |=> !window_ack[b]);

    a_window_one_request :
    assert property (window_req[b] |-> !window_pending[b]);

    // a read is answered four cycles after the request, five when it waits
    // for an engine read, and a refused access in the next cycle
    a_window_read_answer :
    assert property (window_req[b] && !window_write[b] && !busy |->
                     ##[4:5] window_ack[b] && !window_err[b]);

    a_window_refused_answer :
    assert property (window_req[b] && (window_write[b] || busy) |=> window_ack[b] && window_err[b]);
  end

  // writes of one capture fill each buffer in word order
  a_u_words_in_order :
  assert property (write_enable[BUF_U] && $past(
      write_enable[BUF_U]
  ) |-> write_word_u == $past(
      write_word_u
  ) + 1'b1);

  a_y_words_in_order :
  assert property (write_enable[BUF_Y] && $past(
      write_enable[BUF_Y]
  ) |-> write_word_y == $past(
      write_word_y
  ) + 1'b1);

  a_obs_words_in_order :
  assert property (write_enable[BUF_OBS] && $past(
      write_enable[BUF_OBS]
  ) |-> write_word_obs == $past(
      write_word_obs
  ) + 1'b1);

  a_first_word_zero :
  assert property (write_enable[BUF_U] && !$past(write_enable[BUF_U]) |-> write_word_u == '0);

  // observation word is the pair of beats shifted down by the lane offset
  a_obs_word_shifted :
  assert property (obs_word === group_t'({obs_newer, obs_older} >> ($bits(sample_t) * obs_lane)));

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  a_done_pulse :
  assert property (done |=> !done);

  a_done_not_busy :
  assert property (done |-> !busy);

  a_done_ends_busy :
  assert property (done |-> $past(busy));

  a_length_ok :
  assert property (done && reason == CAP_OK |-> length == (CapAddrWidth + 1)'(length_k) << 10);

  a_length_abort :
  assert property (done && reason != CAP_OK |-> length == '0);

  a_register_ack :
  assert property (register_req |=> register_ack);

  // no engine read is taken in reset or in the first cycle after it
  a_no_take_in_reset :
  assert property (disable iff (1'b0) !rst_n || $past(!rst_n) |-> !req_ready);

  // no buffer is touched while the unit is in reset, from the first reset edge
  // to the first cycle after reset
  a_ram_idle_in_reset :
  assert property (disable iff (1'b0) !rst_n |=> ram_enable == '0);

endmodule

bind tdpd_cap tdpd_cap_chk u_cap_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .busy          (busy),
    .done          (done),
    .reason        (reason),
    .length        (length),
    .length_k      (length_k_q),
    .req_valid     (caprd.req_valid),
    .req_ready     (caprd.req_ready),
    .req_buf       (caprd.req_buf),
    .req_word      (caprd.req_word),
    .rsp_valid     (caprd.rsp_valid),
    .write_enable  (write_enable),
    .write_word_u  (write_word[BUF_U]),
    .write_word_y  (write_word[BUF_Y]),
    .write_word_obs(write_word[BUF_OBS]),
    .engine_take   (engine_take),
    .window_grant  ({u_port_obs.window_grant, u_port_y.window_grant, u_port_u.window_grant}),
    .window_pending({u_port_obs.pending_q, u_port_y.pending_q, u_port_u.pending_q}),
    .window_req    ({win_obs.req, win_y.req, win_u.req}),
    .window_write  ({win_obs.write, win_y.write, win_u.write}),
    .window_ack    ({win_obs.ack, win_y.ack, win_u.ack}),
    .window_err    ({win_obs.err, win_y.err, win_u.err}),
    .register_req  (win.req),
    .register_ack  (win.ack),
    .ram_enable    ({u_port_obs.ram_ce_q, u_port_y.ram_ce_q, u_port_u.ram_ce_q}),
    .obs_lane      (u_seq.obs_lane),
    .obs_older     (u_seq.obs_q2),
    .obs_newer     (u_seq.obs_q),
    .obs_word      (u_seq.obs_word)
);
