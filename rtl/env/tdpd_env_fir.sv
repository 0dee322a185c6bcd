// =============================================================================
// tdpd_env_fir.sv : folded symmetric filter of the shaped envelope
// =============================================================================

module tdpd_env_fir
  import tdpd_pkg::*;
  import tdpd_env_pkg::*;
(
    input  logic                                         clk,
    input  shaped_t   [      Lanes-1:0]                  shaped,
    input  logic      [EnvFirCoefs-1:0][EnvFirWidth-1:0] coef,
    output filtered_t [      Lanes-1:0]                  filtered
);

  localparam int unsigned HistorySamples = FirTaps;
  localparam int unsigned WindowSamples = HistorySamples + Lanes - 1;
  localparam int unsigned PairWidth = ShapedWidth + 1;
  localparam int unsigned ProductWidth = EnvFirWidth + PairWidth;
  localparam int unsigned SumWidth = ProductWidth + 3;
  localparam int unsigned ScaledWidth = SumWidth - FirShift;
  localparam int unsigned Partials = EnvFirCoefs / 2;

  localparam logic signed [ScaledWidth-1:0] FilteredMax = ScaledWidth'(2 ** (FilteredWidth - 1) - 1);
  localparam logic signed [ScaledWidth-1:0] FilteredMin = -ScaledWidth'(2 ** (FilteredWidth - 1));

  typedef logic signed [PairWidth-1:0] pair_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [ScaledWidth-1:0] scaled_t;

  // ---------------------------------------------------------------------------
  // History of the shaped envelope
  // ---------------------------------------------------------------------------
  // The filter forms the group two groups behind the newest, whose window
  // ends three samples into the newest group.
  shaped_t history_q[HistorySamples];
  shaped_t window   [ WindowSamples];

  always_ff @(posedge clk) begin
    for (int s = 0; s < HistorySamples - Lanes; s++) begin
      history_q[s] <= history_q[s+Lanes];
    end
    for (int l = 0; l < Lanes; l++) begin
      history_q[HistorySamples-Lanes+l] <= shaped[l];
    end
  end

  always_comb begin
    for (int s = 0; s < HistorySamples; s++) begin
      window[s] = history_q[s];
    end
    for (int l = 0; l < Lanes - 1; l++) begin
      window[HistorySamples+l] = shaped[l];
    end
  end

  // ---------------------------------------------------------------------------
  // Folded pre-add
  // ---------------------------------------------------------------------------
  pair_t [Lanes-1:0][EnvFirCoefs-1:0] pair_q;

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      pair_q[l][0] <= PairWidth'(window[l+FirReach]);
      for (int t = 1; t < EnvFirCoefs; t++) begin
        pair_q[l][t] <= PairWidth'(window[l+FirReach-t]) + PairWidth'(window[l+FirReach+t]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  product_t [Lanes-1:0][EnvFirCoefs-1:0] product_q;

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      for (int t = 0; t < EnvFirCoefs; t++) begin
        product_q[l][t] <= ProductWidth'($signed(coef[t])) * ProductWidth'(pair_q[l][t]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Adder tree
  // ---------------------------------------------------------------------------
  sum_t [Lanes-1:0][Partials-1:0] partial_q;
  sum_t [Lanes-1:0][         1:0] half_q;

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      for (int p = 0; p < Partials; p++) begin
        partial_q[l][p] <= SumWidth'(product_q[l][2*p]) + SumWidth'(product_q[l][2*p+1]);
      end
      for (int p = 0; p < 2; p++) begin
        half_q[l][p] <= partial_q[l][2*p] + partial_q[l][2*p+1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scale and saturation
  // ---------------------------------------------------------------------------
  // the sum bits below 2^14 are dropped by the floor
  /* verilator lint_off UNUSEDSIGNAL */
  sum_t    [Lanes-1:0] total;
  /* verilator lint_on UNUSEDSIGNAL */
  scaled_t [Lanes-1:0] scaled;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      total[l]  = half_q[l][0] + half_q[l][1];
      scaled[l] = total[l][SumWidth-1:FirShift];
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      if (scaled[l] > FilteredMax) begin
        filtered[l] <= FilteredMax[FilteredWidth-1:0];
      end else if (scaled[l] < FilteredMin) begin
        filtered[l] <= FilteredMin[FilteredWidth-1:0];
      end else begin
        filtered[l] <= scaled[l][FilteredWidth-1:0];
      end
    end
  end

endmodule
