// =============================================================================
// tdpd_stat_bfly.sv : FFT butterfly with window, pipelined
// =============================================================================

module tdpd_stat_bfly
  import tdpd_stat_pkg::*;
#(
    parameter int unsigned TagWidth = 11
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                in_valid,
    input  logic                in_window,
    input  fft_t                in_a,
    input  fft_t                in_b,
    input  logic [        15:0] in_window_a,
    input  logic [        15:0] in_window_b,
    input  logic [ FftBits-2:0] in_twiddle,
    input  logic [TagWidth-1:0] in_tag,
    output logic                out_valid,
    output fft_t                out_a,
    output fft_t                out_b,
    output logic [TagWidth-1:0] out_tag
);

  localparam int unsigned Stages = 6;
  localparam int unsigned WindowProduct = FftWidth + 17;
  localparam int unsigned DiffWidth = FftWidth + 1;
  localparam int unsigned ProductWidth = DiffWidth + TwiddleWidth;
  localparam int unsigned RotateWidth = ProductWidth + 1;

  // ---------------------------------------------------------------------------
  // Control pipeline
  // ---------------------------------------------------------------------------
  logic [Stages-1:0]               valid_q;
  logic [Stages-1:0][TagWidth-1:0] tag_q;
  logic                            window_q;
  logic [       1:0][ FftBits-2:0] twiddle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_q     <= {tag_q[Stages-2:0], in_tag};
    window_q  <= in_window;
    twiddle_q <= {twiddle_q[0], in_twiddle};
  end

  // ---------------------------------------------------------------------------
  // Window products
  // ---------------------------------------------------------------------------
  // Each product is kept as two partial products over the high and low bytes
  // of the window, which the rounding stage adds.
  localparam int unsigned WindowLow = 8;
  localparam int unsigned WindowPart = FftWidth + 16 - WindowLow + 1;

  typedef struct packed {
    logic signed [WindowPart-1:0] high;
    logic signed [WindowPart-1:0] low;
  } window_part_t;

  function automatic window_part_t window_multiply(input logic signed [FftWidth-1:0] value,
                                                   input logic [15:0] window);
    window_part_t product;
    product.high = WindowPart'(value) * $signed({1'b0, window[15:WindowLow]});
    product.low  = WindowPart'(value) * $signed({1'b0, window[WindowLow-1:0]});
    return product;
  endfunction

  window_part_t win_a_re_q;
  window_part_t win_a_im_q;
  window_part_t win_b_re_q;
  window_part_t win_b_im_q;
  fft_t         pass_a_q;
  fft_t         pass_b_q;

  always_ff @(posedge clk) begin
    win_a_re_q <= window_multiply(in_a.re, in_window_a);
    win_a_im_q <= window_multiply(in_a.im, in_window_a);
    win_b_re_q <= window_multiply(in_b.re, in_window_b);
    win_b_im_q <= window_multiply(in_b.im, in_window_b);
    pass_a_q   <= in_a;
    pass_b_q   <= in_b;
  end

  // ---------------------------------------------------------------------------
  // Window rounding or pass
  // ---------------------------------------------------------------------------
  localparam logic signed [WindowProduct-1:0] WindowHalf = WindowProduct'(1 << 13);

  function automatic logic signed [FftWidth-1:0] window_round(input window_part_t product);
    logic signed [WindowProduct-1:0] sum;
    sum = (WindowProduct'(product.high) <<< WindowLow) + WindowProduct'(product.low) + WindowHalf;
    return FftWidth'(sum >>> 14);
  endfunction

  fft_t a_q;
  fft_t b_q;

  always_ff @(posedge clk) begin
    if (window_q) begin
      a_q.re <= window_round(win_a_re_q);
      a_q.im <= window_round(win_a_im_q);
      b_q.re <= window_round(win_b_re_q);
      b_q.im <= window_round(win_b_im_q);
    end else begin
      a_q <= pass_a_q;
      b_q <= pass_b_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Sum, difference and twiddle
  // ---------------------------------------------------------------------------
  logic signed [   DiffWidth-1:0] sum_re_q;
  logic signed [   DiffWidth-1:0] sum_im_q;
  logic signed [   DiffWidth-1:0] diff_re_q;
  logic signed [   DiffWidth-1:0] diff_im_q;
  logic signed [TwiddleWidth-1:0] cos_q;
  logic signed [TwiddleWidth-1:0] sin_q;
  logic        [            35:0] twiddle;

  assign twiddle = tdpd_stat_tables::fft_twiddle(twiddle_q[1]);

  always_ff @(posedge clk) begin
    sum_re_q  <= DiffWidth'(a_q.re) + DiffWidth'(b_q.re);
    sum_im_q  <= DiffWidth'(a_q.im) + DiffWidth'(b_q.im);
    diff_re_q <= DiffWidth'(a_q.re) - DiffWidth'(b_q.re);
    diff_im_q <= DiffWidth'(a_q.im) - DiffWidth'(b_q.im);
    cos_q     <= twiddle[35:18];
    sin_q     <= twiddle[17:0];
  end

  // ---------------------------------------------------------------------------
  // Rotation products
  // ---------------------------------------------------------------------------
  // Each product is formed as two partial products over the high and low
  // halves of the twiddle and summed with the rotation, to keep the carry
  // chains of the multiply stage short.
  localparam int unsigned TwiddleLow = TwiddleWidth / 2;
  localparam int unsigned PartWidth = DiffWidth + TwiddleWidth - TwiddleLow;

  typedef struct packed {
    logic signed [PartWidth-1:0] high;
    logic signed [PartWidth-1:0] low;
  } partial_t;

  function automatic partial_t multiply(input logic signed [DiffWidth-1:0] value,
                                        input logic signed [TwiddleWidth-1:0] factor);
    partial_t product;
    product.high = PartWidth'(value) * PartWidth'($signed(factor[TwiddleWidth-1:TwiddleLow]));
    product.low  = PartWidth'(value) * PartWidth'($signed({1'b0, factor[TwiddleLow-1:0]}));
    return product;
  endfunction

  function automatic logic signed [RotateWidth-1:0] whole(input partial_t product);
    return (RotateWidth'(product.high) <<< TwiddleLow) + RotateWidth'(product.low);
  endfunction

  partial_t                    re_cos_q;
  partial_t                    im_sin_q;
  partial_t                    im_cos_q;
  partial_t                    re_sin_q;
  logic signed [DiffWidth-1:0] sum_re_d;
  logic signed [DiffWidth-1:0] sum_im_d;

  always_ff @(posedge clk) begin
    re_cos_q <= multiply(diff_re_q, cos_q);
    im_sin_q <= multiply(diff_im_q, sin_q);
    im_cos_q <= multiply(diff_im_q, cos_q);
    re_sin_q <= multiply(diff_re_q, sin_q);
    sum_re_d <= sum_re_q;
    sum_im_d <= sum_im_q;
  end

  // ---------------------------------------------------------------------------
  // Rotation sums
  // ---------------------------------------------------------------------------
  logic signed [RotateWidth-1:0] rot_re_q;
  logic signed [RotateWidth-1:0] rot_im_q;
  logic signed [  DiffWidth-1:0] sum_re_e;
  logic signed [  DiffWidth-1:0] sum_im_e;

  always_ff @(posedge clk) begin
    rot_re_q <= whole(re_cos_q) + whole(im_sin_q);
    rot_im_q <= whole(im_cos_q) - whole(re_sin_q);
    sum_re_e <= sum_re_d;
    sum_im_e <= sum_im_d;
  end

  // ---------------------------------------------------------------------------
  // Rounding
  // ---------------------------------------------------------------------------
  localparam logic signed [RotateWidth-1:0] RotateHalf = RotateWidth'(1 << 16);
  localparam logic signed [DiffWidth-1:0] SumHalf = DiffWidth'(1);

  function automatic logic signed [FftWidth-1:0] rotate_round(
      input logic signed [RotateWidth-1:0] value);
    return FftWidth'((value + RotateHalf) >>> 17);
  endfunction

  function automatic logic signed [FftWidth-1:0] sum_round(
      input logic signed [DiffWidth-1:0] value);
    return FftWidth'((value + SumHalf) >>> 1);
  endfunction

  always_ff @(posedge clk) begin
    out_a.re <= sum_round(sum_re_e);
    out_a.im <= sum_round(sum_im_e);
    out_b.re <= rotate_round(rot_re_q);
    out_b.im <= rotate_round(rot_im_q);
  end

  assign out_valid = valid_q[Stages-1];
  assign out_tag   = tag_q[Stages-1];

endmodule
