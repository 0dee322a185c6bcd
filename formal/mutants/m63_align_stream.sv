// =============================================================================
// m63_align_stream.sv : y interpolator outputs as the stream uses them
// =============================================================================

// The stream takes only the samples of the y interpolator and leaves its
// valid and side outputs open, so the wrapper shows just those samples with
// the issue input tied as the original (0) or the mutant (1) ties it.
module m63_y_farrow
  import tdpd_pkg::*;
#(
    parameter bit Issue = 1'b0
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  clear,
    input  logic                                                  shift,
    input  sample_t                                               obs,
    input  logic signed [AlignTaps-1:0][AlignTapWidth-1:0]        taps,
    output logic signed [         17:0]                           out_re,
    output logic signed [         17:0]                           out_im
);

  logic valid_open;
  logic side_open;

  tdpd_align_farrow #(
      .SideWidth(1)
  ) u_farrow (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .shift     (shift),
      .obs       (obs),
      .issue     (Issue),
      .issue_side(1'b0),
      .taps      (taps),
      .out_valid (valid_open),
      .out_side  (side_open),
      .out_re    (out_re),
      .out_im    (out_im)
  );

endmodule
