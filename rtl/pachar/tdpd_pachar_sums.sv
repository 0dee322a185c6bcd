// =============================================================================
// tdpd_pachar_sums.sv : block error and reference energies
// =============================================================================

module tdpd_pachar_sums
  import tdpd_pkg::*;
  import tdpd_pachar_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic                      error_valid,
    input  error_t                    error,
    input  sample_t                   z,
    output logic    [EnergyWidth-1:0] err_sum,
    output logic    [EnergyWidth-1:0] ref_sum
);

  localparam int unsigned SquareWidth = 2 * ErrorWidth;
  localparam int unsigned TermWidth = SquareWidth + 1;

  typedef logic [SquareWidth-1:0] square_t;
  typedef logic [TermWidth-1:0] term_t;

  // ---------------------------------------------------------------------------
  // Squares
  // ---------------------------------------------------------------------------
  logic    square_valid;
  square_t err_re;
  square_t err_im;
  square_t ref_re;
  square_t ref_im;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      square_valid <= 1'b0;
    end else begin
      square_valid <= error_valid;
    end
  end

  always_ff @(posedge clk) begin
    err_re <= SquareWidth'(error.re) * SquareWidth'(error.re);
    err_im <= SquareWidth'(error.im) * SquareWidth'(error.im);
    ref_re <= SquareWidth'(z.i) * SquareWidth'(z.i);
    ref_im <= SquareWidth'(z.q) * SquareWidth'(z.q);
  end

  // ---------------------------------------------------------------------------
  // Terms
  // ---------------------------------------------------------------------------
  term_t err_term;
  term_t ref_term;

  // A term outside a valid sample is zero, so the sums add every cycle and
  // carry no enable on their adders.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_term <= '0;
      ref_term <= '0;
    end else begin
      err_term <= square_valid ? term_t'(err_re) + term_t'(err_im) : '0;
      ref_term <= square_valid ? term_t'(ref_re) + term_t'(ref_im) : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Sums
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      err_sum <= '0;
      ref_sum <= '0;
    end else begin
      err_sum <= err_sum + EnergyWidth'(err_term);
      ref_sum <= ref_sum + EnergyWidth'(ref_term);
    end
  end

endmodule
