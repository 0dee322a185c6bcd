// =============================================================================
// tdpd_stat_counters.sv : saturating event counters
// =============================================================================

module tdpd_stat_counters
  import tdpd_stat_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic [Counters-1:0]                 events,
    input  logic [Counters-1:0]                 clear,
    output logic [Counters-1:0][CountWidth-1:0] count,
    output logic                                full_event
);

  localparam logic [CountWidth-1:0] Full = '1;
  localparam logic [CountWidth-1:0] NearlyFull = Full - 1'b1;

  // a clear keeps the event of its own cycle
  logic [Counters-1:0] reach_full;

  always_comb begin
    for (int i = 0; i < Counters; i++) begin
      reach_full[i] = !clear[i] && events[i] && (count[i] == NearlyFull);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count      <= '0;
      full_event <= 1'b0;
    end else begin
      full_event <= |reach_full;
      for (int i = 0; i < Counters; i++) begin
        if (clear[i]) begin
          count[i] <= CountWidth'(events[i]);
        end else if (events[i] && count[i] != Full) begin
          count[i] <= count[i] + 1'b1;
        end
      end
    end
  end

endmodule
