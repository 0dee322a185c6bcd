// =============================================================================
// tdpd_act_csa.sv : carry-save reduction of words to two
// =============================================================================

// Rows of full adders take three words to two at each level, without a carry
// chain. The caller keeps every word and their total below 2^Width, so the
// carry word loses no bit in its shift.
module tdpd_act_csa #(
    parameter int unsigned Terms = 3,
    parameter int unsigned Width = 16
) (
    input  logic [Terms-1:0][Width-1:0] term,
    output logic [      1:0][Width-1:0] pair
);

  // elaboration-time sizing only, never evaluated in simulation
  /* verilator coverage_off */
  function automatic int unsigned count_after(input int unsigned terms, input int unsigned levels);
    int unsigned count;
    count = terms;
    for (int unsigned level = 0; level < levels; level++) begin
      count = 2 * (count / 3) + count % 3;
    end
    return count;
  endfunction

  function automatic int unsigned levels_of(input int unsigned terms);
    int unsigned levels;
    levels = 0;
    while (count_after(
        terms, levels
    ) > 2) begin
      levels = levels + 1;
    end
    return levels;
  endfunction

  /* verilator coverage_on */

  localparam int unsigned Levels = levels_of(Terms);

  if (Terms < 2) begin : g_size_check
    $error("tdpd_act_csa: Terms must be 2 or more");
  end

  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Count = count_after(Terms, level);

    logic [Count-1:0][Width-1:0] word;

    if (level == 0) begin : g_input
      assign word = term;
    end else begin : g_adders
      localparam int unsigned Previous = count_after(Terms, level - 1);
      localparam int unsigned Groups = Previous / 3;

      for (genvar group = 0; group < Groups; group++) begin : g_group
        logic [Width-1:0] first;
        logic [Width-1:0] second;
        logic [Width-1:0] third;

        assign first = g_level[level-1].word[3*group];
        assign second = g_level[level-1].word[3*group+1];
        assign third = g_level[level-1].word[3*group+2];

        assign word[2*group] = first ^ second ^ third;
        assign word[2*group+1] = ((first & second) | (first & third) | (second & third)) << 1;
      end

      for (genvar rest = 0; rest < Previous % 3; rest++) begin : g_rest
        assign word[2*Groups+rest] = g_level[level-1].word[3*Groups+rest];
      end
    end
  end

  assign pair = g_level[Levels].word;

endmodule
