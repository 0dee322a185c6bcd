// =============================================================================
// tdpd_pachar_input.sv : tuple buffer, power rows and basis row
// =============================================================================

module tdpd_pachar_input
  import tdpd_pkg::*;
  import tdpd_pachar_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       flush,
    input  logic       take,
    input  sample_t    take_y,
    input  sample_t    take_z,
    input  logic       take_observed,
    input  logic       consume,
    output logic       row_valid,
    output basis_row_t row,
    output sample_t    row_z,
    output logic       row_observed
);

  // take to row: hold register, eight table stages, product, rounding
  localparam int unsigned RowLatency = 10;
  localparam int unsigned CountWidth = $clog2(RowLatency + 1);
  localparam int unsigned ScaledWidth = SampleWidth + PowWidth + 1;
  localparam int unsigned RoundShift = PowWidth - 3;

  typedef logic signed [ScaledWidth-1:0] scaled_t;

  // ---------------------------------------------------------------------------
  // Hold register
  // ---------------------------------------------------------------------------
  sample_t                  hold_y;
  sample_t                  hold_z;
  logic                     hold_observed;
  logic    [CountWidth-1:0] count;

  always_ff @(posedge clk) begin
    if (take) begin
      hold_y        <= take_y;
      hold_z        <= take_z;
      hold_observed <= take_observed;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      count     <= '0;
      row_valid <= 1'b0;
    end else if (take) begin
      count     <= CountWidth'(RowLatency);
      row_valid <= 1'b0;
    end else begin
      if (count != '0) begin
        count <= count - 1'b1;
      end
      if (count == CountWidth'(1)) begin
        row_valid <= 1'b1;
      end else if (consume) begin
        row_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Power rows
  // ---------------------------------------------------------------------------
  logic [PowOrders:1][PowWidth-1:0] pow;

  tdpd_pow #(
      .Orders(PowOrders)
  ) u_pow (
      .clk   (clk),
      .enable(1'b1),
      .sample(hold_y),
      .pow   (pow)
  );

  // ---------------------------------------------------------------------------
  // Basis products
  // ---------------------------------------------------------------------------
  scaled_t [PowOrders:1] product_re;
  scaled_t [PowOrders:1] product_im;

  always_ff @(posedge clk) begin
    for (int unsigned p = 1; p <= PowOrders; p++) begin
      product_re[p] <= scaled_t'(hold_y.i) * scaled_t'({1'b0, pow[p]});
      product_im[p] <= scaled_t'(hold_y.q) * scaled_t'({1'b0, pow[p]});
    end
  end

  // ---------------------------------------------------------------------------
  // Rounding
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    row[0].re <= BasisWidth'({hold_y.i, 2'b00});
    row[0].im <= BasisWidth'({hold_y.q, 2'b00});
    for (int unsigned p = 1; p <= PowOrders; p++) begin
      row[p].re <= round_basis(product_re[p]);
      row[p].im <= round_basis(product_im[p]);
    end
    row_z        <= hold_z;
    row_observed <= hold_observed;
  end

  // the rounded value stays inside 18 bits because T_p is at most 2^17
  function automatic logic signed [BasisWidth-1:0] round_basis(input scaled_t value);
    /* verilator lint_off UNUSEDSIGNAL */
    scaled_t sum;
    /* verilator lint_on UNUSEDSIGNAL */
    sum = value + scaled_t'(1 << (RoundShift - 1));
    return sum[RoundShift+:BasisWidth];
  endfunction

endmodule
