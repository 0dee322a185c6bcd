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

  // Both the held count and the preset value are stepped ahead of the
  // register decode, which then only picks one of them, to keep the window
  // address off the incrementers.
  logic [CountWidth-1:0]                 preset_step;
  logic                                  preset_nearly_full;
  logic [  Counters-1:0][CountWidth-1:0] count_step;
  logic [  Counters-1:0]                 count_nearly_full;
  logic [  Counters-1:0][CountWidth-1:0] count_next;
  logic [  Counters-1:0]                 reach_full;

  assign preset_step        = (preset_value == Full) ? Full : preset_value + 1'b1;
  assign preset_nearly_full = (preset_value == NearlyFull);

  always_comb begin
    for (int i = 0; i < Counters; i++) begin
      count_step[i]        = (count[i] == Full) ? Full : count[i] + 1'b1;
      count_nearly_full[i] = (count[i] == NearlyFull);
    end
  end

  // a clear or preset keeps the event of its own cycle
  always_comb begin
    for (int i = 0; i < Counters; i++) begin
      if (preset[i]) begin
        count_next[i] = events[i] ? preset_step : preset_value;
        reach_full[i] = events[i] && preset_nearly_full;
      end else if (clear[i]) begin
        count_next[i] = CountWidth'(events[i]);
        reach_full[i] = 1'b0;
      end else begin
        count_next[i] = events[i] ? count_step[i] : count[i];
        reach_full[i] = events[i] && count_nearly_full[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count      <= '0;
      full_event <= 1'b0;
    end else begin
      full_event <= |reach_full;
      count      <= count_next;
    end
  end

endmodule
