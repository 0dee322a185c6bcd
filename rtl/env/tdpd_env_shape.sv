// =============================================================================
// tdpd_env_shape.sv : piecewise-linear shaping of the magnitude
// =============================================================================

module tdpd_env_shape
  import tdpd_pkg::*;
  import tdpd_env_pkg::*;
(
    input  logic                                  clk,
    input  logic        [Lanes-1:0][MagWidth-1:0] magnitude,
    input  shape_bank_t [Banks-1:0]               tables,
    input  logic                                  bank,
    output shaped_t     [Lanes-1:0]               shaped
);

  localparam int unsigned ProductWidth = EnvCodeWidth + FractionWidth + 1;

  typedef logic signed [ProductWidth-1:0] product_t;

  // ---------------------------------------------------------------------------
  // Table read
  // ---------------------------------------------------------------------------
  // A magnitude of one or more reads the end of the last segment.
  logic     [Lanes-1:0][  SegmentBits-1:0] segment;
  logic     [Lanes-1:0][FractionWidth-1:0] fraction;
  segment_t [Lanes-1:0]                    entry_q;
  logic     [Lanes-1:0][FractionWidth-1:0] fraction_q;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      if (magnitude[l][MagFrac]) begin
        segment[l]  = '1;
        fraction[l] = FractionWidth'(1) << SegmentFrac;
      end else begin
        segment[l]  = magnitude[l][MagFrac-1-:SegmentBits];
        fraction[l] = FractionWidth'(magnitude[l][SegmentFrac-1:0]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      entry_q[l]    <= tables[bank][segment[l]];
      fraction_q[l] <= fraction[l];
    end
  end

  // ---------------------------------------------------------------------------
  // Slope product
  // ---------------------------------------------------------------------------
  logic     [Lanes-1:0][EnvCodeWidth-1:0] value_q;

  // the product bits below 2^8 are dropped by the floor
  /* verilator lint_off UNUSEDSIGNAL */
  product_t [Lanes-1:0]                   product_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      value_q[l]   <= entry_q[l].value;
      product_q[l] <= ProductWidth'(entry_q[l].slope) * $signed({1'b0, fraction_q[l]});
    end
  end

  // ---------------------------------------------------------------------------
  // Shaped envelope in 1/16 code
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      shaped[l] <= (ShapedWidth'(value_q[l]) <<< ShapeFrac) +
          ShapedWidth'(product_q[l] >>> ShapeShift);
    end
  end

endmodule
