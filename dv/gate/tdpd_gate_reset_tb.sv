// =============================================================================
// tdpd_gate_reset_tb.sv : control outputs known after reset from unknown state
// =============================================================================

module tdpd_gate_reset_tb;
  import tdpd_pkg::BeatWidth;
  import tdpd_pkg::EnvBeatWidth;
  import tdpd_pkg::EnvFillCycles;
  import tdpd_pkg::ApbAddrWidth;

  localparam int unsigned DefaultResetCycles = 16;
  localparam int unsigned IdleCycles = 200;
  localparam logic [31:0] IdValue = 32'h5444_5044;
  localparam int unsigned ApbTimeout = 64;

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------
  localparam realtime HighTime = 1357ps;
  localparam realtime LowTime = 1356ps;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always begin
    #(LowTime) clk = 1'b1;
    #(HighTime) clk = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Block under test
  // ---------------------------------------------------------------------------
  logic                    s_axis_tx_tready;
  logic                    m_axis_tx_tvalid;
  logic [   BeatWidth-1:0] m_axis_tx_tdata;
  logic                    m_axis_env_tvalid;
  logic [EnvBeatWidth-1:0] m_axis_env_tdata;
  logic                    s_axis_obs_tready;
  logic                    psel = 1'b0;
  logic                    penable = 1'b0;
  logic                    pwrite = 1'b0;
  logic [ApbAddrWidth-1:0] paddr = '0;
  logic [            31:0] prdata;
  logic                    pready;
  logic                    pslverr;
  logic                    irq;

  tdpd_top u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tx_tvalid (1'b0),
      .s_axis_tx_tready (s_axis_tx_tready),
      .s_axis_tx_tdata  ('0),
      .m_axis_tx_tvalid (m_axis_tx_tvalid),
      .m_axis_tx_tdata  (m_axis_tx_tdata),
      .m_axis_env_tvalid(m_axis_env_tvalid),
      .m_axis_env_tdata (m_axis_env_tdata),
      .s_axis_obs_tvalid(1'b0),
      .s_axis_obs_tready(s_axis_obs_tready),
      .s_axis_obs_tdata ('0),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (32'h0),
      .pstrb            (4'h0),
      .pprot            (3'h0),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic [6:0] controls;
  assign controls = {
    m_axis_env_tvalid, m_axis_tx_tvalid, s_axis_tx_tready, s_axis_obs_tready, pready, pslverr, irq
  };

  int errors = 0;
  int edges = 0;
  int first_known = -1;

  function automatic string control_text();
    return $sformatf(
        "m_axis_env_tvalid %b, m_axis_tx_tvalid %b, s_axis_tx_tready %b, s_axis_obs_tready %b, pready %b, pslverr %b, irq %b",
        m_axis_env_tvalid,
        m_axis_tx_tvalid,
        s_axis_tx_tready,
        s_axis_obs_tready,
        pready,
        pslverr,
        irq
    );
  endfunction

  function automatic void fail(input string text);
    errors++;
    if (errors <= 20) $error("%s", text);
  endfunction

  // Outputs are read half a period after the edge, when the netlist has settled.
  task automatic check_known(input string when);
    if ($isunknown(controls)) fail($sformatf("%s: %s", when, control_text()));
  endtask

  // pslverr is left out, because reset does not define it
  task automatic expect_low(input string when);
    if ({controls[6:2], controls[0]} !== 6'b0)
      fail($sformatf("%s: %s, expected low", when, control_text()));
    if (m_axis_env_tdata !== '1)
      fail($sformatf("%s: supply codes %h, expected the highest", when, m_axis_env_tdata));
  endtask

  // The supply stream is valid from the first cycle after reset, with the
  // highest codes while the envelope path fills and known codes after it.
  task automatic check_supply(input string when, input int cycle);
    if (m_axis_env_tvalid !== 1'b1)
      fail($sformatf("%s: m_axis_env_tvalid %b, expected high", when, m_axis_env_tvalid));
    if (cycle < EnvFillCycles && m_axis_env_tdata !== '1)
      fail($sformatf("%s: supply codes %h in fill beat %0d", when, m_axis_env_tdata, cycle));
    if ($isunknown(m_axis_env_tdata))
      fail($sformatf("%s: supply codes %h unknown", when, m_axis_env_tdata));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int reset_cycles;
    int waited;

    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = DefaultResetCycles;
    $display("reset held for %0d rising edges from unknown state", reset_cycles);

    // reset, counting the edges until every control output is known
    repeat (reset_cycles) begin
      @(posedge clk);
      edges++;
      @(negedge clk);
      if (first_known < 0 && !$isunknown(controls)) first_known = edges;
      if (first_known >= 0) check_known($sformatf("reset edge %0d", edges));
    end
    if (first_known < 0) $display("control outputs still unknown after %0d reset edges", edges);
    else $display("control outputs known from reset edge %0d on", first_known);
    check_known($sformatf("end of reset (%0d edges)", reset_cycles));
    expect_low($sformatf("end of reset (%0d edges)", reset_cycles));

    // idle after release
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int cycle = 0; cycle < IdleCycles; cycle++) begin
      @(negedge clk);
      check_known("idle after reset");
      check_supply("idle after reset", cycle);
    end
    if (m_axis_tx_tvalid !== 1'b0 || irq !== 1'b0)
      fail($sformatf("idle after reset: %s", control_text()));

    // one register read, which must complete with the identifier
    @(posedge clk);
    psel  <= 1'b1;
    paddr <= '0;
    @(posedge clk);
    penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (pready !== 1'b1 && waited < ApbTimeout);
    if (pready !== 1'b1) fail("ID read: pready never rose");
    else if (pslverr !== 1'b0 || prdata !== IdValue)
      fail($sformatf("ID read: prdata %h pslverr %b, expected %h and 0", prdata, pslverr, IdValue));
    psel    <= 1'b0;
    penable <= 1'b0;
    repeat (4) begin
      @(negedge clk);
      check_known("after the ID read");
    end

    if (errors == 0) begin
      $display("GATE RESET PASS");
      $finish;
    end
    $display("GATE RESET FAIL %0d", errors);
    $fatal(1, "control outputs unknown or wrong after reset");
  end

endmodule
