// =============================================================================
// tdpd_cap_trigger.sv : power-window capture trigger
// =============================================================================

module tdpd_cap_trigger
  import tdpd_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          start,
    input  logic          cancel,
    input  logic   [ 3:0] window_log2,
    input  logic   [31:0] power_low,
    input  logic   [31:0] power_high,
    input  logic   [31:0] timeout,
    input  logic          u_valid,
    input  group_t        u_data,
    output logic          trigger,
    output logic          expired,
    output logic   [31:0] power
);

  localparam int unsigned MinWindowLog2 = 2;
  localparam int unsigned CountWidth = 13;
  localparam int unsigned SquareWidth = 2 * SampleWidth;
  localparam int unsigned PairWidth = SquareWidth + 1;
  localparam int unsigned GroupSumWidth = SquareWidth + 2;
  localparam int unsigned AccWidth = SquareWidth + 16;

  typedef struct packed {
    logic live;
    logic valid;
    logic first;
    logic last;
    logic late;
  } tag_t;

  // ---------------------------------------------------------------------------
  // Window framing
  // ---------------------------------------------------------------------------
  logic                  waiting_q;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_last;
  logic [          31:0] elapsed_q;
  logic                  flush;
  logic                  decided;
  tag_t                  tag_in;

  assign flush = start || cancel;

  // window_log2 is held constant while waiting, so the last count is static
  assign count_last = CountWidth'((32'd1 << (window_log2 - 4'(MinWindowLog2))) - 32'd1);

  assign tag_in.live = waiting_q;
  assign tag_in.valid = u_valid;
  assign tag_in.first = count_q == '0;
  assign tag_in.last = count_q == count_last;
  assign tag_in.late = (timeout != '0) && (elapsed_q > timeout);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
      count_q   <= '0;
      elapsed_q <= '0;
    end else if (start) begin
      waiting_q <= 1'b1;
      count_q   <= '0;
      elapsed_q <= 32'd1;
    end else if (cancel || decided) begin
      waiting_q <= 1'b0;
    end else if (waiting_q) begin
      count_q <= tag_in.last ? '0 : count_q + 1'b1;
      if (elapsed_q != '1) begin
        elapsed_q <= elapsed_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  tag_t   tag_s1_q;
  group_t data_s1_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      tag_s1_q <= '0;
    end else begin
      tag_s1_q <= tag_in;
    end
  end

  // a gap group counts as zero power
  always_ff @(posedge clk) begin
    data_s1_q <= u_valid ? u_data : '0;
  end

  // ---------------------------------------------------------------------------
  // Squares
  // ---------------------------------------------------------------------------
  tag_t                   tag_s2_q;
  logic [SquareWidth-1:0] i_square_q[Lanes];
  logic [SquareWidth-1:0] q_square_q[Lanes];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      tag_s2_q <= '0;
    end else begin
      tag_s2_q <= tag_s1_q;
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_square
    always_ff @(posedge clk) begin
      i_square_q[lane] <= SquareWidth'(data_s1_q[lane].i * data_s1_q[lane].i);
      q_square_q[lane] <= SquareWidth'(data_s1_q[lane].q * data_s1_q[lane].q);
    end
  end

  // ---------------------------------------------------------------------------
  // Sample power and group sum
  // ---------------------------------------------------------------------------
  tag_t                     tag_s3_q;
  tag_t                     tag_s4_q;
  tag_t                     tag_s5_q;
  logic [  SquareWidth-1:0] magnitude_q [Lanes];
  logic [    PairWidth-1:0] pair_q      [    2];
  logic [GroupSumWidth-1:0] group_sum_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      tag_s3_q <= '0;
      tag_s4_q <= '0;
      tag_s5_q <= '0;
    end else begin
      tag_s3_q <= tag_s2_q;
      tag_s4_q <= tag_s3_q;
      tag_s5_q <= tag_s4_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      magnitude_q[lane] <= i_square_q[lane] + q_square_q[lane];
    end
    pair_q[0]   <= PairWidth'(magnitude_q[0]) + PairWidth'(magnitude_q[1]);
    pair_q[1]   <= PairWidth'(magnitude_q[2]) + PairWidth'(magnitude_q[3]);
    group_sum_q <= GroupSumWidth'(pair_q[0]) + GroupSumWidth'(pair_q[1]);
  end

  // ---------------------------------------------------------------------------
  // Window accumulator
  // ---------------------------------------------------------------------------
  logic [AccWidth-1:0] acc_q;
  logic                acc_valid_q;
  logic                end_q;
  logic                end_late_q;

  always_ff @(posedge clk) begin
    if (tag_s5_q.live) begin
      acc_q <= (tag_s5_q.first ? '0 : acc_q) + AccWidth'(group_sum_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      acc_valid_q <= 1'b0;
      end_q       <= 1'b0;
      end_late_q  <= 1'b0;
    end else begin
      if (tag_s5_q.live) begin
        acc_valid_q <= (tag_s5_q.first || acc_valid_q) && tag_s5_q.valid;
      end
      end_q      <= tag_s5_q.live && tag_s5_q.last;
      end_late_q <= tag_s5_q.live && tag_s5_q.last && tag_s5_q.late;
    end
  end

  // ---------------------------------------------------------------------------
  // Mean and decision
  // ---------------------------------------------------------------------------
  logic [31:0] mean_q;
  logic        mean_end_q;
  logic        mean_late_q;
  logic        mean_valid_q;
  logic        in_range;

  always_ff @(posedge clk) begin
    mean_q <= 32'(acc_q >> window_log2);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      mean_end_q   <= 1'b0;
      mean_late_q  <= 1'b0;
      mean_valid_q <= 1'b0;
    end else begin
      mean_end_q   <= end_q;
      mean_late_q  <= end_late_q;
      mean_valid_q <= acc_valid_q;
    end
  end

  assign in_range = (mean_q >= power_low) && (mean_q <= power_high);
  assign decided  = waiting_q && mean_end_q && (mean_late_q || (mean_valid_q && in_range));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      trigger <= 1'b0;
      expired <= 1'b0;
    end else begin
      trigger <= decided && !mean_late_q;
      expired <= decided && mean_late_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      power <= '0;
    end else if (waiting_q && mean_end_q && !mean_late_q) begin
      power <= mean_q;
    end
  end

endmodule
