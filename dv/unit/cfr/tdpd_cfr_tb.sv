// =============================================================================
// tdpd_cfr_tb.sv : CFR unit testbench against the cycle model
// =============================================================================

module tdpd_cfr_tb;
  import tdpd_pkg::*;

  localparam int unsigned MaxReports = 20;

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
  // Envelope source against the clip output
  // ---------------------------------------------------------------------------
  // A group handed to the envelope at an edge leaves the clip five edges
  // later. It is zero in a beat that is not valid. Below the level handed
  // over with it, it equals the clip output, and above that level the output
  // is within the clip's bound of L + 2.
  localparam int unsigned ClipCycles = 5;

  typedef struct {
    group_t                              v;
    logic                                enable;
    logic [tdpd_cfr_pkg::LevelWidth-1:0] level;
  } env_tap_t;

  env_tap_t    env_tap          [ClipCycles];
  int unsigned live_edges = 0;
  int unsigned hook_errors = 0;
  int unsigned hook_checked = 0;

  function automatic logic [2*SampleWidth:0] magnitude_sq(sample_t x);
    return (2 * SampleWidth + 1)'(x.i * x.i) + (2 * SampleWidth + 1)'(x.q * x.q);
  endfunction

  always @(posedge clk) begin
    if (live_edges >= ClipCycles + 1) begin
      env_tap_t entry;
      entry = env_tap[ClipCycles-1];
      for (int l = 0; l < Lanes; l++) begin
        logic bad;
        logic [2*SampleWidth:0] level_sq;
        logic [2*SampleWidth:0] bound_sq;
        level_sq = (2 * SampleWidth + 1)'(entry.level) * (2 * SampleWidth + 1)'(entry.level);
        bound_sq = (2 * SampleWidth + 1)'(entry.level + 2);
        bound_sq = bound_sq * bound_sq;
        if (!tx_out.valid) bad = (entry.v[l] !== '0);
        else if (entry.enable && magnitude_sq(entry.v[l]) > level_sq)
          bad = (magnitude_sq(tx_out.data[l]) > bound_sq);
        else bad = (tx_out.data[l] !== entry.v[l]);
        if (bad) begin
          hook_errors++;
          if (hook_errors <= MaxReports) begin
            $error("envelope source lane %0d: v %h, enable %b, level %h, clip output %h valid %b",
                   l, entry.v[l], entry.enable, entry.level, tx_out.data[l], tx_out.valid);
          end
        end
      end
      hook_checked++;
    end
    live_edges = rst_n ? live_edges + 1 : 0;
    for (int d = ClipCycles - 1; d > 0; d--) env_tap[d] = env_tap[d-1];
    env_tap[0] = '{env_src.v, env_src.clip_enable, env_src.clip_level};
  end

  // ---------------------------------------------------------------------------
  // Stimulus and comparison, one file line per edge
  // ---------------------------------------------------------------------------
  initial begin
    string                       stim_path;
    string                       exp_path;
    int                          stim_file;
    int                          exp_file;
    int                          fields;
    int unsigned                 cycle;
    int unsigned                 errors;
    int unsigned                 compared;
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
    logic                        e_ready;
    logic                        e_valid;
    logic        [BeatWidth-1:0] e_data;
    logic                        e_ack;
    logic                        e_err;
    logic        [         31:0] e_rdata;
    logic        [          7:0] e_events;
    logic                        e_drained;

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

      fields = $fscanf(
          exp_file,
          "%h %h %h %h %h %h %h %h\n",
          e_ready,
          e_valid,
          e_data,
          e_ack,
          e_err,
          e_rdata,
          e_events,
          e_drained
      );
      if (fields != 8) $fatal(1, "expected file ends before the stimulus at cycle %0d", cycle);

      if (tx_ready !== e_ready || tx_out.valid !== e_valid || BeatWidth'(tx_out.data) !== e_data ||
          win.ack !== e_ack || win.err !== e_err || win.rdata !== e_rdata ||
          win.events !== e_events || cfg.drained !== e_drained) begin
        errors++;
        if (errors <= MaxReports) begin
          $error({"cycle %0d: got ready %b valid %b data %h ack %b err %b rdata %h events %h %b\n",
                  "  expected ready %b valid %b data %h ack %b err %b rdata %h events %h %b"},
                 cycle, tx_ready, tx_out.valid, BeatWidth'(tx_out.data), win.ack, win.err,
                 win.rdata, win.events, cfg.drained, e_ready, e_valid, e_data, e_ack, e_err,
                 e_rdata, e_events, e_drained);
        end
      end
      compared++;
      cycle++;
    end

    if ($fscanf(exp_file, "%h", e_ready) != -1)
      $fatal(1, "expected file continues past the %0d stimulus cycles", cycle);
    if (compared == 0) $fatal(1, "no cycle was compared");
    if (errors != 0) $fatal(1, "CFR unit FAIL: %0d of %0d cycles differ", errors, compared);
    if (hook_checked == 0) $fatal(1, "envelope source never checked");
    if (hook_errors != 0)
      $fatal(1, "CFR unit FAIL: envelope source wrong in %0d lanes", hook_errors);
    $display("CFR unit PASS: %0d cycles compared", compared);
    $finish;
  end

  tdpd_unit_watchdog u_watchdog (.clk(clk));

endmodule
