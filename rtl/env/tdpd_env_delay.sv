// =============================================================================
// tdpd_env_delay.sv : integer and fractional delay of the filtered envelope
// =============================================================================

module tdpd_env_delay
  import tdpd_pkg::*;
  import tdpd_env_pkg::*;
(
    input  logic                                        clk,
    input  filtered_t [     Lanes-1:0]                  filtered,
    input  logic      [StartWidth-1:0]                  start,
    input  logic      [ DelayTaps-1:0][WeightWidth-1:0] weights,
    output rounded_t  [     Lanes-1:0]                  rounded
);

  localparam int unsigned Starts = LeadSamples + LagSamples + 1;
  localparam int unsigned Selected = Lanes + DelayTaps - 1;
  localparam int unsigned WindowSamples = Starts + Selected - 1;
  localparam int unsigned LastOffset = Lanes - 1 + LeadSamples + DelayTaps / 2;
  localparam int unsigned NewestUsed = LastOffset % Lanes + 1;
  localparam int unsigned HistorySamples = WindowSamples - NewestUsed;
  localparam int unsigned ProductWidth = WeightWidth + FilteredWidth;
  localparam int unsigned SumWidth = ProductWidth + 2;

  localparam logic signed [SumWidth-1:0] RoundHalf = SumWidth'(1) <<< (RoundShift - 1);

  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  // ---------------------------------------------------------------------------
  // History of the filtered envelope
  // ---------------------------------------------------------------------------
  // The window runs from 49 samples before the first sample of the output
  // group to 21 after it, the newest two from the filter's output register.
  filtered_t history_q[HistorySamples];
  filtered_t window   [ WindowSamples];

  always_ff @(posedge clk) begin
    for (int s = 0; s < HistorySamples - Lanes; s++) begin
      history_q[s] <= history_q[s+Lanes];
    end
    for (int l = 0; l < Lanes; l++) begin
      history_q[HistorySamples-Lanes+l] <= filtered[l];
    end
  end

  always_comb begin
    for (int s = 0; s < HistorySamples; s++) begin
      window[s] = history_q[s];
    end
    for (int l = 0; l < NewestUsed; l++) begin
      window[HistorySamples+l] = filtered[l];
    end
  end

  // ---------------------------------------------------------------------------
  // Integer delay selection
  // ---------------------------------------------------------------------------
  // one-hot and-or selection, which stays one level of decode deep
  filtered_t [Selected-1:0] selection;
  filtered_t [Selected-1:0] selected_q;

  always_comb begin
    selection = '0;
    for (int p = 0; p < Starts; p++) begin
      for (int q = 0; q < Selected; q++) begin
        selection[q] = selection[q] | (window[p+q] & {FilteredWidth{start == StartWidth'(p)}});
      end
    end
  end

  always_ff @(posedge clk) begin
    selected_q <= selection;
  end

  // ---------------------------------------------------------------------------
  // Fractional products
  // ---------------------------------------------------------------------------
  product_t [Lanes-1:0][DelayTaps-1:0] product_q;

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      for (int t = 0; t < DelayTaps; t++) begin
        product_q[l][t] <= ProductWidth'($signed(weights[t])) * ProductWidth'(selected_q[l+t]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sums and rounding
  // ---------------------------------------------------------------------------
  sum_t [Lanes-1:0][1:0] half_q;

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      half_q[l][0] <= SumWidth'(product_q[l][0]) + SumWidth'(product_q[l][1]) + RoundHalf;
      half_q[l][1] <= SumWidth'(product_q[l][2]) + SumWidth'(product_q[l][3]);
    end
  end

  // the sum bits below 2^22 are dropped by the floor
  /* verilator lint_off UNUSEDSIGNAL */
  sum_t [Lanes-1:0] total;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      total[l] = half_q[l][0] + half_q[l][1];
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      rounded[l] <= total[l][RoundShift+:RoundedWidth];
    end
  end

endmodule
