// =============================================================================
// tdpd_sup_log.sv : pipelined log2 of a 48-bit energy sum
// =============================================================================

module tdpd_sup_log #(
    parameter  int unsigned SumWidth = 48,
    localparam int unsigned LogWidth = $clog2(SumWidth) + 16
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [SumWidth-1:0] sum,
    output logic [LogWidth-1:0] log2_sum,
    output logic                zero
);

  localparam int unsigned ExpWidth = $clog2(SumWidth);
  localparam int unsigned IndexBits = 8;
  localparam int unsigned FracBits = 8;
  localparam int unsigned ValueFrac = 16;
  localparam int unsigned SlopeWidth = 9;
  localparam int unsigned MantBits = IndexBits + FracBits;

  // ---------------------------------------------------------------------------
  // Stage 1: leading-zero count
  // ---------------------------------------------------------------------------
  logic [SumWidth-1:0] sum_q;
  logic [ExpWidth-1:0] lead_d;
  logic                zero_d;

  always_comb begin
    lead_d = '0;
    zero_d = 1'b1;
    for (int b = 0; b < SumWidth; b++) begin
      if (sum[b]) begin
        lead_d = ExpWidth'(SumWidth - 1 - b);
        zero_d = 1'b0;
      end
    end
  end

  logic [ExpWidth-1:0] lead_q;
  logic                zero1_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_q   <= '0;
      lead_q  <= '0;
      zero1_q <= 1'b1;
    end else begin
      sum_q   <= sum;
      lead_q  <= lead_d;
      zero1_q <= zero_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: normalize
  // ---------------------------------------------------------------------------
  logic [SumWidth-1:0] norm_d;
  logic [MantBits-1:0] mant_q;
  logic [ExpWidth-1:0] exp2_q;
  logic                zero2_q;

  assign norm_d = sum_q << lead_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mant_q  <= '0;
      exp2_q  <= '0;
      zero2_q <= 1'b1;
    end else begin
      mant_q  <= norm_d[SumWidth-2-:MantBits];
      exp2_q  <= ExpWidth'(SumWidth - 1) - lead_q;
      zero2_q <= zero1_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: table
  // ---------------------------------------------------------------------------
  logic [ ValueFrac-1:0] value_d;
  logic [SlopeWidth-1:0] slope_d;

  tdpd_sup_log_table u_table (
      .index(mant_q[MantBits-1-:IndexBits]),
      .value(value_d),
      .slope(slope_d)
  );

  logic [ ValueFrac-1:0] value_q;
  logic [SlopeWidth-1:0] slope_q;
  logic [  FracBits-1:0] frac_q;
  logic [  ExpWidth-1:0] exp3_q;
  logic                  zero3_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      value_q <= '0;
      slope_q <= '0;
      frac_q  <= '0;
      exp3_q  <= '0;
      zero3_q <= 1'b1;
    end else begin
      value_q <= value_d;
      slope_q <= slope_d;
      frac_q  <= mant_q[FracBits-1:0];
      exp3_q  <= exp2_q;
      zero3_q <= zero2_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: interpolation and sum
  // ---------------------------------------------------------------------------
  localparam int unsigned ProdWidth = SlopeWidth + FracBits;

  logic [ProdWidth-1:0] prod;

  assign prod = ProdWidth'(slope_q) * ProdWidth'(frac_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log2_sum <= '0;
      zero     <= 1'b1;
    end else begin
      log2_sum <= {exp3_q, value_q} + LogWidth'(prod[ProdWidth-1:FracBits]);
      zero     <= zero3_q;
    end
  end

  logic unused;
  assign unused = ^{norm_d[SumWidth-1], norm_d[SumWidth-2-MantBits:0], prod[FracBits-1:0]};

endmodule
