// =============================================================================
// tdpd_tb_env_chk.sv : reset, fill and valid checks of the supply stream
// =============================================================================

module tdpd_tb_env_chk
  import tdpd_pkg::*;
  import tdpd_tb_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    m_axis_env_tvalid,
    input logic [EnvBeatWidth-1:0] m_axis_env_tdata
);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  // high_edges counts the edges that sampled rst_n high since the last one
  // that sampled it low, so the beat seen at an edge was loaded at edge
  // high_edges - 1 after the release. With constant set, which the case
  // clears when it gives an expected stream, every beat must carry the code
  // of the reset settings.
  localparam logic [EnvBeatWidth-1:0] AllHigh = '1;

  bit          armed = 1'b0;
  bit          rst_prev = 1'b0;
  int unsigned high_edges = 0;
  bit          constant = 1'b1;
  int unsigned beats_valid = 0;
  int unsigned beats_fill = 0;
  int unsigned beats_reset = 0;
  int unsigned beats_constant = 0;

  always @(posedge clk) begin
    logic rst_now;
    rst_now = rst_n;

    // The first edge samples the power-up state and is not checked.
    if (armed) begin
      if ($isunknown(m_axis_env_tvalid) || $isunknown(m_axis_env_tdata))
        fail($sformatf(
             "m_axis_env is %b %016h, with unknown bits", m_axis_env_tvalid, m_axis_env_tdata));

      // registered valid: low after every edge in reset, high after every other
      else if (m_axis_env_tvalid !== rst_prev)
        fail($sformatf(
             "m_axis_env_tvalid is %b after an edge that sampled rst_n %b",
             m_axis_env_tvalid,
             rst_prev
             ));

      // highest supply in reset and for the beats loaded at edges 0 to 47
      else if (!rst_prev) begin
        beats_reset++;
        if (m_axis_env_tdata !== AllHigh)
          fail($sformatf("m_axis_env_tdata is %016h in reset", m_axis_env_tdata));
      end else if (high_edges <= EnvFillCycles) begin
        beats_fill++;
        if (m_axis_env_tdata !== AllHigh)
          fail($sformatf(
               "m_axis_env_tdata is %016h in the beat loaded at edge %0d after reset",
               m_axis_env_tdata,
               high_edges - 1
               ));
      end else begin
        beats_valid++;
        if (constant) begin
          beats_constant++;
          if (m_axis_env_tdata !== AllHigh)
            fail($sformatf(
                 "m_axis_env_tdata is %016h with the supply settings of reset", m_axis_env_tdata));
        end
      end
    end

    if (rst_now !== 1'b1) high_edges <= 0;
    else high_edges <= high_edges + 1;
    rst_prev <= rst_now === 1'b1;
    armed    <= 1'b1;
  end

endmodule
