// =============================================================================
// tdpd_act_sum.sv : pipelined multi-operand adder tree
// =============================================================================

// Terms are two's complement, already extended to Width, and the caller
// guarantees that the sum fits, so every add wraps modulo 2^Width. Each of the
// Stages levels adds at most Fanin operands, the smallest fan-in that reaches
// one node after Stages levels. Bias is added as one more term.
//
// Every node is held in two halves, so that no carry runs across the whole
// word within one cycle. The low half adds the low Split bits of its operands
// and keeps Carry bits of overflow, which the high half of the next level
// takes in. The sum is sum_high 2^Split + sum_low, modulo 2^Width.
module tdpd_act_sum #(
    parameter int unsigned             Terms  = 4,
    parameter int unsigned             Width  = 32,
    parameter int unsigned             Stages = 1,
    parameter int unsigned             Split  = 16,
    parameter int unsigned             Carry  = 4,
    parameter logic        [Width-1:0] Bias   = '0
) (
    input  logic                              clk,
    input  logic [      Terms-1:0][Width-1:0] term,
    output logic [Split+Carry-1:0]            sum_low,
    output logic [Width-Split-1:0]            sum_high
);

  // elaboration-time sizing only, never evaluated in simulation
  /* verilator coverage_off */
  function automatic int unsigned reach_of(input int unsigned fanin, input int unsigned stages);
    int unsigned reach;
    reach = 1;
    for (int unsigned stage = 0; stage < stages; stage++) begin
      reach = reach * fanin;
    end
    return reach;
  endfunction

  function automatic int unsigned fanin_of(input int unsigned terms, input int unsigned stages);
    int unsigned fanin;
    fanin = 1;
    while (reach_of(
        fanin, stages
    ) < terms) begin
      fanin = fanin + 1;
    end
    return fanin;
  endfunction

  function automatic int unsigned count_of(input int unsigned terms, input int unsigned fanin,
                                           input int unsigned level);
    int unsigned count;
    count = terms;
    for (int unsigned stage = 0; stage < level; stage++) begin
      count = (count + fanin - 1) / fanin;
    end
    return count;
  endfunction

  /* verilator coverage_on */

  localparam int unsigned Operands = Terms + 1;
  localparam int unsigned Fanin = fanin_of(Operands, Stages);
  localparam int unsigned High = Width - Split;

  typedef logic [Split+Carry-1:0] low_t;
  typedef logic [High-1:0] high_t;

  if (Stages < 1 || Terms < 1) begin : g_size_check
    $error("tdpd_act_sum: Terms and Stages must be 1 or more");
  end

  if (Split < 1 || Split >= Width || Fanin > (1 << Carry)) begin : g_split_check
    $error("tdpd_act_sum: Split must lie inside the word and Fanin within 2^Carry");
  end

  for (genvar level = 1; level <= Stages; level++) begin : g_level
    localparam int unsigned Inputs = count_of(Operands, Fanin, level - 1);
    localparam int unsigned Nodes = count_of(Operands, Fanin, level);

    low_t  [Nodes*Fanin-1:0] operand_low;
    high_t [Nodes*Fanin-1:0] operand_high;
    low_t  [      Nodes-1:0] node_low_next;
    high_t [      Nodes-1:0] node_high_next;
    low_t  [      Nodes-1:0] node_low;
    high_t [      Nodes-1:0] node_high;

    for (genvar index = 0; index < Nodes * Fanin; index++) begin : g_operand
      if (index >= Inputs) begin : g_pad
        assign operand_low[index]  = '0;
        assign operand_high[index] = '0;
      end else if (level == 1 && index == Terms) begin : g_bias
        assign operand_low[index]  = low_t'(Bias[Split-1:0]);
        assign operand_high[index] = Bias[Width-1:Split];
      end else if (level == 1) begin : g_term
        assign operand_low[index]  = low_t'(term[index][Split-1:0]);
        assign operand_high[index] = term[index][Width-1:Split];
      end else begin : g_node
        assign operand_low[index]  = g_level[level-1].node_low[index];
        assign operand_high[index] = g_level[level-1].node_high[index];
      end
    end

    always_comb begin
      for (int unsigned index = 0; index < Nodes; index++) begin
        node_low_next[index]  = '0;
        node_high_next[index] = '0;
        for (int unsigned leaf = 0; leaf < Fanin; leaf++) begin
          node_low_next[index] = node_low_next[index]
              + low_t'(operand_low[index*Fanin+leaf][Split-1:0]);
          node_high_next[index] = node_high_next[index] + operand_high[index*Fanin+leaf]
              + high_t'(operand_low[index*Fanin+leaf][Split+Carry-1:Split]);
        end
      end
    end

    always_ff @(posedge clk) begin
      node_low  <= node_low_next;
      node_high <= node_high_next;
    end
  end

  assign sum_low  = g_level[Stages].node_low[0];
  assign sum_high = g_level[Stages].node_high[0];

endmodule
