// =============================================================================
// tdpd_stat_level.sv : power level in 1/32 octave steps, two stages
// =============================================================================

module tdpd_stat_level
  import tdpd_stat_pkg::*;
(
    input  logic                  clk,
    input  logic [          31:0] value,
    output logic                  zero,
    output logic [LevelWidth-1:0] level
);

  // ---------------------------------------------------------------------------
  // Normalization
  // ---------------------------------------------------------------------------
  logic [ 4:0] msb;
  logic [31:0] normalized;
  logic [ 4:0] msb_q;
  logic [14:0] mantissa_q;
  logic        zero_q;

  always_comb begin
    msb = '0;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (value[bit_index]) begin
        msb = 5'(bit_index);
      end
    end
    normalized = value << (5'd31 - msb);
  end

  logic unused;
  assign unused = ^{normalized[31], normalized[15:0]};

  always_ff @(posedge clk) begin
    msb_q      <= msb;
    mantissa_q <= normalized[30:16];
    zero_q     <= (value == '0);
  end

  // ---------------------------------------------------------------------------
  // Fraction steps against the threshold table
  // ---------------------------------------------------------------------------
  logic [4:0] steps;

  always_comb begin
    steps = '0;
    for (int i = 1; i < LevelSteps; i++) begin
      if (mantissa_q >= tdpd_stat_tables::LevelThreshold[i]) begin
        steps = steps + 5'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    level <= {msb_q, steps};
    zero  <= zero_q;
  end

endmodule
