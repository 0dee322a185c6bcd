// =============================================================================
// tdpd_align_expand.sv : decimated observation to the full-rate sequence
// =============================================================================

module tdpd_align_expand
  import tdpd_pkg::*;
#(
    localparam int unsigned PhaseWidth = (1 << DecimWidth) - 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     flush,
    input  logic                     load,
    input  logic    [DecimWidth-1:0] load_decimation,
    input  logic    [PhaseWidth-1:0] load_phase,
    input  logic                     in_valid,
    input  sample_t                  in_sample,
    output logic                     in_take,
    output logic                     out_valid,
    output sample_t                  out_sample,
    output logic                     out_observed,
    input  logic                     out_take
);

  logic [PhaseWidth-1:0] mask;
  logic [PhaseWidth-1:0] phase;
  logic                  observed;

  // Phase 0 is an observed position. Every other position reads as a zero
  // sample that is always available and takes nothing from the capture.
  assign observed     = (phase == '0);
  assign out_valid    = !observed || in_valid;
  assign out_sample   = observed ? in_sample : '0;
  assign out_observed = observed;
  assign in_take      = observed && out_take;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      mask  <= '0;
      phase <= '0;
    end else if (load) begin
      mask  <= PhaseWidth'((1 << load_decimation) - 1);
      phase <= load_phase & PhaseWidth'((1 << load_decimation) - 1);
    end else if (out_take) begin
      phase <= (phase + 1'b1) & mask;
    end
  end

endmodule
