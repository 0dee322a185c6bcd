// =============================================================================
// tdpd_cfr_gen.sv : pulse generator with its own pulse-table copy
// =============================================================================

module tdpd_cfr_gen
  import tdpd_pkg::*;
  import tdpd_cfr_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 start,
    input  pulse_t                               pulse,
    input  logic                                 table_ce,
    input  logic                                 table_we,
    input  logic            [PulseAddrWidth-1:0] table_addr,
    input  logic            [PulseWordWidth-1:0] table_wdata,
    input  logic            [    PulseWords-1:0] written,
    output logic            [PulseWordWidth-1:0] table_rdata,
    output logic                                 busy,
    output logic                                 last,
    output weighted_group_t                      products
);

  localparam int unsigned Staged = 2 * Lanes;
  localparam int unsigned StagedWidth = $clog2(Staged);

  logic                            ram_ce;
  logic       [PulseAddrWidth-1:0] ram_addr;
  logic       [PulseWordWidth-1:0] ram_rdata;

  logic       [WordIndexWidth-1:0] word_q;
  pulse_t                          pulse_q;
  logic                            live_q;
  logic       [   OffsetWidth-1:0] play_offset_q;
  interp_t                         play_alpha_q;
  tap_group_t                      carry_q;
  tap_group_t                      fresh;
  tap_t                            slots         [Staged];
  tap_group_t                      tap_q;
  interp_t                         alpha_q;

  // ---------------------------------------------------------------------------
  // Word counter, one word per cycle from the allocation
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy    <= 1'b0;
      word_q  <= '0;
      pulse_q <= '0;
    end else if (start) begin
      busy    <= 1'b1;
      word_q  <= '0;
      pulse_q <= pulse;
    end else if (busy) begin
      busy   <= !last;
      word_q <= word_q + 1'b1;
    end
  end

  assign last = busy && (word_q == WordIndexWidth'(PhaseWords - 1));

  // ---------------------------------------------------------------------------
  // Table copy
  // ---------------------------------------------------------------------------
  assign ram_ce = busy || table_ce;
  assign ram_addr = table_ce ? table_addr : {pulse_q.phase, word_q};

  tdpd_ram_sp #(
      .Depth(PulseWords),
      .Width(PulseWordWidth)
  ) u_table (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (table_we),
      .addr (ram_addr),
      .wdata(table_wdata),
      .rdata(ram_rdata)
  );

  assign table_rdata = ram_rdata;

  // ---------------------------------------------------------------------------
  // Lane alignment with the carry of the previous word
  // ---------------------------------------------------------------------------
  // The play registers keep the pulse after the last read, because the tail
  // group still needs its offset and weight while a new pulse may already be
  // allocated.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q        <= 1'b0;
      play_offset_q <= '0;
      play_alpha_q  <= '0;
      carry_q       <= '0;
    end else begin
      live_q <= busy && written[ram_addr];
      if (busy) begin
        play_offset_q <= pulse_q.offset;
        play_alpha_q  <= pulse_q.alpha;
      end
      carry_q <= fresh;
    end
  end

  // a word never written since reset plays as zero taps
  assign fresh = live_q ? tap_group_t'(ram_rdata) : '0;

  always_comb begin
    for (int s = 0; s < Lanes; s++) begin
      slots[s]       = carry_q[s];
      slots[Lanes+s] = fresh[s];
    end
  end

  // The offset is at most Lanes, so the slot index never wraps. Taking it
  // modulo Staged keeps the read inside the slots for synthesis.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_q   <= '0;
      alpha_q <= '0;
    end else begin
      for (int l = 0; l < Lanes; l++) tap_q[l] <= slots[StagedWidth'(l+Lanes-int'(play_offset_q))];
      alpha_q <= play_alpha_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Weighted taps
  // ---------------------------------------------------------------------------
  // The four real products are kept apart here and summed with those of the
  // other generators, which keeps the multiply and the adds in separate cycles.
  // They have no reset, which keeps the reset off the multiplier path. The
  // sum ignores them in the first cycle after reset, and from then on the
  // weight and taps, which are reset, make them zero.
  // Each product leaves as two partial products over the halves of the tap,
  // which keeps the carry chains of this cycle short.
  function automatic partial_t weigh(input logic signed [InterpWidth-1:0] weight,
                                     input logic signed [TapWidth-1:0] tap);
    partial_t product;
    product.high = PartialWidth'(weight) * PartialWidth'($signed(tap[TapWidth-1:TapSplit]));
    product.low  = PartialWidth'(weight) * PartialWidth'($signed({1'b0, tap[TapSplit-1:0]}));
    return product;
  endfunction

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      products[l].ii <= weigh(alpha_q.i, tap_q[l].i);
      products[l].qq <= weigh(alpha_q.q, tap_q[l].q);
      products[l].iq <= weigh(alpha_q.i, tap_q[l].q);
      products[l].qi <= weigh(alpha_q.q, tap_q[l].i);
    end
  end

endmodule
