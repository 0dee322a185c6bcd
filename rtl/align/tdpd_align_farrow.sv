// =============================================================================
// tdpd_align_farrow.sv : 8-tap fractional-delay filter of the observation
// =============================================================================

module tdpd_align_farrow
  import tdpd_pkg::*;
#(
    parameter  int unsigned SideWidth = 1,
    localparam int unsigned Taps      = AlignTaps,
    localparam int unsigned TapWidth  = AlignTapWidth,
    localparam int unsigned OutWidth  = 18
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      clear,
    input  logic                                      shift,
    input  sample_t                                   obs,
    input  logic                                      issue,
    input  logic        [SideWidth-1:0]               issue_side,
    input  logic signed [     Taps-1:0][TapWidth-1:0] taps,
    output logic                                      out_valid,
    output logic        [SideWidth-1:0]               out_side,
    output logic signed [ OutWidth-1:0]               out_re,
    output logic signed [ OutWidth-1:0]               out_im
);

  localparam int unsigned ProductWidth = TapWidth + SampleWidth;
  localparam int unsigned SumWidth = ProductWidth + 3;
  localparam int unsigned Stages = 6;

  sample_t     [    Taps-1:0]                   window;
  logic signed [    Taps-1:0][ProductWidth-1:0] product_re;
  logic signed [    Taps-1:0][ProductWidth-1:0] product_im;
  logic signed [         3:0][    SumWidth-1:0] sum_4_re;
  logic signed [         3:0][    SumWidth-1:0] sum_4_im;
  logic signed [         1:0][    SumWidth-1:0] sum_2_re;
  logic signed [         1:0][    SumWidth-1:0] sum_2_im;
  logic signed [SumWidth-1:0]                   sum_re;
  logic signed [SumWidth-1:0]                   sum_im;
  logic        [  Stages-1:0]                   valid;
  logic        [  Stages-1:0][   SideWidth-1:0] side;

  function automatic logic signed [OutWidth-1:0] round_sat(input logic signed [SumWidth-1:0] value);
    localparam logic signed [SumWidth-1:0] Max = (1 <<< (OutWidth - 1)) - 1;
    localparam logic signed [SumWidth-1:0] Min = -(1 <<< (OutWidth - 1));
    logic signed [SumWidth-1:0] rounded;
    rounded = (value + (1 <<< 15)) >>> 16;
    if (rounded > Max) return Max[OutWidth-1:0];
    if (rounded < Min) return Min[OutWidth-1:0];
    return rounded[OutWidth-1:0];
  endfunction

  // sample window, newest in the top tap
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      window <= '0;
    end else if (shift) begin
      window[Taps-1] <= obs;
      for (int t = 0; t < Taps - 1; t++) begin
        window[t] <= window[t+1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid <= '0;
      side  <= '0;
    end else begin
      valid <= {valid[Stages-2:0], issue};
      side  <= {side[Stages-2:0], issue_side};
    end
  end

  // taps times samples
  always_ff @(posedge clk) begin
    for (int t = 0; t < Taps; t++) begin
      product_re[t] <= signed'(taps[t]) * window[t].i;
      product_im[t] <= signed'(taps[t]) * window[t].q;
    end
  end

  // adder tree
  always_ff @(posedge clk) begin
    for (int t = 0; t < 4; t++) begin
      sum_4_re[t] <= SumWidth'(signed'(product_re[2*t])) + SumWidth'(signed'(product_re[2*t+1]));
      sum_4_im[t] <= SumWidth'(signed'(product_im[2*t])) + SumWidth'(signed'(product_im[2*t+1]));
    end
    for (int t = 0; t < 2; t++) begin
      sum_2_re[t] <= signed'(sum_4_re[2*t]) + signed'(sum_4_re[2*t+1]);
      sum_2_im[t] <= signed'(sum_4_im[2*t]) + signed'(sum_4_im[2*t+1]);
    end
    sum_re <= signed'(sum_2_re[0]) + signed'(sum_2_re[1]);
    sum_im <= signed'(sum_2_im[0]) + signed'(sum_2_im[1]);
    out_re <= round_sat(sum_re);
    out_im <= round_sat(sum_im);
  end

  assign out_valid = valid[Stages-1];
  assign out_side  = side[Stages-1];

endmodule
