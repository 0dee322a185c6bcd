// =============================================================================
// tdpd_stat_meter.sv : windowed mean power of one tap
// =============================================================================

module tdpd_stat_meter
  import tdpd_pkg::*;
  import tdpd_stat_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic [   2*Lanes-1:0][SquareWidth-1:0] squares,
    input  logic                                   close,
    input  logic [           3:0]                  window_log2,
    input  logic [DecimWidth-1:0]                  scale_log2,
    output logic [          31:0]                  mean_next,
    output logic                                   mean_load,
    output logic [          31:0]                  mean
);

  // The sum is widened by ScaleBits zeros below, so a mean scaled up by 2^r
  // is a right shift by k + ScaleBits - r, never a left shift.
  localparam int unsigned ScaleBits = (1 << DecimWidth) - 1;
  localparam int unsigned ShiftWidth = 5;

  logic                  close_q;
  logic [ShiftWidth-1:0] shift_q;
  logic [           3:0] window_shift;

  assign window_shift = (window_log2 < 4'(MinWindowLog2)) ? 4'(MinWindowLog2) : window_log2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_q <= 1'b0;
      shift_q <= ShiftWidth'(MinWindowLog2 + ScaleBits);
    end else begin
      close_q <= close;
      shift_q <= ShiftWidth'(window_shift) + ShiftWidth'(ScaleBits) - ShiftWidth'(scale_log2);
    end
  end

  // ---------------------------------------------------------------------------
  // Window sum and mean
  // ---------------------------------------------------------------------------
  // The lanes are added straight into the window sum, a cycle ahead of the
  // close. The sum is split in two halves, and the carry out of the low half
  // is added to the high half one cycle late, so no carry runs the full width
  // in one cycle. The mean adds the last pending carry before its shift.
  localparam int unsigned LowWidth = 24;
  localparam int unsigned HighWidth = MeterWidth - LowWidth;
  localparam int unsigned CarryWidth = 4;

  logic [   LowWidth-1:0] low_q;
  logic [  HighWidth-1:0] high_q;
  logic [ CarryWidth-1:0] carry_q;
  logic [LowWidth+CarryWidth-1:0] low_next;
  logic [  HighWidth-1:0] high_next;
  logic [ MeterWidth-1:0] window_sum;

  always_comb begin
    low_next  = close_q ? '0 : (LowWidth + CarryWidth)'(low_q);
    high_next = close_q ? '0 : high_q + HighWidth'(carry_q);
    for (int i = 0; i < 2 * Lanes; i++) begin
      low_next  = low_next + (LowWidth + CarryWidth)'(squares[i][LowWidth-1:0]);
      high_next = high_next + HighWidth'(squares[i][SquareWidth-1:LowWidth]);
    end
  end

  logic [MeterWidth+ScaleBits-1:0] window_mean;

  // A window stretched by an apply that lowers k can exceed 32 bits
  assign window_sum  = {high_q + HighWidth'(carry_q), low_q};
  assign window_mean = {window_sum, ScaleBits'(0)} >> shift_q;
  assign mean_next   = (|window_mean[MeterWidth+ScaleBits-1:32]) ? '1 : window_mean[31:0];
  assign mean_load   = close_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_q   <= '0;
      high_q  <= '0;
      carry_q <= '0;
      mean    <= '0;
    end else begin
      low_q   <= low_next[LowWidth-1:0];
      carry_q <= low_next[LowWidth+:CarryWidth];
      high_q  <= high_next;
      if (close_q) begin
        mean <= mean_next;
      end
    end
  end

endmodule
