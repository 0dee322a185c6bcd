// =============================================================================
// tdpd_pachar_upd.sv : LMS update lanes with saturation
// =============================================================================

// The working and rounded values of a group are written six cycles after its
// issue, so a forward read of the group must come at least six cycles after
// the update issue.
module tdpd_pachar_upd
  import tdpd_pkg::*;
  import tdpd_pachar_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          issue,
    input logic         [GroupWidth-1:0] group,
    input logic         [   PaLanes-1:0] enabled,
    input error_t                        error,
    input basis_group_t                  basis,
    input step_group_t                   step,

    output logic        [GroupWidth-1:0] work_group,
    input  work_group_t                  work_read,
    output logic                         work_write,
    output logic        [GroupWidth-1:0] work_write_group,
    output logic        [   PaLanes-1:0] work_lanes,
    output work_group_t                  work_data,
    output logic                         round_write,
    output logic        [GroupWidth-1:0] round_group,
    output logic        [   PaLanes-1:0] round_lanes,
    output coef_group_t                  round_data,
    output logic                         saturation
);

  localparam int unsigned BasisLow = BasisWidth / 2;
  localparam int unsigned PartWidth = ErrorWidth + BasisWidth - BasisLow + 1;
  localparam int unsigned SumWidth = WorkWidth + 1;

  typedef logic signed [WorkWidth-1:0] delta_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic [StepShiftWidth-1:0] shift_amount_t;

  typedef struct packed {
    logic signed [PartWidth-1:0] high;
    logic signed [PartWidth-1:0] low;
  } part_t;

  typedef struct packed {
    logic                  valid;
    logic [GroupWidth-1:0] group;
    logic [PaLanes-1:0]    lanes;
  } tag_t;

  // ---------------------------------------------------------------------------
  // Operands
  // ---------------------------------------------------------------------------
  tag_t                        tag_op;
  basis_group_t                basis_op;
  shift_amount_t [PaLanes-1:0] shift_op;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_op <= '0;
    end else begin
      tag_op <= '{valid: issue, group: group, lanes: issue ? enabled : '0};
    end
  end

  always_ff @(posedge clk) begin
    basis_op <= basis;
    for (int unsigned lane = 0; lane < PaLanes; lane++) begin
      shift_op[lane] <= step[lane] + shift_amount_t'(ShiftTable[{group, LaneWidthBits'(lane)}])
          - shift_amount_t'(StepMin);
    end
  end

  // ---------------------------------------------------------------------------
  // Partial products e conj(phi)
  // ---------------------------------------------------------------------------
  // Each product is kept as two partial products over the high and low bits
  // of phi, which the gradient stage adds.
  tag_t                        tag_prod;
  part_t         [PaLanes-1:0] prod_rr;
  part_t         [PaLanes-1:0] prod_ii;
  part_t         [PaLanes-1:0] prod_ir;
  part_t         [PaLanes-1:0] prod_ri;
  shift_amount_t [PaLanes-1:0] shift_prod;
  delta_t        [PaLanes-1:0] half_prod;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_prod <= '0;
    end else begin
      tag_prod <= tag_op;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < PaLanes; lane++) begin
      prod_rr[lane]   <= multiply(error.re, basis_op[lane].re);
      prod_ii[lane]   <= multiply(error.im, basis_op[lane].im);
      prod_ir[lane]   <= multiply(error.im, basis_op[lane].re);
      prod_ri[lane]   <= multiply(error.re, basis_op[lane].im);
      half_prod[lane] <= rounding_half(shift_op[lane]);
    end
    shift_prod <= shift_op;
  end

  // ---------------------------------------------------------------------------
  // Gradient plus rounding half
  // ---------------------------------------------------------------------------
  tag_t                        tag_grad;
  delta_t        [PaLanes-1:0] grad_re;
  delta_t        [PaLanes-1:0] grad_im;
  shift_amount_t [PaLanes-1:0] shift_grad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_grad <= '0;
    end else begin
      tag_grad <= tag_prod;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < PaLanes; lane++) begin
      grad_re[lane] <= whole(prod_rr[lane]) + whole(prod_ii[lane]) + half_prod[lane];
      grad_im[lane] <= whole(prod_ir[lane]) - whole(prod_ri[lane]) + half_prod[lane];
    end
    shift_grad <= shift_prod;
  end

  // ---------------------------------------------------------------------------
  // Step scaling and working read
  // ---------------------------------------------------------------------------
  tag_t                      tag_delta;
  delta_t      [PaLanes-1:0] delta_re;
  delta_t      [PaLanes-1:0] delta_im;
  work_group_t               work_old;

  assign work_group = tag_grad.group;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_delta <= '0;
    end else begin
      tag_delta <= tag_grad;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < PaLanes; lane++) begin
      delta_re[lane] <= grad_re[lane] >>> shift_grad[lane];
      delta_im[lane] <= grad_im[lane] >>> shift_grad[lane];
    end
    work_old <= work_read;
  end

  // ---------------------------------------------------------------------------
  // Accumulation
  // ---------------------------------------------------------------------------
  logic        [PaLanes-1:0] clamped;
  work_group_t               work_sum;

  always_comb begin
    for (int unsigned lane = 0; lane < PaLanes; lane++) begin
      logic clamped_re;
      logic clamped_im;
      {clamped_re, work_sum[lane].re} = accumulate(work_old[lane].re, delta_re[lane]);
      {clamped_im, work_sum[lane].im} = accumulate(work_old[lane].im, delta_im[lane]);
      clamped[lane]                   = clamped_re || clamped_im;
    end
  end

  // ---------------------------------------------------------------------------
  // Working and rounded writes
  // ---------------------------------------------------------------------------
  // Both writes leave from one register, so the sum reaches no slot of the
  // working array in the cycle of its carry chain.
  tag_t        tag_round;
  work_group_t work_new;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_round  <= '0;
      saturation <= 1'b0;
    end else begin
      tag_round  <= tag_delta;
      saturation <= tag_delta.valid && ((clamped & tag_delta.lanes) != '0);
    end
  end

  always_ff @(posedge clk) begin
    work_new <= work_sum;
  end

  assign work_write       = tag_round.valid;
  assign work_write_group = tag_round.group;
  assign work_lanes       = tag_round.lanes;
  assign work_data        = work_new;

  assign round_write      = tag_round.valid;
  assign round_group      = tag_round.group;
  assign round_lanes      = tag_round.lanes;

  always_comb begin
    for (int unsigned lane = 0; lane < PaLanes; lane++) begin
      round_data[lane] = round_work(work_new[lane]);
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic part_t multiply(input logic signed [ErrorWidth-1:0] value,
                                     input logic signed [BasisWidth-1:0] factor);
    part_t product;
    product.high = PartWidth'(value) * PartWidth'($signed(factor[BasisWidth-1:BasisLow]));
    product.low  = PartWidth'(value) * PartWidth'($signed({1'b0, factor[BasisLow-1:0]}));
    return product;
  endfunction

  function automatic delta_t whole(input part_t product);
    return (delta_t'(product.high) <<< BasisLow) + delta_t'(product.low);
  endfunction

  // floor(2^(d-1)), added a stage ahead of the shift by d
  function automatic delta_t rounding_half(input shift_amount_t shift);
    return (shift == '0) ? delta_t'(0) : delta_t'(1) <<< (shift - 1'b1);
  endfunction

  function automatic logic [WorkWidth:0] accumulate(input logic signed [WorkWidth-1:0] value,
                                                    input delta_t delta);
    sum_t sum;
    sum = sum_t'(value) + sum_t'(delta);
    // The sum leaves the working range exactly when its top two bits differ,
    // which is cheaper to find than a compare after the carry chain.
    if (sum[WorkWidth] != sum[WorkWidth-1]) begin
      return {1'b1, sum[WorkWidth], {(WorkWidth - 1) {!sum[WorkWidth]}}};
    end
    return {1'b0, sum[WorkWidth-1:0]};
  endfunction

endmodule
