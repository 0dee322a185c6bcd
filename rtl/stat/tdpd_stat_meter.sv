// =============================================================================
// tdpd_stat_meter.sv : windowed mean power of one tap
// =============================================================================

module tdpd_stat_meter
  import tdpd_pkg::*;
  import tdpd_stat_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic [2*Lanes-1:0][SquareWidth-1:0] squares,
    input  logic                                close,
    input  logic [        3:0]                  window_log2,
    output logic [       31:0]                  mean_next,
    output logic                                mean_load,
    output logic [       31:0]                  mean
);

  // ---------------------------------------------------------------------------
  // Lane sum
  // ---------------------------------------------------------------------------
  logic [LaneSumWidth-1:0] lane_sum;
  logic [LaneSumWidth-1:0] lane_sum_q;

  always_comb begin
    lane_sum = '0;
    for (int i = 0; i < 2 * Lanes; i++) begin
      lane_sum = lane_sum + LaneSumWidth'(squares[i]);
    end
  end

  logic       close_q;
  logic [3:0] shift_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_sum_q <= '0;
      close_q    <= 1'b0;
      shift_q    <= 4'(MinWindowLog2);
    end else begin
      lane_sum_q <= lane_sum;
      close_q <= close;
      shift_q <= (window_log2 < 4'(MinWindowLog2)) ? 4'(MinWindowLog2) : window_log2;
    end
  end

  // ---------------------------------------------------------------------------
  // Window sum and mean
  // ---------------------------------------------------------------------------
  logic [MeterWidth-1:0] acc_q;
  logic [MeterWidth-1:0] acc_next;

  assign acc_next  = acc_q + MeterWidth'(lane_sum_q);
  assign mean_next = 32'(acc_next >> shift_q);
  assign mean_load = close_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_q <= '0;
      mean  <= '0;
    end else begin
      acc_q <= close_q ? '0 : acc_next;
      if (close_q) begin
        mean <= mean_next;
      end
    end
  end

endmodule
