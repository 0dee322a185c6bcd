// =============================================================================
// tdpd_tb_port_chk.sv : reset, ready and latency checks at the ports
// =============================================================================

module tdpd_tb_port_chk
  import tdpd_pkg::*;
  import tdpd_tb_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 s_axis_tx_tvalid,
    input logic                 s_axis_tx_tready,
    input logic                 m_axis_tx_tvalid,
    input logic [BeatWidth-1:0] m_axis_tx_tdata,
    input logic                 s_axis_obs_tready,
    input logic                 pready,
    input logic                 irq
);

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------
  // Bit k of accepted holds whether a transmit beat was taken k + 1 edges ago,
  // cleared by every edge that samples reset.
  bit                           armed = 1'b0;
  bit                           rst_prev = 1'b0;
  bit          [OutLatency-1:0] accepted = '0;
  int unsigned                  beats_in = 0;
  int unsigned                  beats_out = 0;

  function automatic void expect_bit(input string what, input logic value, input logic want);
    if (value !== want) fail($sformatf("%s is %b, expected %b", what, value, want));
  endfunction

  always @(posedge clk) begin
    logic  rst_now;
    logic  taken;
    logic  want_valid;
    string when;
    rst_now = rst_n;

    // The first edge samples the power-up state and is not checked.
    if (armed) begin

      // in reset
      if (rst_now !== 1'b1) begin
        when = rst_prev === 1'b1 ? "in the first cycle of reset" : "in reset";
        expect_bit({"s_axis_tx_tready ", when}, s_axis_tx_tready, 1'b0);
        expect_bit({"s_axis_obs_tready ", when}, s_axis_obs_tready, 1'b0);
        expect_bit({"pready ", when}, pready, 1'b0);

        // registered outputs are low from the first reset edge on
        if (rst_prev !== 1'b1) begin
          expect_bit({"m_axis_tx_tvalid ", when}, m_axis_tx_tvalid, 1'b0);
          expect_bit({"irq ", when}, irq, 1'b0);
        end

        // first edge after reset
      end else if (rst_prev !== 1'b1) begin
        expect_bit("s_axis_tx_tready on the first edge after reset", s_axis_tx_tready, 1'b0);
        expect_bit("s_axis_obs_tready on the first edge after reset", s_axis_obs_tready, 1'b0);
        expect_bit("pready on the first edge after reset", pready, 1'b0);

        // out of reset
      end else begin
        expect_bit("s_axis_tx_tready out of reset", s_axis_tx_tready, 1'b1);
        expect_bit("s_axis_obs_tready out of reset", s_axis_obs_tready, 1'b1);
        if ($isunknown(irq)) fail($sformatf("irq is %b", irq));
      end

      // output valid is the accepted input valid delayed by the latency
      want_valid = rst_now === 1'b1 ? accepted[OutLatency-1] : 1'b0;
      if ((rst_now === 1'b1 || rst_prev !== 1'b1) && m_axis_tx_tvalid !== want_valid)
        fail($sformatf(
             "m_axis_tx_tvalid is %b, expected %b from the input %0d cycles earlier",
             m_axis_tx_tvalid,
             want_valid,
             OutLatency
             ));
      if (m_axis_tx_tvalid !== 1'b1 && m_axis_tx_tdata !== '0)
        fail($sformatf(
             "m_axis_tx_tdata is %032h while m_axis_tx_tvalid is %b",
             m_axis_tx_tdata,
             m_axis_tx_tvalid
             ));
      if (m_axis_tx_tvalid === 1'b1 && $isunknown(m_axis_tx_tdata))
        fail($sformatf("m_axis_tx_tdata is %032h while valid", m_axis_tx_tdata));
    end

    taken = rst_now === 1'b1 && s_axis_tx_tvalid === 1'b1 && s_axis_tx_tready === 1'b1;
    if (taken) beats_in++;
    if (m_axis_tx_tvalid === 1'b1) beats_out++;
    if (rst_now !== 1'b1) accepted <= '0;
    else accepted <= {accepted[OutLatency-2:0], taken};
    rst_prev <= rst_now;
    armed    <= 1'b1;
  end

endmodule
