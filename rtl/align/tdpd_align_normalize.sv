// =============================================================================
// tdpd_align_normalize.sv : complex normalization of the aligned observation
// =============================================================================

module tdpd_align_normalize
  import tdpd_pkg::*;
#(
    parameter  int unsigned SideWidth = 1,
    localparam int unsigned InWidth   = 18
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,
    input  logic                        in_valid,
    input  logic        [SideWidth-1:0] in_side,
    input  logic signed [  InWidth-1:0] in_re,
    input  logic signed [  InWidth-1:0] in_im,
    input  coef_t                       factor,
    output logic                        out_valid,
    output logic        [SideWidth-1:0] out_side,
    output sample_t                     out
);

  localparam int unsigned ProductWidth = InWidth + CoefWidth;
  localparam int unsigned SumWidth = ProductWidth + 1;
  localparam int unsigned Stages = 3;

  logic signed [ProductWidth-1:0]                product_rr;
  logic signed [ProductWidth-1:0]                product_ii;
  logic signed [ProductWidth-1:0]                product_ri;
  logic signed [ProductWidth-1:0]                product_ir;
  logic signed [    SumWidth-1:0]                sum_re;
  logic signed [    SumWidth-1:0]                sum_im;
  logic        [      Stages-1:0]                valid;
  logic        [      Stages-1:0][SideWidth-1:0] side;

  function automatic logic signed [SampleWidth-1:0] round_sat(
      input logic signed [SumWidth-1:0] value);
    localparam logic signed [SumWidth-1:0] Max = (1 <<< (SampleWidth - 1)) - 1;
    localparam logic signed [SumWidth-1:0] Min = -(1 <<< (SampleWidth - 1));
    logic signed [SumWidth-1:0] rounded;
    rounded = (value + (1 <<< (CoefFrac - 1))) >>> CoefFrac;
    if (rounded > Max) return Max[SampleWidth-1:0];
    if (rounded < Min) return Min[SampleWidth-1:0];
    return rounded[SampleWidth-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid <= '0;
      side  <= '0;
    end else begin
      valid <= {valid[Stages-2:0], in_valid};
      side  <= {side[Stages-2:0], in_side};
    end
  end

  always_ff @(posedge clk) begin
    product_rr <= in_re * factor.re;
    product_ii <= in_im * factor.im;
    product_ri <= in_re * factor.im;
    product_ir <= in_im * factor.re;
    sum_re     <= SumWidth'(product_rr) - SumWidth'(product_ii);
    sum_im     <= SumWidth'(product_ri) + SumWidth'(product_ir);
    out.i      <= round_sat(sum_re);
    out.q      <= round_sat(sum_im);
  end

  assign out_valid = valid[Stages-1];
  assign out_side  = side[Stages-1];

endmodule
