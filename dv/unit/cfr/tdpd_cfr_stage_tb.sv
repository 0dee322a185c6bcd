// =============================================================================
// tdpd_cfr_stage_tb.sv : CFR stage outputs across resets against the model
// =============================================================================

module tdpd_cfr_stage_tb;
  import tdpd_pkg::*;

  localparam int unsigned MaxReports = 20;
  localparam logic [3:0] CheckA = 4'd1;
  localparam logic [3:0] CheckB = 4'd2;
  localparam logic [3:0] CheckOut = 4'd4;

  logic clk;
  logic rst_n;
  logic tx_ready;

  tdpd_cfg_if cfg ();
  tdpd_stream_if tx_in ();
  tdpd_stream_if tx_out ();
  tdpd_win_if win ();
  tdpd_envsrc_if env_src ();

  tdpd_cfr dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .tx_ready(tx_ready),
      .cfg     (cfg.cfr),
      .in      (tx_in.snk),
      .out     (tx_out.src),
      .win     (win.dev),
      .env_src (env_src.cfr)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Stimulus and comparison, one file line per edge
  // ---------------------------------------------------------------------------
  // The stage outputs are read through the hierarchy, because the ports show
  // only valid beats and every beat leaves a stage with its samples.
  initial begin
    string                       stim_path;
    string                       exp_path;
    int                          stim_file;
    int                          exp_file;
    int                          fields;
    int unsigned                 cycle;
    int unsigned                 errors;
    int unsigned                 compared;
    int unsigned                 nonzero_idle;
    logic                        s_rst_n;
    logic                        s_valid;
    logic        [BeatWidth-1:0] s_data;
    logic                        s_enable_a;
    logic        [         15:0] s_threshold_a;
    logic        [          3:0] s_generators_a;
    logic                        s_enable_b;
    logic        [         15:0] s_threshold_b;
    logic        [          3:0] s_generators_b;
    logic                        s_clip_enable;
    logic        [         15:0] s_clip_level;
    logic                        s_drain_req;
    logic                        s_req;
    logic                        s_write;
    logic        [         15:0] s_addr;
    logic        [         31:0] s_wdata;
    logic        [          3:0] s_wstrb;
    logic        [          3:0] e_check;
    logic        [BeatWidth-1:0] e_stage_a;
    logic        [BeatWidth-1:0] e_stage_b;
    logic                        e_valid;
    logic        [BeatWidth-1:0] e_data;
    logic        [BeatWidth-1:0] got_a;
    logic        [BeatWidth-1:0] got_b;
    logic                        bad;

    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "missing +stim=FILE");
    if (!$value$plusargs("exp=%s", exp_path)) $fatal(1, "missing +exp=FILE");
    stim_file = $fopen(stim_path, "r");
    exp_file  = $fopen(exp_path, "r");
    if (stim_file == 0 || exp_file == 0) $fatal(1, "cannot open %s or %s", stim_path, exp_path);

    cfg.cfg              = '0;
    cfg.apply            = 1'b0;
    cfg.structure_change = 1'b0;
    cfg.drain_req        = 1'b0;
    win.req              = 1'b0;
    win.write            = 1'b0;
    win.addr             = '0;
    win.wdata            = '0;
    win.wstrb            = '0;
    rst_n                = 1'b0;
    tx_in.valid          = 1'b0;
    tx_in.data           = '0;

    cycle                = 0;
    errors               = 0;
    compared             = 0;
    nonzero_idle         = 0;
    forever begin
      fields = $fscanf(
          stim_file,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          s_rst_n,
          s_valid,
          s_data,
          s_enable_a,
          s_threshold_a,
          s_generators_a,
          s_enable_b,
          s_threshold_b,
          s_generators_b,
          s_clip_enable,
          s_clip_level,
          s_drain_req,
          s_req,
          s_write,
          s_addr,
          s_wdata,
          s_wstrb
      );
      if (fields == -1) break;
      if (fields != 17) $fatal(1, "stimulus line %0d is malformed", cycle + 1);

      rst_n                           = s_rst_n;
      tx_in.valid                     = s_valid;
      tx_in.data                      = group_t'(s_data);
      cfg.cfg.cfr.stage[0].enable     = s_enable_a;
      cfg.cfg.cfr.stage[0].threshold  = s_threshold_a;
      cfg.cfg.cfr.stage[0].generators = s_generators_a;
      cfg.cfg.cfr.stage[1].enable     = s_enable_b;
      cfg.cfg.cfr.stage[1].threshold  = s_threshold_b;
      cfg.cfg.cfr.stage[1].generators = s_generators_b;
      cfg.cfg.cfr.clip_enable         = s_clip_enable;
      cfg.cfg.cfr.clip_level          = s_clip_level;
      cfg.drain_req                   = s_drain_req;
      win.req                         = s_req;
      win.write                       = s_write;
      win.addr                        = s_addr;
      win.wdata                       = s_wdata;
      win.wstrb                       = s_wstrb;

      @(posedge clk);
      @(negedge clk);

      fields = $fscanf(exp_file, "%h %h %h %h %h\n", e_check, e_stage_a, e_stage_b, e_valid,
                       e_data);
      if (fields != 5) $fatal(1, "expected file ends before the stimulus at cycle %0d", cycle);

      got_a = BeatWidth'(dut.stage_out[0].data);
      got_b = BeatWidth'(dut.stage_out[1].data);
      bad   = 1'b0;
      if ((e_check & CheckA) != 0 && got_a !== e_stage_a) bad = 1'b1;
      if ((e_check & CheckB) != 0 && got_b !== e_stage_b) bad = 1'b1;
      if ((e_check & CheckOut) != 0 &&
          (tx_out.valid !== e_valid || BeatWidth'(tx_out.data) !== e_data))
        bad = 1'b1;
      if (e_check != 0) compared++;
      if (e_check != 0 && !dut.stage_out[0].valid && e_stage_a != '0) nonzero_idle++;
      if (bad) begin
        errors++;
        if (errors <= MaxReports) begin
          $error({"cycle %0d: got stage A %h stage B %h out %b %h\n",
                  "  expected stage A %h stage B %h out %b %h (check %h)"}, cycle, got_a, got_b,
                 tx_out.valid, BeatWidth'(tx_out.data), e_stage_a, e_stage_b, e_valid, e_data,
                 e_check);
        end
      end
      cycle++;
    end

    if ($fscanf(exp_file, "%h", e_check) != -1)
      $fatal(1, "expected file continues past the %0d stimulus cycles", cycle);
    if (compared == 0) $fatal(1, "no cycle was compared");
    if (nonzero_idle == 0) $fatal(1, "no pulse reached a stage A beat that is not valid");
    if (errors != 0) $fatal(1, "CFR stage FAIL: %0d of %0d cycles differ", errors, compared);
    $display("CFR stage PASS: %0d cycles compared, %0d idle beats carried a pulse", compared,
             nonzero_idle);
    $finish;
  end

  tdpd_unit_watchdog u_watchdog (.clk(clk));

endmodule
