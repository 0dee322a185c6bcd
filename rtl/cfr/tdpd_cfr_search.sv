// =============================================================================
// tdpd_cfr_search.sv : peak search and selection of the largest peak
// =============================================================================

module tdpd_cfr_search
  import tdpd_pkg::*;
  import tdpd_cfr_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 active,
    input  logic          [  ThresholdWidth-1:0] threshold,
    input  logic          [2*ThresholdWidth-1:0] threshold_sq,
    input  mag_group_t                           mag,
    input  mag_t                                 mag_before,
    input  mag_t                                 mag_after,
    input  interp_group_t                        samples,
    output logic          [          Phases-1:0] found,
    output peak_t                                peak
);

  logic          [        Phases-1:0]             candidate;
  logic          [        Phases-1:0][Phases-1:0] not_less;
  mag_t                                           left          [Phases];
  mag_t                                           right         [Phases];

  logic          [        Phases-1:0][Phases-1:0] not_less_q;
  mag_group_t                                     mag_q;
  interp_group_t                                  samples_q;
  logic          [ThresholdWidth-1:0]             threshold_q;

  logic          [        Phases-1:0]             select;
  logic          [ PositionWidth-1:0]             position;
  logic          [PeakCountWidth-1:0]             count;
  mag_t                                           chosen_mag;
  interp_t                                        chosen_sample;

  // ---------------------------------------------------------------------------
  // Local maxima over the threshold
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int d = 0; d < Phases; d++) begin
      left[d] = (d == 0) ? mag_before : mag[d-1];
      right[d] = (d == Phases - 1) ? mag_after : mag[d+1];
      candidate[d] = active && (mag[d] > MagWidth'(threshold_sq)) && (mag[d] > left[d]) &&
          (mag[d] >= right[d]);
    end
  end

  // pairwise order, the earlier position winning a tie
  always_comb begin
    for (int a = 0; a < Phases; a++) begin
      for (int b = 0; b < Phases; b++) begin
        if (a < b) not_less[a][b] = mag[a] >= mag[b];
        else if (a > b) not_less[a][b] = mag[a] > mag[b];
        else not_less[a][b] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      found <= '0;
    end else begin
      found <= candidate;
    end
  end

  always_ff @(posedge clk) begin
    not_less_q  <= not_less;
    mag_q       <= mag;
    samples_q   <= samples;
    threshold_q <= threshold;
  end

  // ---------------------------------------------------------------------------
  // Largest peak
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int a = 0; a < Phases; a++) begin
      select[a] = found[a];
      for (int b = 0; b < Phases; b++) begin
        if (found[b] && !not_less_q[a][b]) select[a] = 1'b0;
      end
    end
  end

  always_comb begin
    position      = '0;
    count         = '0;
    chosen_mag    = '0;
    chosen_sample = '0;
    for (int d = 0; d < Phases; d++) begin
      count = count + PeakCountWidth'(found[d]);
      if (select[d]) begin
        position      = PositionWidth'(d);
        chosen_mag    = mag_q[d];
        chosen_sample = samples_q[d];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peak <= '0;
    end else begin
      peak.valid     <= |found;
      peak.found     <= count;
      peak.position  <= position;
      peak.threshold <= threshold_q;
      peak.mag       <= chosen_mag;
      peak.sample    <= chosen_sample;
    end
  end

endmodule
