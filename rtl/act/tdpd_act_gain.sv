// =============================================================================
// tdpd_act_gain.sv : output gain ramp and output register
// =============================================================================

module tdpd_act_gain
  import tdpd_pkg::*;
#(
    localparam int unsigned GainWidth = 17
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic   [GainWidth-1:0] gain_floor,
    input  logic   [         15:0] gain_step,
    input  logic                   ramp_down,
    input  logic                   ramp_up,
    input  group_t                 y_in,
    input  logic                   valid_last,
    output group_t                 y_out,
    output logic   [GainWidth-1:0] gain,
    output logic                   falling,
    output logic                   at_unity,
    output logic                   at_floor
);

  localparam int unsigned GainFrac = GainWidth - 1;
  localparam int unsigned ScaledWidth = SampleWidth + GainWidth + 1;
  localparam logic [GainWidth-1:0] Unity = GainWidth'(1) << GainFrac;

  // halves of tdpd_act_mult, whose offset 2^15 - 2^32 is added back with the
  // half step of the rounding
  localparam int unsigned ProductWidth = SampleWidth + GainWidth;
  localparam int unsigned ProductSplit = ProductWidth / 2;
  localparam logic [ScaledWidth-1:0] RoundBias =
      (ScaledWidth'(1) << (SampleWidth - 1)) - (ScaledWidth'(1) << (ProductWidth - 1))
      + (ScaledWidth'(1) << (GainFrac - 1));

  typedef struct packed {
    logic [ProductWidth-ProductSplit-1:0] high;
    logic [ProductSplit:0]                low;
  } product_t;

  // ---------------------------------------------------------------------------
  // Gain ramp
  // ---------------------------------------------------------------------------
  // A ramp command sets the direction on the edge that samples it, and the
  // gain moves toward the new target on that same edge.
  logic [GainWidth-1:0] floor_level;
  logic                 falling_next;
  logic [GainWidth-1:0] target;
  logic [GainWidth-1:0] gain_next;

  always_comb begin
    floor_level  = (gain_floor > Unity) ? Unity : gain_floor;

    falling_next = falling;
    if (ramp_down) begin
      falling_next = 1'b1;
    end else if (ramp_up) begin
      falling_next = 1'b0;
    end

    target = falling_next ? floor_level : Unity;

    gain_next = gain;
    if (gain > target) begin
      gain_next = (gain - target > GainWidth'(gain_step)) ? gain - GainWidth'(gain_step) : target;
    end else if (gain < target) begin
      gain_next = (target - gain > GainWidth'(gain_step)) ? gain + GainWidth'(gain_step) : target;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain    <= Unity;
      falling <= 1'b0;
    end else begin
      gain    <= gain_next;
      falling <= falling_next;
    end
  end

  assign at_unity = (gain == Unity);
  assign at_floor = (gain == floor_level);

  // Each product takes its own copy of the gain, so that neither a register
  // nor a digit of the gain drives the products of every lane. Synthesis
  // would join the copies and share their gates, so they are held apart.
  (* dont_touch *) logic [Lanes-1:0][1:0][GainWidth-1:0] gain_copy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_copy <= {(2 * Lanes) {Unity}};
    end else begin
      gain_copy <= {(2 * Lanes) {gain_next}};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1 : scale
  // ---------------------------------------------------------------------------
  // Each product is left as two halves (tdpd_act_mult), so the carries
  // across the whole product wait for stage 2.
  product_t [Lanes-1:0] scaled_i;
  product_t [Lanes-1:0] scaled_q;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_scale
    product_t product_i;
    product_t product_q;

    tdpd_act_mult #(
        .ValueWidth(SampleWidth),
        .BasisWidth(GainWidth)
    ) u_product_i (
        .value(y_in[lane].i),
        .basis(gain_copy[lane][0]),
        .low  (product_i.low),
        .high (product_i.high)
    );

    tdpd_act_mult #(
        .ValueWidth(SampleWidth),
        .BasisWidth(GainWidth)
    ) u_product_q (
        .value(y_in[lane].q),
        .basis(gain_copy[lane][1]),
        .low  (product_q.low),
        .high (product_q.high)
    );

    always_ff @(posedge clk) begin
      scaled_i[lane] <= product_i;
      scaled_q[lane] <= product_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2 : round
  // ---------------------------------------------------------------------------
  group_t rounded;

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      rounded[lane].i <= round_sample(scaled_i[lane]);
      rounded[lane].q <= round_sample(scaled_q[lane]);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3 : output register, zero between valid groups
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      y_out <= '0;
    end else begin
      y_out <= valid_last ? rounded : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Because g never exceeds unity, |Y g / 2^16| rounds to at most |Y| and the
  // saturation to 16 bits never acts, so only the rounding is built. The half
  // step joins the offset of the product, and the low bits and the sign
  // copies above bit 31 are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SampleWidth-1:0] round_sample(input product_t product);
    logic [ScaledWidth-1:0] value;
    value = {product.high, ProductSplit'(0)} + ScaledWidth'(product.low) + RoundBias;
    return value[GainFrac+SampleWidth-1:GainFrac];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
