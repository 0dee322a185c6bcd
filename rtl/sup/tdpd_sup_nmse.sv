// =============================================================================
// tdpd_sup_nmse.sv : NMSE in dB from two energy sums
// =============================================================================

module tdpd_sup_nmse
  import tdpd_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start,
    input  logic        [47:0] err_energy,
    input  logic        [47:0] ref_energy,
    output logic               valid,
    output logic signed [15:0] nmse
);

  localparam int unsigned SumWidth = 48;
  localparam int unsigned LogWidth = $clog2(SumWidth) + 16;
  localparam int unsigned DiffWidth = LogWidth + 1;
  localparam int unsigned ConstWidth = 19;
  localparam int unsigned ProdWidth = DiffWidth + ConstWidth;
  localparam int unsigned Shift = 24;
  localparam int unsigned Latency = 8;

  // 10 log10(2) with 16 fraction bits
  localparam logic signed [ConstWidth-1:0] DbPerOctave = 19'sd197283;

  localparam logic signed [15:0] NmseMax = 16'sh7FFF;
  localparam logic signed [15:0] NmseMin = -16'sh8000;

  // ---------------------------------------------------------------------------
  // Log2 of both sums
  // ---------------------------------------------------------------------------
  logic [LogWidth-1:0] log_err;
  logic [LogWidth-1:0] log_ref;
  logic                err_zero;
  logic                ref_zero;

  tdpd_sup_log #(
      .SumWidth(SumWidth)
  ) u_log_err (
      .clk     (clk),
      .rst_n   (rst_n),
      .sum     (err_energy),
      .log2_sum(log_err),
      .zero    (err_zero)
  );

  tdpd_sup_log #(
      .SumWidth(SumWidth)
  ) u_log_ref (
      .clk     (clk),
      .rst_n   (rst_n),
      .sum     (ref_energy),
      .log2_sum(log_ref),
      .zero    (ref_zero)
  );

  // ---------------------------------------------------------------------------
  // Difference
  // ---------------------------------------------------------------------------
  logic signed [DiffWidth-1:0] diff_q;
  logic                        err_zero_q;
  logic                        ref_zero_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      diff_q     <= '0;
      err_zero_q <= 1'b0;
      ref_zero_q <= 1'b0;
    end else begin
      diff_q     <= $signed({1'b0, log_err}) - $signed({1'b0, log_ref});
      err_zero_q <= err_zero;
      ref_zero_q <= ref_zero;
    end
  end

  // ---------------------------------------------------------------------------
  // Scale to dB
  // ---------------------------------------------------------------------------
  // The constant is split at bit 9 and its two partial products are summed a
  // cycle later, to keep each carry chain short.
  localparam int unsigned SplitBit = 9;
  localparam int unsigned PartWidth = DiffWidth + ConstWidth - SplitBit;
  localparam logic signed [ConstWidth-1:0] DbHigh = DbPerOctave >>> SplitBit;
  localparam logic signed [ConstWidth-1:0] DbLow = DbPerOctave - (DbHigh <<< SplitBit);

  logic signed [PartWidth-1:0] part_high_q;
  logic signed [PartWidth-1:0] part_low_q;
  logic                        err_zero2_q;
  logic                        ref_zero2_q;
  logic signed [ProdWidth-1:0] prod_q;
  logic                        err_zero3_q;
  logic                        ref_zero3_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_high_q <= '0;
      part_low_q  <= '0;
      err_zero2_q <= 1'b0;
      ref_zero2_q <= 1'b0;
      prod_q      <= '0;
      err_zero3_q <= 1'b0;
      ref_zero3_q <= 1'b0;
    end else begin
      part_high_q <= PartWidth'(diff_q) * PartWidth'(DbHigh);
      part_low_q  <= PartWidth'(diff_q) * PartWidth'(DbLow);
      err_zero2_q <= err_zero_q;
      ref_zero2_q <= ref_zero_q;
      prod_q      <= (ProdWidth'(part_high_q) <<< SplitBit) + ProdWidth'(part_low_q);
      err_zero3_q <= err_zero2_q;
      ref_zero3_q <= ref_zero2_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Round and saturate
  // ---------------------------------------------------------------------------
  logic signed [ProdWidth-1:0] rounded;
  logic signed [ProdWidth-Shift-1:0] db;

  assign rounded = prod_q + ProdWidth'(1 << (Shift - 1));
  assign db      = rounded[ProdWidth-1:Shift];

  logic unused;
  assign unused = ^rounded[Shift-1:0];

  logic [Latency-1:0] valid_q;

  // the result holds until the next one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nmse <= NmseMax;
    end else if (!valid_q[Latency-2]) begin
      nmse <= nmse;
    end else if (ref_zero3_q) begin
      nmse <= NmseMax;
    end else if (err_zero3_q) begin
      nmse <= NmseMin;
    end else if (db > (ProdWidth - Shift)'(NmseMax)) begin
      nmse <= NmseMax;
    end else if (db < (ProdWidth - Shift)'(NmseMin)) begin
      nmse <= NmseMin;
    end else begin
      nmse <= db[15:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Valid
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], start};
    end
  end

  assign valid = valid_q[Latency-1];

endmodule
