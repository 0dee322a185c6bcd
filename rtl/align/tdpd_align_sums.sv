// =============================================================================
// tdpd_align_sums.sv : evaluate sums over the aligned block
// =============================================================================

module tdpd_align_sums
  import tdpd_pkg::*;
#(
    localparam int unsigned SumWidth = AlignSumWidth
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       clear,
    input  logic                       in_valid,
    input  logic                       observed,
    input  sample_t                    u,
    input  sample_t                    z,
    output logic                       busy,
    output logic        [SumWidth-1:0] err_energy,
    output logic        [SumWidth-1:0] ref_energy,
    output logic        [SumWidth-1:0] obs_energy,
    output logic signed [  SumWidth:0] cross_re,
    output logic signed [  SumWidth:0] cross_im
);

  localparam int unsigned DiffWidth = SampleWidth + 1;
  localparam int unsigned SquareWidth = 2 * DiffWidth;
  localparam int unsigned ProductWidth = 2 * SampleWidth;
  localparam int unsigned TermWidth = SquareWidth + 1;

  logic        [             3:0] valid;
  logic        [             2:0] counted;
  logic signed [   DiffWidth-1:0] diff_re;
  logic signed [   DiffWidth-1:0] diff_im;
  sample_t                        u_reg;
  sample_t                        z_reg;
  logic signed [ SquareWidth-1:0] square_err_re;
  logic signed [ SquareWidth-1:0] square_err_im;
  logic signed [ProductWidth-1:0] square_u_re;
  logic signed [ProductWidth-1:0] square_u_im;
  logic signed [ProductWidth-1:0] square_z_re;
  logic signed [ProductWidth-1:0] square_z_im;
  logic signed [ProductWidth-1:0] product_rr;
  logic signed [ProductWidth-1:0] product_ii;
  logic signed [ProductWidth-1:0] product_ir;
  logic signed [ProductWidth-1:0] product_ri;
  logic signed [   TermWidth-1:0] term_err;
  logic signed [   TermWidth-1:0] term_u;
  logic signed [   TermWidth-1:0] term_z;
  logic signed [   TermWidth-1:0] term_re;
  logic signed [   TermWidth-1:0] term_im;

  assign busy = (valid != '0);

  // tuples with observed low pass through without adding to any sum
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid   <= '0;
      counted <= '0;
    end else begin
      valid   <= {valid[2:0], in_valid};
      counted <= {counted[1:0], in_valid && observed};
    end
  end

  // differences
  always_ff @(posedge clk) begin
    diff_re <= DiffWidth'(u.i) - DiffWidth'(z.i);
    diff_im <= DiffWidth'(u.q) - DiffWidth'(z.q);
    u_reg   <= u;
    z_reg   <= z;
  end

  // squares and cross products
  always_ff @(posedge clk) begin
    square_err_re <= diff_re * diff_re;
    square_err_im <= diff_im * diff_im;
    square_u_re   <= u_reg.i * u_reg.i;
    square_u_im   <= u_reg.q * u_reg.q;
    square_z_re   <= z_reg.i * z_reg.i;
    square_z_im   <= z_reg.q * z_reg.q;
    product_rr    <= z_reg.i * u_reg.i;
    product_ii    <= z_reg.q * u_reg.q;
    product_ir    <= z_reg.q * u_reg.i;
    product_ri    <= z_reg.i * u_reg.q;
  end

  always_ff @(posedge clk) begin
    term_err <= TermWidth'(square_err_re) + TermWidth'(square_err_im);
    term_u   <= TermWidth'(square_u_re) + TermWidth'(square_u_im);
    term_z   <= TermWidth'(square_z_re) + TermWidth'(square_z_im);
    term_re  <= TermWidth'(product_rr) + TermWidth'(product_ii);
    term_im  <= TermWidth'(product_ir) - TermWidth'(product_ri);
  end

  // accumulators, busy for one more cycle while the last carry settles
  logic [SumWidth:0] cross_re_sum;
  logic [SumWidth:0] cross_im_sum;

  tdpd_align_accumulator #(
      .Width(SumWidth)
  ) u_err (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .enable(counted[2]),
      .addend(SumWidth'(unsigned'(term_err))),
      .sum   (err_energy)
  );

  tdpd_align_accumulator #(
      .Width(SumWidth)
  ) u_ref (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .enable(counted[2]),
      .addend(SumWidth'(unsigned'(term_u))),
      .sum   (ref_energy)
  );

  tdpd_align_accumulator #(
      .Width(SumWidth)
  ) u_obs (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .enable(counted[2]),
      .addend(SumWidth'(unsigned'(term_z))),
      .sum   (obs_energy)
  );

  tdpd_align_accumulator #(
      .Width(SumWidth + 1)
  ) u_cross_re (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .enable(counted[2]),
      .addend((SumWidth + 1)'(term_re)),
      .sum   (cross_re_sum)
  );

  tdpd_align_accumulator #(
      .Width(SumWidth + 1)
  ) u_cross_im (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (clear),
      .enable(counted[2]),
      .addend((SumWidth + 1)'(term_im)),
      .sum   (cross_im_sum)
  );

  assign cross_re = signed'(cross_re_sum);
  assign cross_im = signed'(cross_im_sum);

endmodule
