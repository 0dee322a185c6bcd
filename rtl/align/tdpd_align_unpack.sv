// =============================================================================
// tdpd_align_unpack.sv : capture words to one sample per cycle
// =============================================================================

module tdpd_align_unpack
  import tdpd_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     flush,
    input  logic                     load,
    input  logic    [           1:0] load_lane,
    input  logic    [CapAddrWidth:0] load_count,
    input  logic                     word_valid,
    input  group_t                   word_data,
    output logic                     word_pop,
    output logic                     sample_valid,
    output sample_t                  sample,
    input  logic                     sample_take
);

  logic [           1:0] lane;
  logic [CapAddrWidth:0] remaining;

  assign sample_valid = word_valid && (remaining != '0);
  assign sample       = word_data[lane];
  assign word_pop     = sample_take && ((lane == 2'd3) || (remaining == 1));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      lane      <= '0;
      remaining <= '0;
    end else if (load) begin
      lane      <= load_lane;
      remaining <= load_count;
    end else if (sample_take) begin
      lane      <= lane + 2'd1;
      remaining <= remaining - 1'b1;
    end
  end

endmodule
