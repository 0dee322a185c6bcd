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

  // ---------------------------------------------------------------------------
  // Stage 1 : scale
  // ---------------------------------------------------------------------------
  logic [Lanes-1:0][ScaledWidth-1:0] scaled_i;
  logic [Lanes-1:0][ScaledWidth-1:0] scaled_q;

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      scaled_i[lane] <= y_in[lane].i * $signed({1'b0, gain});
      scaled_q[lane] <= y_in[lane].q * $signed({1'b0, gain});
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
  // saturation to 16 bits never acts, so only the rounding is built. The low
  // bits and the sign copies above bit 31 are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SampleWidth-1:0] round_sample(input logic [ScaledWidth-1:0] value);
    logic [ScaledWidth-1:GainFrac] rounded_value;
    rounded_value = value[ScaledWidth-1:GainFrac] + (ScaledWidth - GainFrac)'(value[GainFrac-1]);
    return rounded_value[GainFrac+SampleWidth-1:GainFrac];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
