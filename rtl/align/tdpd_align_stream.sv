// =============================================================================
// tdpd_align_stream.sv : aligned (u, y_c, z) stream sequencer
// =============================================================================

module tdpd_align_stream
  import tdpd_pkg::*;
#(
    localparam int unsigned Taps       = AlignTaps,
    localparam int unsigned TapWidth   = AlignTapWidth,
    localparam int unsigned SumWidth   = AlignSumWidth,
    localparam int unsigned QueueDepth = 16
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       abort,
    input logic                                       start,
    input pass_e                                      start_pass,
    input logic        [CapAddrWidth:0]               start_length,
    input logic signed [      Taps-1:0][TapWidth-1:0] taps,
    input coef_t                                      factor,

    input  logic    u_valid,
    input  sample_t u_sample,
    output logic    u_take,
    input  logic    y_valid,
    input  sample_t y_sample,
    output logic    y_take,
    input  logic    obs_valid,
    input  sample_t obs_sample,
    output logic    obs_take,

    output logic                       done,
    output logic        [SumWidth-1:0] err_energy,
    output logic        [SumWidth-1:0] ref_energy,
    output logic        [SumWidth-1:0] obs_energy,
    output logic signed [  SumWidth:0] cross_re,
    output logic signed [  SumWidth:0] cross_im,

    tdpd_aligned_if.src aligned
);

  localparam int unsigned Preload = Taps - 1;
  localparam int unsigned InFlightWidth = $clog2(QueueDepth + 1) + 1;

  typedef struct packed {
    logic    first;
    logic    last;
    sample_t u;
    sample_t y;
  } side_t;

  typedef struct packed {
    side_t   side;
    sample_t z;
  } tuple_t;

  logic                                   running;
  logic        [                     2:0] preload;
  logic        [          CapAddrWidth:0] issued;
  logic        [          CapAddrWidth:0] length;
  logic        [          CapAddrWidth:0] taken;
  logic        [       InFlightWidth-1:0] in_flight;
  logic        [$clog2(QueueDepth+1)-1:0] queue_count;
  logic                                   room;
  logic                                   shift;
  logic                                   issue;
  logic                                   take;
  side_t                                  issue_side;
  logic                                   farrow_valid;
  side_t                                  farrow_side;
  logic signed [                    17:0] farrow_re;
  logic signed [                    17:0] farrow_im;
  logic                                   norm_valid;
  side_t                                  norm_side;
  sample_t                                norm_z;
  tuple_t                                 head;
  logic                                   queue_empty;
  logic                                   sums_busy;
  logic                                   queue_full_unused;

  // issue only when the queue has room for everything in flight
  assign room = (32'(in_flight) + 32'(queue_count)) < QueueDepth;
  assign shift = running && obs_valid
      && ((preload != 3'(Preload)) || (u_valid && y_valid && room && (issued != length)));
  assign issue = shift && (preload == 3'(Preload));

  assign obs_take = shift;
  assign u_take = issue;
  assign y_take = issue;

  assign issue_side.first = (issued == '0);
  assign issue_side.last = (issued == length - 1'b1);
  assign issue_side.u = u_sample;
  assign issue_side.y = y_sample;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      running             <= 1'b0;
      preload             <= '0;
      issued              <= '0;
      length              <= '0;
      taken               <= '0;
      in_flight           <= '0;
      done                <= 1'b0;
      aligned.take_pachar <= 1'b0;
      aligned.take_learn  <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        running             <= 1'b1;
        preload             <= '0;
        issued              <= '0;
        taken               <= '0;
        length              <= start_length;
        aligned.take_pachar <= (start_pass == PASS_CHAR) || (start_pass == PASS_LEARN);
        aligned.take_learn  <= (start_pass == PASS_LEARN);
      end else begin
        if (shift && (preload != 3'(Preload))) begin
          preload <= preload + 1'b1;
        end
        if (issue) begin
          issued <= issued + 1'b1;
        end
        if (take) begin
          taken <= taken + 1'b1;
        end
        if (running && (issued == length) && (taken == length) && !sums_busy
            && (in_flight == '0)) begin
          running             <= 1'b0;
          done                <= 1'b1;
          aligned.take_pachar <= 1'b0;
          aligned.take_learn  <= 1'b0;
        end
      end
      in_flight <= in_flight + InFlightWidth'(issue) - InFlightWidth'(norm_valid);
    end
  end

  // interpolation and normalization
  tdpd_align_farrow #(
      .SideWidth($bits(side_t))
  ) u_farrow (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (abort || start),
      .shift     (shift),
      .obs       (obs_sample),
      .issue     (issue),
      .issue_side(issue_side),
      .taps      (taps),
      .out_valid (farrow_valid),
      .out_side  (farrow_side),
      .out_re    (farrow_re),
      .out_im    (farrow_im)
  );

  tdpd_align_normalize #(
      .SideWidth($bits(side_t))
  ) u_normalize (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abort || start),
      .in_valid (farrow_valid),
      .in_side  (farrow_side),
      .in_re    (farrow_re),
      .in_im    (farrow_im),
      .factor   (factor),
      .out_valid(norm_valid),
      .out_side (norm_side),
      .out      (norm_z)
  );

  // evaluate sums
  tdpd_align_sums u_sums (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (abort || start),
      .in_valid  (norm_valid),
      .u         (norm_side.u),
      .z         (norm_z),
      .busy      (sums_busy),
      .err_energy(err_energy),
      .ref_energy(ref_energy),
      .obs_energy(obs_energy),
      .cross_re  (cross_re),
      .cross_im  (cross_im)
  );

  // output queue
  tdpd_align_fifo #(
      .Width($bits(tuple_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abort || start),
      .push     (norm_valid),
      .push_data({norm_side, norm_z}),
      .pop      (take),
      .head     (head),
      .empty    (queue_empty),
      .full     (queue_full_unused),
      .count    (queue_count)
  );

  assign aligned.valid = !queue_empty;
  assign aligned.u = head.side.u;
  assign aligned.yc = head.side.y;
  assign aligned.z = head.z;
  assign aligned.observed = 1'b1;
  assign aligned.first = head.side.first && !queue_empty;
  assign aligned.last = head.side.last && !queue_empty;

  assign take = aligned.valid && (!aligned.take_pachar || aligned.ready_pachar)
      && (!aligned.take_learn || aligned.ready_learn);

endmodule
