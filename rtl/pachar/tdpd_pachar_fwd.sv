// =============================================================================
// tdpd_pachar_fwd.sv : model output lanes and error
// =============================================================================

module tdpd_pachar_fwd
  import tdpd_pkg::*;
  import tdpd_pachar_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          issue,
    input  logic                          first,
    input  logic                          last,
    input  logic         [GroupWidth-1:0] group,
    input  logic         [   PaLanes-1:0] enabled,
    input  coef_group_t                   coef,
    input  basis_group_t                  basis,
    input  sample_t                       z,
    input  logic                          observed,
    output logic                          error_valid,
    output error_t                        error,
    output sample_t                       error_z
);

  localparam int unsigned ProdWidth = CoefWidth + BasisWidth;
  localparam int unsigned LaneWidth = ProdWidth + 1 + MaxShift;
  localparam int unsigned SplitBits = 24;
  localparam int unsigned HighWidth = LaneWidth - SplitBits;
  localparam int unsigned DiffWidth = AccWidth + 1;
  localparam int unsigned ErrorShift = 17;

  typedef logic signed [ProdWidth-1:0] prod_t;
  typedef logic signed [LaneWidth-1:0] lane_t;
  typedef logic signed [AccWidth-1:0] acc_t;
  typedef logic signed [DiffWidth-1:0] diff_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
  } tag_t;

  // ---------------------------------------------------------------------------
  // Operands
  // ---------------------------------------------------------------------------
  tag_t                       tag_op;
  coef_group_t                coef_op;
  basis_group_t               basis_op;
  shift_t       [PaLanes-1:0] shift_op;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_op <= '0;
    end else begin
      tag_op <= '{valid: issue, first: first, last: last};
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < PaLanes; lane++) begin
      coef_op[lane]  <= enabled[lane] ? coef[lane] : '0;
      basis_op[lane] <= basis[lane];
      shift_op[lane] <= ShiftTable[{group, LaneWidthBits'(lane)}];
    end
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  tag_t                 tag_prod;
  prod_t  [PaLanes-1:0] prod_rr;
  prod_t  [PaLanes-1:0] prod_ii;
  prod_t  [PaLanes-1:0] prod_ri;
  prod_t  [PaLanes-1:0] prod_ir;
  shift_t [PaLanes-1:0] shift_prod;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_prod <= '0;
    end else begin
      tag_prod <= tag_op;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < PaLanes; lane++) begin
      prod_rr[lane] <= prod_t'(coef_op[lane].re) * prod_t'(basis_op[lane].re);
      prod_ii[lane] <= prod_t'(coef_op[lane].im) * prod_t'(basis_op[lane].im);
      prod_ri[lane] <= prod_t'(coef_op[lane].re) * prod_t'(basis_op[lane].im);
      prod_ir[lane] <= prod_t'(coef_op[lane].im) * prod_t'(basis_op[lane].re);
    end
    shift_prod <= shift_op;
  end

  // ---------------------------------------------------------------------------
  // Products scaled by 2^s_p
  // ---------------------------------------------------------------------------
  tag_t                tag_lane;
  lane_t [PaLanes-1:0] lane_rr;
  lane_t [PaLanes-1:0] lane_ii;
  lane_t [PaLanes-1:0] lane_ri;
  lane_t [PaLanes-1:0] lane_ir;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_lane <= '0;
    end else begin
      tag_lane <= tag_prod;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < PaLanes; lane++) begin
      lane_rr[lane] <= lane_t'(prod_rr[lane]) <<< shift_prod[lane];
      lane_ii[lane] <= lane_t'(prod_ii[lane]) <<< shift_prod[lane];
      lane_ri[lane] <= lane_t'(prod_ri[lane]) <<< shift_prod[lane];
      lane_ir[lane] <= lane_t'(prod_ir[lane]) <<< shift_prod[lane];
    end
  end

  // ---------------------------------------------------------------------------
  // Lane sum tree
  // ---------------------------------------------------------------------------
  // The tree adds the low 24 bits and the signed high bits of the scaled
  // products apart, so no carry crosses the split before the accumulator. A
  // sum is its high part times 2^24 plus its low part, and both parts are
  // signed because the real sums subtract.
  typedef struct packed {
    logic signed [HighWidth+4:0] high;
    logic signed [SplitBits+4:0] low;
  } part_t;

  function automatic part_t split(input lane_t value);
    part_t part;
    part.high = (HighWidth + 5)'($signed(value[LaneWidth-1:SplitBits]));
    part.low  = (SplitBits + 5)'($signed({1'b0, value[SplitBits-1:0]}));
    return part;
  endfunction

  // a plus b, plus or minus c plus d
  function automatic part_t combine(input part_t a, input part_t b, input part_t c, input part_t d,
                                    input logic subtract);
    part_t part;
    if (subtract) begin
      part.high = a.high + b.high - c.high - d.high;
      part.low  = a.low + b.low - c.low - d.low;
    end else begin
      part.high = a.high + b.high + c.high + d.high;
      part.low  = a.low + b.low + c.low + d.low;
    end
    return part;
  endfunction

  function automatic part_t add(input part_t left, input part_t right);
    part_t part;
    part.high = left.high + right.high;
    part.low  = left.low + right.low;
    return part;
  endfunction

  function automatic acc_t whole(input part_t part);
    return (acc_t'(part.high) <<< SplitBits) + acc_t'(part.low);
  endfunction

  tag_t        tag_quad;
  tag_t        tag_pair;
  tag_t        tag_sum;
  part_t [3:0] quad_re;
  part_t [3:0] quad_im;
  part_t [1:0] pair_re;
  part_t [1:0] pair_im;
  part_t       sum_re;
  part_t       sum_im;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_quad <= '0;
      tag_pair <= '0;
      tag_sum  <= '0;
    end else begin
      tag_quad <= tag_lane;
      tag_pair <= tag_quad;
      tag_sum  <= tag_pair;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < 4; index++) begin
      quad_re[index] <= combine(
          split(
              lane_rr[2*index]
          ),
          split(
              lane_rr[2*index+1]
          ),
          split(
              lane_ii[2*index]
          ),
          split(
              lane_ii[2*index+1]
          ),
          1'b1
      );
      quad_im[index] <= combine(
          split(
              lane_ri[2*index]
          ),
          split(
              lane_ri[2*index+1]
          ),
          split(
              lane_ir[2*index]
          ),
          split(
              lane_ir[2*index+1]
          ),
          1'b0
      );
    end
    for (int unsigned index = 0; index < 2; index++) begin
      pair_re[index] <= add(quad_re[2*index], quad_re[2*index+1]);
      pair_im[index] <= add(quad_im[2*index], quad_im[2*index+1]);
    end
    sum_re <= add(pair_re[0], pair_re[1]);
    sum_im <= add(pair_im[0], pair_im[1]);
  end

  // ---------------------------------------------------------------------------
  // Accumulator
  // ---------------------------------------------------------------------------
  acc_t acc_re;
  acc_t acc_im;
  logic acc_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_done <= 1'b0;
    end else begin
      acc_done <= tag_sum.valid && tag_sum.last;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_sum.valid) begin
      acc_re <= (tag_sum.first ? acc_t'(0) : acc_re) + whole(sum_re);
      acc_im <= (tag_sum.first ? acc_t'(0) : acc_im) + whole(sum_im);
    end
  end

  // ---------------------------------------------------------------------------
  // Error
  // ---------------------------------------------------------------------------
  // e leaves nine cycles after the issue of the last group of a sample.
  logic  diff_valid;
  diff_t diff_re;
  diff_t diff_im;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      diff_valid  <= 1'b0;
      error_valid <= 1'b0;
    end else begin
      diff_valid  <= acc_done;
      error_valid <= diff_valid;
    end
  end

  // e and its z hold until the next sample, because the update lanes read them
  sample_t diff_z;
  logic    diff_observed;

  always_ff @(posedge clk) begin
    if (acc_done) begin
      diff_re       <= scale_sample(z.i) - diff_t'(acc_re);
      diff_im       <= scale_sample(z.q) - diff_t'(acc_im);
      diff_z        <= z;
      diff_observed <= observed;
    end
    if (diff_valid) begin
      if (diff_observed) begin
        error.re <= saturate_error(diff_re);
        error.im <= saturate_error(diff_im);
        error_z  <= diff_z;
      end else begin
        error   <= '0;
        error_z <= '0;
      end
    end
  end

  // 2^17 z + 2^16
  function automatic diff_t scale_sample(input logic signed [SampleWidth-1:0] value);
    return diff_t'($signed({value, 1'b1, (ErrorShift - 1)'(0)}));
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [ErrorWidth-1:0] saturate_error(input diff_t value);
    logic signed [DiffWidth-ErrorShift-1:0] shifted;
    shifted = value[DiffWidth-1:ErrorShift];
    if (shifted > (DiffWidth - ErrorShift)'((1 << (ErrorWidth - 1)) - 1)) begin
      return {1'b0, {(ErrorWidth - 1) {1'b1}}};
    end
    if (shifted < -(DiffWidth - ErrorShift)'(1 << (ErrorWidth - 1))) begin
      return {1'b1, (ErrorWidth - 1)'(0)};
    end
    return shifted[ErrorWidth-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
