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
    input logic                                       decimated,

    input  logic    u_valid,
    input  sample_t u_sample,
    output logic    u_take,
    input  logic    y_valid,
    input  sample_t y_sample,
    output logic    y_take,
    input  logic    obs_valid,
    input  sample_t obs_sample,
    input  logic    obs_observed,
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

  localparam int unsigned FarrowWidth = 18;

  // At R = 1 the side carries u and y past the observation filter. At R > 1
  // it carries the observation sample in u, and u and y are filtered.
  typedef struct packed {
    logic    first;
    logic    last;
    logic    observed;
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
  logic signed [         FarrowWidth-1:0] farrow_re;
  logic signed [         FarrowWidth-1:0] farrow_im;
  logic                                   ref_shift;
  logic                                   ref_issue;
  logic                                   obs_shift;
  logic                                   obs_issue;
  sample_t                                farrow_in;
  logic                                   y_valid_unused;
  logic                                   y_side_unused;
  logic signed [         FarrowWidth-1:0] y_re;
  logic signed [         FarrowWidth-1:0] y_im;
  side_t                                  norm_in_side;
  logic signed [         FarrowWidth-1:0] norm_in_re;
  logic signed [         FarrowWidth-1:0] norm_in_im;
  logic                                   norm_valid;
  side_t                                  norm_side;
  sample_t                                norm_z;
  tuple_t                                 head;
  logic                                   queue_empty;
  logic                                   sums_busy;
  logic                                   queue_full_unused;

  // issue only when the queue has room for everything in flight
  assign room = (32'(in_flight) + 32'(queue_count)) < QueueDepth;

  // R = 1 preloads the observation filter. R > 1 preloads the u and y
  // filters and takes one full-rate observation position per tuple.
  assign obs_shift = running && obs_valid
      && ((preload != 3'(Preload)) || (u_valid && y_valid && room && (issued != length)));
  assign obs_issue = obs_shift && (preload == 3'(Preload));
  assign ref_shift = running && u_valid && y_valid
      && ((preload != 3'(Preload)) || (obs_valid && room && (issued != length)));
  assign ref_issue = ref_shift && (preload == 3'(Preload));

  assign shift = decimated ? ref_shift : obs_shift;
  assign issue = decimated ? ref_issue : obs_issue;

  assign obs_take = decimated ? issue : shift;
  assign u_take = decimated ? shift : issue;
  assign y_take = decimated ? shift : issue;

  assign issue_side.first = (issued == '0);
  assign issue_side.last = (issued == length - 1'b1);
  assign issue_side.observed = decimated ? obs_observed : 1'b1;
  assign issue_side.u = decimated ? obs_sample : u_sample;
  assign issue_side.y = decimated ? '0 : y_sample;
  assign farrow_in = decimated ? u_sample : obs_sample;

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

  // interpolation
  tdpd_align_farrow #(
      .SideWidth($bits(side_t))
  ) u_farrow (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (abort || start),
      .shift     (shift),
      .obs       (farrow_in),
      .issue     (issue),
      .issue_side(issue_side),
      .taps      (taps),
      .out_valid (farrow_valid),
      .out_side  (farrow_side),
      .out_re    (farrow_re),
      .out_im    (farrow_im)
  );

  tdpd_align_farrow #(
      .SideWidth(1)
  ) u_farrow_y (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (abort || start || !decimated),
      .shift     (shift && decimated),
      .obs       (y_sample),
      .issue     (1'b0),
      .issue_side(1'b0),
      .taps      (taps),
      .out_valid (y_valid_unused),
      .out_side  (y_side_unused),
      .out_re    (y_re),
      .out_im    (y_im)
  );

  always_comb begin
    norm_in_side = farrow_side;
    norm_in_re   = farrow_re;
    norm_in_im   = farrow_im;
    if (decimated) begin
      norm_in_side.u = {saturate(farrow_im), saturate(farrow_re)};
      norm_in_side.y = {saturate(y_im), saturate(y_re)};
      norm_in_re     = FarrowWidth'(signed'(farrow_side.u.i));
      norm_in_im     = FarrowWidth'(signed'(farrow_side.u.q));
    end
  end

  function automatic logic signed [SampleWidth-1:0] saturate(
      input logic signed [FarrowWidth-1:0] value);
    localparam logic signed [FarrowWidth-1:0] Max = (1 <<< (SampleWidth - 1)) - 1;
    localparam logic signed [FarrowWidth-1:0] Min = -(1 <<< (SampleWidth - 1));
    if (value > Max) return Max[SampleWidth-1:0];
    if (value < Min) return Min[SampleWidth-1:0];
    return value[SampleWidth-1:0];
  endfunction

  // normalization
  tdpd_align_normalize #(
      .SideWidth($bits(side_t))
  ) u_normalize (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abort || start),
      .in_valid (farrow_valid),
      .in_side  (norm_in_side),
      .in_re    (norm_in_re),
      .in_im    (norm_in_im),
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
      .observed  (norm_side.observed),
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
  assign aligned.observed = head.side.observed;
  assign aligned.first = head.side.first && !queue_empty;
  assign aligned.last = head.side.last && !queue_empty;

  assign take = aligned.valid && (!aligned.take_pachar || aligned.ready_pachar)
      && (!aligned.take_learn || aligned.ready_learn);

endmodule
