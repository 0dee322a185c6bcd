// =============================================================================
// tdpd_act_sum.sv : pipelined multi-operand adder tree
// =============================================================================

// Terms are two's complement, already extended to Width, and the caller
// guarantees that the sum fits, so every add wraps modulo 2^Width. Each of the
// Stages levels adds at most Fanin operands, the smallest fan-in that reaches
// one node after Stages levels.
module tdpd_act_sum #(
    parameter int unsigned Terms  = 4,
    parameter int unsigned Width  = 32,
    parameter int unsigned Stages = 1
) (
    input  logic                        clk,
    input  logic [Terms-1:0][Width-1:0] term,
    output logic [Width-1:0]            sum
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

  localparam int unsigned Fanin = fanin_of(Terms, Stages);

  if (Stages < 1 || Terms < 1) begin : g_size_check
    $error("tdpd_act_sum: Terms and Stages must be 1 or more");
  end

  for (genvar level = 1; level <= Stages; level++) begin : g_level
    localparam int unsigned Inputs = count_of(Terms, Fanin, level - 1);
    localparam int unsigned Nodes = count_of(Terms, Fanin, level);

    logic [Nodes*Fanin-1:0][Width-1:0] operand;
    logic [      Nodes-1:0][Width-1:0] node_next;
    logic [      Nodes-1:0][Width-1:0] node;

    for (genvar index = 0; index < Nodes * Fanin; index++) begin : g_operand
      if (index >= Inputs) begin : g_pad
        assign operand[index] = '0;
      end else if (level == 1) begin : g_term
        assign operand[index] = term[index];
      end else begin : g_node
        assign operand[index] = g_level[level-1].node[index];
      end
    end

    always_comb begin
      for (int unsigned index = 0; index < Nodes; index++) begin
        node_next[index] = '0;
        for (int unsigned leaf = 0; leaf < Fanin; leaf++) begin
          node_next[index] = node_next[index] + operand[index*Fanin+leaf];
        end
      end
    end

    always_ff @(posedge clk) begin
      node <= node_next;
    end
  end

  assign sum = g_level[Stages].node[0];

endmodule
