// =============================================================================
// tdpd_learn_bins.sv : lane product sums per memory tap
// =============================================================================

module tdpd_learn_bins
  import tdpd_pkg::*;
  import tdpd_learn_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  flush,
    input  logic                                  in_valid,
    input  logic                                  in_first,
    input  logic                                  in_last,
    input  lane_pass_e                            in_pass,
    input  sum_t       [LearnLanes-1:0]           in_sum0,
    input  sum_t       [LearnLanes-1:0]           in_sum1,
    input  logic       [LearnLanes-1:0][Taps-1:0] in_taps0,
    input  logic       [LearnLanes-1:0][Taps-1:0] in_taps1,
    output bins_t                                 bins0,
    output bins_t                                 bins1,
    output logic                                  done,
    output lane_pass_e                            done_pass
);

  localparam int unsigned Levels = $clog2(LearnLanes);

  // ---------------------------------------------------------------------------
  // Masked adder trees, one register per level
  // ---------------------------------------------------------------------------
  sum_t       [Levels:0][Taps-1:0][LearnLanes-1:0] tree0;
  sum_t       [Levels:0][Taps-1:0][LearnLanes-1:0] tree1;
  logic       [Levels:0]                           valid_pipe;
  logic       [Levels:0]                           first_pipe;
  logic       [Levels:0]                           last_pipe;
  lane_pass_e [Levels:0]                           pass_pipe;

  always_comb begin
    for (int b = 0; b < Taps; b++) begin
      for (int l = 0; l < LearnLanes; l++) begin
        tree0[0][b][l] = in_taps0[l][b] ? in_sum0[l] : '0;
        tree1[0][b][l] = in_taps1[l][b] ? in_sum1[l] : '0;
      end
    end
    valid_pipe[0] = in_valid;
    first_pipe[0] = in_first;
    last_pipe[0]  = in_last;
    pass_pipe[0]  = in_pass;
  end

  // The inputs are products shifted left by at most 6 bits, so each level is
  // added at one bit more than the one before and then sign-extended. The
  // accumulators keep all 64 bits. The upper bits of the arguments are never
  // read, so the unused-signal lint is waived for the sum.
  for (genvar level = 1; level <= Levels; level++) begin : g_level
    localparam int unsigned Width = LearnLanes >> level;
    localparam int unsigned SumBits = ProductWidth + 6 + level;

    typedef logic signed [SumBits-1:0] level_t;

    /* verilator lint_off UNUSEDSIGNAL */
    function automatic logic signed [SumWidth-1:0] add(input logic signed [SumWidth-1:0] left,
                                                       input logic signed [SumWidth-1:0] right);
      return SumWidth'(level_t'(level_t'(left) + level_t'(right)));
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    always_ff @(posedge clk) begin
      for (int b = 0; b < Taps; b++) begin
        for (int l = 0; l < LearnLanes; l++) begin
          if (l < Width) begin
            tree0[level][b][l].re <= add(tree0[level-1][b][2*l].re, tree0[level-1][b][2*l+1].re);
            tree0[level][b][l].im <= add(tree0[level-1][b][2*l].im, tree0[level-1][b][2*l+1].im);
            tree1[level][b][l].re <= add(tree1[level-1][b][2*l].re, tree1[level-1][b][2*l+1].re);
            tree1[level][b][l].im <= add(tree1[level-1][b][2*l].im, tree1[level-1][b][2*l+1].im);
          end else begin
            tree0[level][b][l] <= '0;
            tree1[level][b][l] <= '0;
          end
        end
      end
      first_pipe[level] <= first_pipe[level-1];
      last_pipe[level]  <= last_pipe[level-1];
      pass_pipe[level]  <= pass_pipe[level-1];
    end
    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        valid_pipe[level] <= 1'b0;
      end else begin
        valid_pipe[level] <= valid_pipe[level-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (valid_pipe[Levels]) begin
      for (int b = 0; b < Taps; b++) begin
        if (first_pipe[Levels]) begin
          bins0[b] <= tree0[Levels][b][0];
          bins1[b] <= tree1[Levels][b][0];
        end else begin
          bins0[b].re <= bins0[b].re + tree0[Levels][b][0].re;
          bins0[b].im <= bins0[b].im + tree0[Levels][b][0].im;
          bins1[b].re <= bins1[b].re + tree1[Levels][b][0].re;
          bins1[b].im <= bins1[b].im + tree1[Levels][b][0].im;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      done      <= 1'b0;
      done_pass <= PASS_FWD;
    end else begin
      done      <= valid_pipe[Levels] & last_pipe[Levels];
      done_pass <= pass_pipe[Levels];
    end
  end

endmodule
