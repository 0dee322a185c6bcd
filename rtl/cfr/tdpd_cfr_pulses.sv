// =============================================================================
// tdpd_cfr_pulses.sv : cancellation weight, allocation and pulse generators
// =============================================================================

module tdpd_cfr_pulses
  import tdpd_pkg::*;
  import tdpd_cfr_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               enable,
    input  logic          [GeneratorWidth-1:0] generators,
    input  logic                               drain_req,
    input  peak_t                              peak,
    input  table_req_t                         table_req,
    output table_rsp_t                         table_rsp,
    output cancel_parts_t                      cancel,
    output logic                               cancelled,
    output logic          [PeakCountWidth-1:0] dropped,
    output logic          [    Generators-1:0] busy,
    output logic          [    Generators-1:0] last
);

  localparam int unsigned ShiftWidth = $clog2(MagWidth / 2);
  localparam int unsigned RootWidth = 18;
  localparam int unsigned RatioWidth = ThresholdWidth + RootWidth;
  localparam int unsigned ShiftedWidth = RatioWidth + MagWidth / 2;
  localparam int unsigned RatioFrac = 16;
  localparam int unsigned WeightWidth = InterpWidth + FractionWidth + 1;
  localparam int unsigned WeightDepth = 4;
  localparam logic [ShiftedWidth-1:0] RatioHalf = ShiftedWidth'(1) << (RatioFrac - 1);
  localparam logic [ShiftedWidth-1:0] Unity = ShiftedWidth'(1) << FractionBits;
  localparam logic signed [WeightWidth-1:0] WeightHalf = WeightWidth'(1) <<< (FractionBits - 1);
  localparam int unsigned SlotLsb = 1;
  localparam int unsigned WordLsb = 3;

  typedef struct packed {
    logic                      valid;
    logic [PeakCountWidth-1:0] found;
    logic [PositionWidth-1:0]  position;
    logic [ThresholdWidth-1:0] threshold;
    interp_t sample;
  } weight_stage_t;

  weight_stage_t                        stage_q       [WeightDepth];
  logic            [    ShiftWidth-1:0] shift;
  logic            [     RootWidth-1:0] root;
  logic            [    ShiftWidth-1:0] shift_q       [          2];
  logic            [    RatioWidth-1:0] ratio_q;
  logic            [  ShiftedWidth-1:0] shifted;
  logic            [  ShiftedWidth-1:0] rounded;
  logic            [ FractionWidth-1:0] fraction_q;
  logic signed     [   InterpWidth-1:0] weight_i;
  logic signed     [   InterpWidth-1:0] weight_q;

  logic            [    Generators-1:0] eligible;
  logic            [    Generators-1:0] start;
  logic                                 allocate;
  pulse_t                               pulse;

  logic            [    Generators-1:0] table_ce;
  logic                                 table_we;
  logic            [PulseAddrWidth-1:0] table_addr;
  logic            [PulseWordWidth-1:0] table_wdata;
  logic            [PulseWordWidth-1:0] table_rdata   [ Generators];
  weighted_group_t                      products      [ Generators];
  cancel_parts_t                        total;
  logic                                 awake_q;

  logic                                 accept;
  table_req_t                           access_q;
  logic                                 pending;
  logic            [    PulseWords-1:0] written_q;
  logic                                 old_written_q;
  tap_group_t                           old_word;
  tap_t                                 old_tap;
  tap_t                                 new_tap;
  tap_group_t                           new_word;

  // ---------------------------------------------------------------------------
  // Reciprocal root of the peak magnitude
  // ---------------------------------------------------------------------------
  tdpd_rsqrt #(
      .MagWidth(MagWidth)
  ) u_rsqrt (
      .clk  (clk),
      .mag  (peak.mag),
      .shift(shift),
      .root (root)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < WeightDepth; s++) stage_q[s] <= '0;
    end else begin
      stage_q[0].valid     <= peak.valid;
      stage_q[0].found     <= peak.found;
      stage_q[0].position  <= peak.position;
      stage_q[0].threshold <= peak.threshold;
      stage_q[0].sample    <= peak.sample;
      for (int s = 1; s < WeightDepth; s++) stage_q[s] <= stage_q[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Removed fraction c = 1 - T / |z|
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    shift_q[0] <= shift;
    shift_q[1] <= shift_q[0];
    ratio_q    <= stage_q[1].threshold * root;
  end

  assign shifted = ShiftedWidth'(ratio_q) << shift_q[1];
  assign rounded = (shifted + RatioHalf) >> RatioFrac;

  always_ff @(posedge clk) begin
    fraction_q <= (rounded >= Unity) ? '0 : FractionWidth'(Unity - rounded);
  end

  // ---------------------------------------------------------------------------
  // Weight alpha = z c
  // ---------------------------------------------------------------------------
  function automatic logic signed [InterpWidth-1:0] weigh(
      input logic signed [InterpWidth-1:0] sample, input logic [FractionWidth-1:0] fraction);
    logic signed [WeightWidth-1:0] product;
    product = WeightWidth'(sample) * $signed({1'b0, fraction}) + WeightHalf;
    return InterpWidth'(product >>> FractionBits);
  endfunction

  assign weight_i = weigh(stage_q[WeightDepth-1].sample.i, fraction_q);
  assign weight_q = weigh(stage_q[WeightDepth-1].sample.q, fraction_q);

  // ---------------------------------------------------------------------------
  // Allocation to the lowest free generator
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int g = 0; g < Generators; g++) begin
      eligible[g] = !busy[g] && (GeneratorWidth'(g) < generators);
    end
  end

  assign allocate = stage_q[WeightDepth-1].valid && enable && !drain_req && |eligible;

  always_comb begin
    start = '0;
    for (int g = Generators - 1; g >= 0; g--) begin
      if (eligible[g]) start = Generators'(1) << g;
    end
    if (!allocate) start = '0;
  end

  assign pulse.phase   = stage_q[WeightDepth-1].position[0];
  assign pulse.offset  = OffsetWidth'((32'(stage_q[WeightDepth-1].position) + 1) >> 1);
  assign pulse.alpha.i = weight_i;
  assign pulse.alpha.q = weight_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cancelled <= 1'b0;
      dropped   <= '0;
    end else begin
      cancelled <= allocate;
      dropped   <= stage_q[WeightDepth-1].found - PeakCountWidth'(allocate);
    end
  end

  // ---------------------------------------------------------------------------
  // Generators
  // ---------------------------------------------------------------------------
  for (genvar g = 0; g < Generators; g++) begin : g_generator
    tdpd_cfr_gen u_generator (
        .clk        (clk),
        .rst_n      (rst_n),
        .start      (start[g]),
        .pulse      (pulse),
        .table_ce   (table_ce[g]),
        .table_we   (table_we),
        .table_addr (table_addr),
        .table_wdata(table_wdata),
        .written    (written_q),
        .table_rdata(table_rdata[g]),
        .busy       (busy[g]),
        .last       (last[g]),
        .products   (products[g])
    );
  end

  function automatic logic signed [CancelWidth-1:0] whole(input partial_t product);
    return (CancelWidth'(product.high) <<< TapSplit) + CancelWidth'(product.low);
  endfunction

  always_comb begin
    for (int p = 0; p < CancelParts; p++) begin
      for (int l = 0; l < Lanes; l++) begin
        total[p][l] = '0;
        for (
            int g = p * Generators / CancelParts; g < (p + 1) * Generators / CancelParts; g++
        ) begin
          total[p][l].i += whole(products[g][l].ii) - whole(products[g][l].qq);
          total[p][l].q += whole(products[g][l].iq) + whole(products[g][l].qi);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) awake_q <= 1'b0;
    else awake_q <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !awake_q) cancel <= '0;
    else cancel <= total;
  end

  // ---------------------------------------------------------------------------
  // Table access, read then write of the four-tap word
  // ---------------------------------------------------------------------------
  assign pending = access_q.req;
  assign accept  = table_req.req && !enable && !(|busy);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_q  <= '0;
      table_rsp <= '0;
    end else begin
      access_q        <= accept ? table_req : '0;
      table_rsp.ack   <= pending || (table_req.req && !accept);
      table_rsp.err   <= table_req.req && !accept;
      table_rsp.rdata <= (pending && !access_q.write) ? old_tap : '0;
    end
  end

  // words not written since reset hold zero taps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (table_we) begin
      written_q[table_addr] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) old_written_q <= 1'b0;
    else old_written_q <= written_q[table_addr];
  end

  assign old_word = old_written_q ? tap_group_t'(table_rdata[0]) : '0;
  assign old_tap  = old_word[access_q.tap[WordLsb-1:SlotLsb]];

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      new_tap[8*b+:8] = access_q.wstrb[b] ? access_q.wdata[8*b+:8] : old_tap[8*b+:8];
    end
    new_word = old_word;
    new_word[access_q.tap[WordLsb-1:SlotLsb]] = new_tap;
  end

  // The first cycle reads copy 0 and the second writes every copy. A reset
  // at the write edge cancels the write, so an interrupted access never lands.
  always_comb begin
    for (int g = 0; g < Generators; g++) begin
      table_ce[g] = rst_n && ((accept && g == 0) || (pending && access_q.write));
    end
  end

  assign table_we = pending && access_q.write;
  assign table_addr  = pending ? {access_q.tap[0], access_q.tap[TapIndexWidth-1:WordLsb]} :
                                   {table_req.tap[0], table_req.tap[TapIndexWidth-1:WordLsb]};
  assign table_wdata = new_word;

endmodule
