// =============================================================================
// tdpd_env_tb.sv : envelope unit testbench against the expected stream
// =============================================================================

module tdpd_env_tb;
  import tdpd_pkg::*;

  localparam int unsigned MaxReports = 20;
  localparam int unsigned StimFields = 18;
  localparam int unsigned ExpFields = 7;

  logic                    clk;
  logic                    rst_n;
  logic                    m_axis_env_tvalid;
  logic [EnvBeatWidth-1:0] m_axis_env_tdata;
  logic                    clamped;

  tdpd_cfg_if cfg ();
  tdpd_envsrc_if src ();
  tdpd_win_if win ();

  tdpd_env dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg.env),
      .src              (src.env),
      .win              (win.dev),
      .m_axis_env_tvalid(m_axis_env_tvalid),
      .m_axis_env_tdata (m_axis_env_tdata),
      .clamped          (clamped)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Stimulus and comparison, one file line per edge
  // ---------------------------------------------------------------------------
  initial begin
    string                                           stim_path;
    string                                           exp_path;
    int                                              stim_file;
    int                                              exp_file;
    int                                              fields;
    int unsigned                                     cycle;
    int unsigned                                     errors;
    int unsigned                                     compared;
    int unsigned                                     filled;
    int unsigned                                     coded;
    logic                                            s_rst_n;
    logic        [   BeatWidth-1:0]                  s_v;
    logic                                            s_clip_enable;
    logic        [            15:0]                  s_clip_level;
    logic                                            s_apply;
    logic                                            s_enable;
    logic        [            15:0]                  s_const_code;
    logic                                            s_bank;
    logic        [            15:0]                  s_delay;
    logic        [            15:0]                  s_floor_code;
    logic        [            15:0]                  s_ceiling_code;
    logic        [ EnvFirCoefs-1:0][EnvFirWidth-1:0] s_fir;
    logic                                            s_shadow_bank;
    logic                                            s_req;
    logic                                            s_write;
    logic        [            15:0]                  s_addr;
    logic        [            31:0]                  s_wdata;
    logic        [             3:0]                  s_wstrb;
    logic                                            e_valid;
    logic        [EnvBeatWidth-1:0]                  e_data;
    logic                                            e_clamped;
    logic                                            e_ack;
    logic                                            e_err;
    logic        [            31:0]                  e_rdata;
    logic        [   WinEvents-1:0]                  e_events;

    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "missing +stim=FILE");
    if (!$value$plusargs("exp=%s", exp_path)) $fatal(1, "missing +exp=FILE");
    stim_file = $fopen(stim_path, "r");
    exp_file  = $fopen(exp_path, "r");
    if (stim_file == 0 || exp_file == 0) $fatal(1, "cannot open %s or %s", stim_path, exp_path);

    cfg.cfg              = '0;
    cfg.cfg.env          = '0;
    cfg.apply            = 1'b0;
    cfg.structure_change = 1'b0;
    cfg.drain_req        = 1'b0;
    cfg.env_shadow_bank  = 1'b0;
    src.v                = '0;
    src.clip_enable      = 1'b0;
    src.clip_level       = '0;
    win.req              = 1'b0;
    win.write            = 1'b0;
    win.addr             = '0;
    win.wdata            = '0;
    win.wstrb            = '0;
    rst_n                = 1'b0;

    cycle                = 0;
    errors               = 0;
    compared             = 0;
    filled               = 0;
    coded                = 0;
    forever begin
      fields = $fscanf(
          stim_file,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          s_rst_n,
          s_v,
          s_clip_enable,
          s_clip_level,
          s_apply,
          s_enable,
          s_const_code,
          s_bank,
          s_delay,
          s_floor_code,
          s_ceiling_code,
          s_fir,
          s_shadow_bank,
          s_req,
          s_write,
          s_addr,
          s_wdata,
          s_wstrb
      );
      if (fields == -1) break;
      if (fields != StimFields) $fatal(1, "stimulus line %0d is malformed", cycle + 1);

      rst_n                    = s_rst_n;
      src.v                    = group_t'(s_v);
      src.clip_enable          = s_clip_enable;
      src.clip_level           = s_clip_level[SampleWidth-2:0];
      cfg.apply                = s_apply;
      cfg.cfg.env.enable       = s_enable;
      cfg.cfg.env.const_code   = s_const_code;
      cfg.cfg.env.bank         = s_bank;
      cfg.cfg.env.delay        = s_delay[EnvDelayWidth-1:0];
      cfg.cfg.env.floor_code   = s_floor_code;
      cfg.cfg.env.ceiling_code = s_ceiling_code;
      cfg.cfg.env.fir          = s_fir;
      cfg.env_shadow_bank      = s_shadow_bank;
      win.req                  = s_req;
      win.write                = s_write;
      win.addr                 = s_addr;
      win.wdata                = s_wdata;
      win.wstrb                = s_wstrb;

      @(posedge clk);
      @(negedge clk);

      fields = $fscanf(
          exp_file,
          "%h %h %h %h %h %h %h\n",
          e_valid,
          e_data,
          e_clamped,
          e_ack,
          e_err,
          e_rdata,
          e_events
      );
      if (fields != ExpFields)
        $fatal(1, "expected file ends before the stimulus at cycle %0d", cycle);

      if (m_axis_env_tvalid !== e_valid || m_axis_env_tdata !== e_data || clamped !== e_clamped ||
          win.ack !== e_ack || win.err !== e_err || win.rdata !== e_rdata ||
          win.events !== e_events) begin
        errors++;
        if (errors <= MaxReports) begin
          $error({"cycle %0d: got valid %b data %h clamped %b ack %b err %b rdata %h events %h\n",
                  "  expected valid %b data %h clamped %b ack %b err %b rdata %h events %h"}, cycle,
                   m_axis_env_tvalid, m_axis_env_tdata, clamped, win.ack, win.err, win.rdata,
                   win.events, e_valid, e_data, e_clamped, e_ack, e_err, e_rdata, e_events);
        end
      end
      compared++;
      if (e_valid && e_data == '1) filled++;
      if (e_valid && e_data != '1) coded++;
      cycle++;
    end

    if ($fscanf(exp_file, "%h", e_valid) != -1)
      $fatal(1, "expected file continues past the %0d stimulus cycles", cycle);
    if (compared == 0 || coded == 0) $fatal(1, "no supply code was compared");
    if (errors != 0) $fatal(1, "envelope unit FAIL: %0d of %0d cycles differ", errors, compared);
    $display("envelope unit PASS: %0d cycles compared, %0d beats with codes, %0d beats of 0xFFFF",
             compared, coded, filled);
    $finish;
  end

  tdpd_unit_watchdog u_watchdog (.clk(clk));

endmodule
