// =============================================================================
// tdpd_stat_counters.sv : saturating event counters
// =============================================================================

module tdpd_stat_counters
  import tdpd_stat_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic [  Counters-1:0]                 events,
    input  logic [  Counters-1:0]                 clear,
    input  logic [  Counters-1:0]                 preset,
    input  logic [CountWidth-1:0]                 preset_value,
    output logic [  Counters-1:0][CountWidth-1:0] count,
    output logic                                  full_event
);

  localparam logic [CountWidth-1:0] Full = '1;
  localparam logic [CountWidth-1:0] NearlyFull = Full - 1'b1;

  // a clear or preset keeps the event of its own cycle
  logic [Counters-1:0][CountWidth-1:0] base;
  logic [Counters-1:0]                 reach_full;

  always_comb begin
    for (int i = 0; i < Counters; i++) begin
      if (preset[i]) begin
        base[i] = preset_value;
      end else if (clear[i]) begin
        base[i] = '0;
      end else begin
        base[i] = count[i];
      end
      reach_full[i] = events[i] && (base[i] == NearlyFull);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count      <= '0;
      full_event <= 1'b0;
    end else begin
      full_event <= |reach_full;
      for (int i = 0; i < Counters; i++) begin
        count[i] <= (events[i] && base[i] != Full) ? base[i] + 1'b1 : base[i];
      end
    end
  end

endmodule
