// =============================================================================
// tdpd_unit_watchdog.sv : cycle watchdog for the unit testbenches
// =============================================================================

module tdpd_unit_watchdog #(
    parameter longint unsigned Cycles = 20_000_000
) (
    input logic clk
);

  longint unsigned limit;
  longint unsigned count;

  initial begin
    count = 0;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = Cycles;
  end

  always @(posedge clk) begin
    count++;
    if (count >= limit) $fatal(1, "watchdog: no end after %0d cycles", limit);
  end

endmodule
