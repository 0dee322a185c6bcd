// =============================================================================
// tdpd_env_out.sv : clamp, fill and the supply code stream
// =============================================================================

module tdpd_env_out
  import tdpd_pkg::*;
  import tdpd_env_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  rounded_t [       Lanes-1:0] rounded,
    input  logic                        enable,
    input  code_t                       const_code,
    input  code_t                       floor_code,
    input  code_t                       ceiling_code,
    output logic                        m_axis_env_tvalid,
    output logic     [EnvBeatWidth-1:0] m_axis_env_tdata,
    output logic                        clamped
);

  localparam int unsigned FillWidth = $clog2(EnvFillCycles + 1);
  localparam logic [FillWidth-1:0] FillDone = FillWidth'(EnvFillCycles);

  // ---------------------------------------------------------------------------
  // Clamp
  // ---------------------------------------------------------------------------
  code_t    [Lanes-1:0] code;
  logic     [Lanes-1:0] lane_clamped;
  code_t    [Lanes-1:0] code_q;
  logic                 clamped_q;

  rounded_t             floor_level;
  rounded_t             ceiling_level;

  assign floor_level   = rounded_t'(floor_code);
  assign ceiling_level = rounded_t'(ceiling_code);

  // The ceiling is taken last, so it wins over a floor above it.
  always_comb begin
    rounded_t raised;
    rounded_t limited;
    for (int l = 0; l < Lanes; l++) begin
      raised          = (rounded[l] < floor_level) ? floor_level : rounded[l];
      limited         = (raised > ceiling_level) ? ceiling_level : raised;
      code[l]         = limited[EnvCodeWidth-1:0];
      lane_clamped[l] = (limited != rounded[l]);
    end
  end

  always_ff @(posedge clk) begin
    code_q    <= enable ? code : {Lanes{const_code}};
    clamped_q <= enable && (lane_clamped != '0);
  end

  // ---------------------------------------------------------------------------
  // Fill and output register
  // ---------------------------------------------------------------------------
  // The beats of the first 48 edges after reset carry the highest supply,
  // because the histories still hold samples from before the reset.
  logic [FillWidth-1:0] fill_q;
  logic                 filling;

  assign filling = (fill_q != FillDone);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_q            <= '0;
      m_axis_env_tvalid <= 1'b0;
      m_axis_env_tdata  <= '1;
      clamped           <= 1'b0;
    end else begin
      if (filling) begin
        fill_q <= fill_q + 1'b1;
      end
      m_axis_env_tvalid <= 1'b1;
      m_axis_env_tdata  <= filling ? '1 : EnvBeatWidth'(code_q);
      clamped           <= !filling && clamped_q;
    end
  end

endmodule
