// =============================================================================
// tdpd_align_tb.sv : unit testbench of the alignment unit
// =============================================================================

module tdpd_align_tb;
  import tdpd_pkg::*;

  localparam int unsigned MaxLength = CapDepth;
  localparam int unsigned Fields = 34;

  // window offsets
  localparam logic [15:0] AddrControl   = 16'h0000;
  localparam logic [15:0] AddrLength    = 16'h0004;
  localparam logic [15:0] AddrStatus    = 16'h0008;
  localparam logic [15:0] AddrLag       = 16'h000C;
  localparam logic [15:0] AddrFraction  = 16'h0010;
  localparam logic [15:0] AddrQuality   = 16'h0024;
  localparam logic [15:0] AddrCurvature = 16'h0028;
  localparam logic [15:0] AddrGain      = 16'h002C;
  localparam logic [15:0] AddrPhase     = 16'h0030;
  localparam logic [15:0] AddrNormRe    = 16'h0034;
  localparam logic [15:0] AddrNormIm    = 16'h0038;
  localparam logic [15:0] AddrCycles    = 16'h005C;
  localparam logic [15:0] AddrParabola  = 16'h0060;
  localparam logic [15:0] AddrDelay     = 16'h0064;
  localparam logic [15:0] AddrUnmapped  = 16'h0068;

  // status bits
  localparam int unsigned StBusy      = 0;
  localparam int unsigned StDone      = 1;
  localparam int unsigned StPhaseHold = 8;
  localparam int unsigned StDelayHold = 10;
  localparam int unsigned StDecimation = 14;

  // fields of a case line, settings first, then the model results
  localparam int unsigned CaseLength       = 1;
  localparam int unsigned CaseWindow       = 2;
  localparam int unsigned CaseQuality      = 3;
  localparam int unsigned CaseUniqueRatio  = 4;
  localparam int unsigned CaseMinCurvature = 5;
  localparam int unsigned CaseNormRe       = 6;
  localparam int unsigned CaseNormIm       = 7;
  localparam int unsigned CaseApply        = 8;
  localparam int unsigned ExpFail          = 9;
  localparam int unsigned ExpReason        = 10;
  localparam int unsigned ExpLag           = 11;
  localparam int unsigned ExpFraction      = 12;
  localparam int unsigned ExpQuality       = 13;
  localparam int unsigned ExpCurvature     = 14;
  localparam int unsigned ExpPhase         = 15;
  localparam int unsigned ExpFactorRe      = 16;
  localparam int unsigned ExpFactorIm      = 17;
  localparam int unsigned ExpBlock         = 18;
  localparam int unsigned ExpErr           = 19;
  localparam int unsigned ExpRef           = 20;
  localparam int unsigned ExpObs           = 21;
  localparam int unsigned ExpGainRe        = 22;
  localparam int unsigned ExpGainIm        = 23;
  localparam int unsigned ExpParabola      = 24;
  localparam int unsigned TrueDelay        = 25;
  localparam int unsigned CheckAccuracy    = 26;
  localparam int unsigned CaseShift        = 27;
  localparam int unsigned CaseInject       = 28;
  localparam int unsigned ExpDelay         = 29;
  localparam int unsigned ExpDelayHold     = 30;
  localparam int unsigned ExpPhaseHold     = 31;
  localparam int unsigned CaseDecimation   = 32;
  localparam int unsigned CaseObsFirst     = 33;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  tdpd_cfg_if cfg ();
  tdpd_alignctl_if alignctl ();
  tdpd_caprd_if caprd ();
  tdpd_aligned_if aligned ();
  tdpd_win_if win ();
  tdpd_capctl_if capctl ();

  // r and n_0 of the capture, as the capture unit reports them
  logic        [   DecimWidth-1:0] decimation;
  logic signed [ObsFirstWidth-1:0] obs_first;

  assign capctl.decimation = decimation;
  assign capctl.obs_first  = obs_first;

  // A stop can be placed exactly in the cycle in which the checks of a
  // correlation end, the cycle of the delay update. An apply can be placed there,
  // 200 cycles after the start, in the cycle after the delay hold is read, or in
  // the cycle after the phase hold is read.
  logic              apply_request;
  logic              stop_request;
  logic        [2:0] inject_apply;
  logic              inject_stop;
  logic              update_cycle;
  logic              apply_cycle;
  logic              phase_read;
  int unsigned       pass_cycles;
  int unsigned       injected;

  always @(posedge clk) begin
    phase_read  <= dut.u_solve.cordic_done && !dut.u_solve.cordic_rotate;
    pass_cycles <= alignctl.start ? 0 : pass_cycles + 1;
    if (apply_cycle) injected <= injected + 1;
  end

  assign update_cycle = dut.solve_done && dut.counting;
  assign apply_cycle  = ((inject_apply == 3'd3) && update_cycle)
      || ((inject_apply == 3'd4) && (pass_cycles == 200))
      || ((inject_apply == 3'd5) && dut.u_solve.taps_start)
      || ((inject_apply == 3'd6) && phase_read);
  assign cfg.apply = apply_request || apply_cycle;
  assign alignctl.stop = stop_request || (inject_stop && update_cycle);

  tdpd_align dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg.unit),
      .alignctl(alignctl.align),
      .capctl  (capctl.align),
      .caprd   (caprd.reader),
      .aligned (aligned.src),
      .win     (win.dev)
  );

  // ---------------------------------------------------------------------------
  // Capture read port model
  // ---------------------------------------------------------------------------
  logic        [31:0] mem_u          [MaxLength];
  logic        [31:0] mem_y          [MaxLength];
  logic        [31:0] mem_o          [MaxLength];
  logic        [31:0] mem_z          [MaxLength];
  logic        [31:0] exp_u          [MaxLength];
  logic        [31:0] exp_y          [MaxLength];
  logic        [ 3:0] exp_observed   [MaxLength];
  int unsigned        capture_length;
  int unsigned        ready_percent;
  group_t             rsp_queue      [        $];
  int unsigned        rsp_delay      [        $];
  int unsigned        now;
  int unsigned        due;
  int unsigned        errors;

  always @(posedge clk) begin
    if (!rst_n) begin
      caprd.req_ready <= 1'b0;
      caprd.rsp_valid <= 1'b0;
      now = 0;
    end else begin
      caprd.rsp_valid <= 1'b0;
      if (caprd.req_valid && caprd.req_ready) begin
        group_t word;
        if ((caprd.req_word + 1) * 4 > capture_length) begin
          $error("read of word %0d beyond the capture", caprd.req_word);
          errors++;
        end
        if ((caprd.req_buf == BUF_OBS) && (decimation != 0)
            && (caprd.req_word >= (capture_length >> (decimation + 2)) + 1)) begin
          $error("observation read of word %0d beyond the %0d words written at r = %0d",
                 caprd.req_word, (capture_length >> (decimation + 2)) + 1, decimation);
          errors++;
        end
        for (int lane = 0; lane < Lanes; lane++) begin
          int unsigned index;
          index = 4 * caprd.req_word + lane;
          case (caprd.req_buf)
            BUF_U:   word[lane] = mem_u[index];
            BUF_Y:   word[lane] = mem_y[index];
            default: word[lane] = mem_o[index];
          endcase
        end
        // responses stay in order, each one to four cycles after its request
        due = now + 1 + $urandom_range(0, 3);
        if ((rsp_delay.size() != 0) && (due <= rsp_delay[$])) due = rsp_delay[$] + 1;
        rsp_queue.push_back(word);
        rsp_delay.push_back(due);
      end
      if ((rsp_delay.size() != 0) && (rsp_delay[0] <= now + 1)) begin
        caprd.rsp_valid <= 1'b1;
        caprd.rsp_data  <= rsp_queue.pop_front();
        void'(rsp_delay.pop_front());
      end
      now++;
      caprd.req_ready <= ($urandom_range(0, 99) < ready_percent);
    end
  end

  // ---------------------------------------------------------------------------
  // Stream checker
  // ---------------------------------------------------------------------------
  int unsigned received;
  int unsigned received_observed;
  int unsigned expect_block;
  logic        check_stream;
  int unsigned engine_ready_percent;
  logic        observed_pattern   [MaxLength];

  // cycles from the first tuple offered to the last one taken
  int unsigned stream_first_cycle;
  int unsigned stream_last_cycle;

  // evaluate sums formed again from the tuples as taken
  longint unsigned tuple_err;
  longint unsigned tuple_ref;
  longint unsigned tuple_obs;

  always @(posedge clk) begin
    aligned.ready_pachar <= ($urandom_range(0, 99) < engine_ready_percent);
    aligned.ready_learn  <= ($urandom_range(0, 99) < engine_ready_percent);
  end

  always @(posedge clk) begin
    if (rst_n && aligned.valid
        && (!aligned.take_pachar || aligned.ready_pachar)
        && (!aligned.take_learn || aligned.ready_learn)) begin
      if (check_stream) begin
        if (received >= expect_block) begin
          $error("tuple %0d beyond the block of %0d", received, expect_block);
          errors++;
        end else begin
          if ((aligned.z !== sample_t'(mem_z[received]))
              || (aligned.u !== sample_t'(exp_u[received]))
              || (aligned.yc !== sample_t'(exp_y[received]))
              || (aligned.observed !== exp_observed[received][0])
              || (aligned.first !== (received == 0))
              || (aligned.last !== (received == expect_block - 1))) begin
            if (errors < 20) begin
              $error("%s", $sformatf({"tuple %0d: z %h expected %h, u %h expected %h, ",
                                      "y %h expected %h, observed %b expected %b, ",
                                      "first %b last %b"}, received, aligned.z,
                                     mem_z[received], aligned.u, exp_u[received], aligned.yc,
                                     exp_y[received], aligned.observed,
                                     exp_observed[received][0], aligned.first, aligned.last));
            end
            errors++;
          end
          observed_pattern[received] = aligned.observed;
          if (aligned.observed === 1'b1) begin
            longint signed u_i;
            longint signed u_q;
            longint signed z_i;
            longint signed z_q;
            u_i = aligned.u.i;
            u_q = aligned.u.q;
            z_i = aligned.z.i;
            z_q = aligned.z.q;
            tuple_err += longint'((u_i - z_i) * (u_i - z_i) + (u_q - z_q) * (u_q - z_q));
            tuple_ref += longint'(u_i * u_i + u_q * u_q);
            tuple_obs += longint'(z_i * z_i + z_q * z_q);
            received_observed++;
          end
        end
      end
      received++;
    end
  end

  // The measurement follows every block that draws random numbers, so that
  // the seeds of those blocks stay as they were.
  always @(posedge clk) begin
    if (rst_n && aligned.valid && aligned.first && (received == 0)) stream_first_cycle <= now;
    if (rst_n && aligned.valid && aligned.last
        && (!aligned.take_pachar || aligned.ready_pachar)
        && (!aligned.take_learn || aligned.ready_learn)) begin
      stream_last_cycle <= now;
    end
  end

  // observed positions from r, n_0 and the applied delay, which the expected
  // tuples of the model must also meet
  task automatic check_pattern(input int c, input int unsigned block, input int r,
                               input int n0, input longint signed delay);
    int rate;
    int lag;
    int wrong;
    rate  = 1 << r;
    lag   = int'(delay >>> FracBits);
    wrong = 0;
    for (int t = 0; t < block; t++) begin
      int position;
      logic want;
      position = (r == 0) ? t + int'(CapLeadIn) + lag : t + 4 + int'(CapLeadIn) + lag;
      want = (((position - n0) & (rate - 1)) == 0);
      if (observed_pattern[t] !== want) wrong++;
    end
    check($sformatf("case %0d tuples off their observed positions", c), wrong, 0);
    check($sformatf("case %0d observed tuples", c), received_observed, block >> r);
  endtask

  covergroup decimation_group with function sample (int r, int n0_low, int fail);
    decimation_rate: coverpoint r {bins r[] = {[0 : 3]};}
    first_position: coverpoint n0_low {
      bins aligned = {0};
      bins off[] = {[1 : 3]};
      bins deep = {[4 : 31]};
    }
    outcome: coverpoint fail {bins ok = {0}; bins failed = {1};}
    rate_outcome: cross decimation_rate, outcome;
  endgroup

  decimation_group decimation_cover = new();

  // ---------------------------------------------------------------------------
  // Register window access
  // ---------------------------------------------------------------------------
  task automatic window_access(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                               output logic [31:0] rdata);
    @(posedge clk);
    win.req   <= 1'b1;
    win.write <= write;
    win.addr  <= addr;
    win.wdata <= wdata;
    win.wstrb <= 4'hF;
    @(posedge clk);
    win.req <= 1'b0;
    while (!win.ack) @(posedge clk);
    rdata = win.rdata;
  endtask

  // Both stay 4-state so that an unknown output never compares equal to zero.
  function automatic logic signed [63:0] sign_extend(input logic [31:0] value, input int bits);
    logic signed [63:0] wide;
    wide = {32'h0, value} <<< (64 - bits);
    return wide >>> (64 - bits);
  endfunction

  task automatic check(input string what, input logic signed [63:0] got, input longint signed want);
    if (got !== want) begin
      $error("%s: got %0d, expected %0d", what, got, want);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Passes
  // ---------------------------------------------------------------------------
  task automatic run_pass(input pass_e pass, input int unsigned length, output logic fail,
                          output align_reason_e reason);
    @(posedge clk);
    alignctl.start      <= 1'b1;
    alignctl.pass       <= pass;
    alignctl.cap_length <= (CapAddrWidth + 1)'(length);
    @(posedge clk);
    alignctl.start <= 1'b0;
    while (!alignctl.done) @(posedge clk);
    fail   = alignctl.fail;
    reason = alignctl.reason;
  endtask

  // an evaluate pass stopped 3000 cycles into its correlation
  task automatic stop_pass(input int unsigned length, output logic fail,
                           output align_reason_e reason);
    @(posedge clk);
    alignctl.start      <= 1'b1;
    alignctl.pass       <= PASS_EVALUATE;
    alignctl.cap_length <= (CapAddrWidth + 1)'(length);
    @(posedge clk);
    alignctl.start <= 1'b0;
    repeat (3000) @(posedge clk);
    stop_request <= 1'b1;
    @(posedge clk);
    stop_request <= 1'b0;
    for (int t = 0; t < 64 && !alignctl.done; t++) @(posedge clk);
    check("stop done", alignctl.done, 1);
    fail   = alignctl.fail;
    reason = alignctl.reason;
  endtask

  string                dir;
  int                   plan;
  int                   count;
  longint               field  [Fields];
  logic                 fail;
  align_reason_e        reason;
  logic          [31:0] value;

  initial begin
    errors = 0;
    if (!$value$plusargs("READY=%d", ready_percent)) ready_percent = 70;
    engine_ready_percent = 100;
    check_stream         = 1'b0;
    capture_length       = 0;
    decimation           = '0;
    obs_first            = '0;
    cfg.cfg              = '0;
    apply_request        = 1'b0;
    inject_apply         = '0;
    inject_stop          = 1'b0;
    injected             = 0;
    pass_cycles          = 0;
    cfg.structure_change = 1'b0;
    alignctl.start       = 1'b0;
    alignctl.pass        = PASS_EVALUATE;
    alignctl.cap_length  = '0;
    stop_request         = 1'b0;
    win.req              = 1'b0;
    win.write            = 1'b0;
    win.addr             = '0;
    win.wdata            = '0;
    win.wstrb            = '0;
    if (!$value$plusargs("CASES=%s", dir)) dir = "build/align/cases";
    plan = $fopen({dir, "/cases.txt"}, "r");
    if (plan == 0) $fatal(1, "cannot open %s/cases.txt", dir);
    if ($fscanf(plan, "%d", count) != 1 || count < 1) $fatal(1, "no cases in %s/cases.txt", dir);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // delay hold after reset
    window_access(1'b0, AddrDelay, '0, value);
    check("delay after reset", sign_extend(value, 32), 0);
    window_access(1'b0, AddrStatus, '0, value);
    check("delay hold after reset", value[StDelayHold], 0);

    for (int c = 0; c < count; c++) begin
      for (int f = 0; f < Fields; f++) begin
        if ($fscanf(plan, "%d", field[f]) != 1) $fatal(1, "case %0d: field %0d missing", c, f);
      end
      $readmemh($sformatf("%s/case%0d_u.hex", dir, c), mem_u);
      $readmemh($sformatf("%s/case%0d_y.hex", dir, c), mem_y);
      $readmemh($sformatf("%s/case%0d_o.hex", dir, c), mem_o);
      if (field[ExpFail] == 0) $readmemh($sformatf("%s/case%0d_z.hex", dir, c), mem_z);
      decimation = DecimWidth'(field[CaseDecimation]);
      obs_first  = ObsFirstWidth'(field[CaseObsFirst]);

      // tuples of u and y as captured at R = 1, as moved by the model at R > 1
      if ((field[ExpFail] == 0) && (decimation != 0)) begin
        $readmemh($sformatf("%s/case%0d_su.hex", dir, c), exp_u);
        $readmemh($sformatf("%s/case%0d_sy.hex", dir, c), exp_y);
        $readmemh($sformatf("%s/case%0d_ob.hex", dir, c), exp_observed);
      end else begin
        for (int n = 0; n < MaxLength; n++) begin
          exp_u[n]        = mem_u[n];
          exp_y[n]        = mem_y[n];
          exp_observed[n] = 4'd1;
        end
      end
      capture_length              = int'(field[CaseLength]);
      cfg.cfg.align.window        = 13'(field[CaseWindow]);
      cfg.cfg.align.quality       = 16'(field[CaseQuality]);
      cfg.cfg.align.unique_ratio  = 8'(field[CaseUniqueRatio]);
      cfg.cfg.align.min_curvature = 16'(field[CaseMinCurvature]);
      cfg.cfg.align.norm.re       = CoefWidth'(field[CaseNormRe]);
      cfg.cfg.align.norm.im       = CoefWidth'(field[CaseNormIm]);
      cfg.cfg.align.delay_shift   = 4'(field[CaseShift]);
      if (field[CaseApply] != 0) begin
        @(posedge clk);
        apply_request <= 1'b1;
        @(posedge clk);
        apply_request <= 1'b0;
      end

      // evaluate pass: 1 stops it in its correlation, 2 stops it in the cycle in
      // which its checks end, 3 to 6 apply inside the correlation
      received          = 0;
      received_observed = 0;
      tuple_err         = 0;
      tuple_ref         = 0;
      tuple_obs         = 0;
      expect_block = (field[ExpFail] == 0) ? int'(field[ExpBlock]) : 0;
      check_stream = 1'b1;
      inject_stop  = (field[CaseInject] == 2);
      inject_apply = (field[CaseInject] >= 3) ? 3'(field[CaseInject]) : '0;
      injected     = 0;
      if (field[CaseInject] == 1) begin
        stop_pass(capture_length, fail, reason);
      end else begin
        run_pass(PASS_EVALUATE, capture_length, fail, reason);
      end
      inject_stop  = 1'b0;
      inject_apply = '0;
      if (field[CaseInject] >= 3) begin
        check($sformatf("case %0d applies in the correlation", c), injected, 1);
      end
      check($sformatf("case %0d fail", c), fail, field[ExpFail]);
      check($sformatf("case %0d reason", c), reason, field[ExpReason]);
      if (field[ExpFail] == 0) begin
        check($sformatf("case %0d tuples", c), received, expect_block);
        check($sformatf("case %0d block", c), alignctl.block_length, field[ExpBlock]);
        check($sformatf("case %0d err", c), alignctl.err_energy, field[ExpErr]);
        check($sformatf("case %0d ref", c), alignctl.ref_energy, field[ExpRef]);
        check($sformatf("case %0d obs", c), alignctl.obs_energy, field[ExpObs]);
        check($sformatf("case %0d err of the tuples", c), alignctl.err_energy, tuple_err);
        check($sformatf("case %0d ref of the tuples", c), alignctl.ref_energy, tuple_ref);
        check($sformatf("case %0d obs of the tuples", c), alignctl.obs_energy, tuple_obs);
        check_pattern(c, expect_block, int'(field[CaseDecimation]), int'(field[CaseObsFirst]),
                      field[ExpDelay]);
        window_access(1'b0, AddrLag, '0, value);
        check($sformatf("case %0d lag", c), sign_extend(value, 32), field[ExpLag]);
        window_access(1'b0, AddrFraction, '0, value);
        check($sformatf("case %0d fraction", c), sign_extend(value, 32), field[ExpFraction]);
        window_access(1'b0, AddrQuality, '0, value);
        check($sformatf("case %0d quality", c), value, field[ExpQuality]);
        window_access(1'b0, AddrCurvature, '0, value);
        check($sformatf("case %0d curvature", c), value, field[ExpCurvature]);
        window_access(1'b0, AddrPhase, '0, value);
        check($sformatf("case %0d phase", c), value, field[ExpPhase]);
        window_access(1'b0, AddrNormRe, '0, value);
        check($sformatf("case %0d norm re", c), sign_extend(value, 32), field[ExpFactorRe]);
        window_access(1'b0, AddrNormIm, '0, value);
        check($sformatf("case %0d norm im", c), sign_extend(value, 32), field[ExpFactorIm]);
        window_access(1'b0, AddrGain, '0, value);
        check($sformatf("case %0d gain re", c), sign_extend(value, 16), field[ExpGainRe]);
        check($sformatf("case %0d gain im", c), sign_extend(value >> 16, 16), field[ExpGainIm]);
        window_access(1'b0, AddrParabola, '0, value);
        check($sformatf("case %0d parabola", c), sign_extend(value, 32), field[ExpParabola]);
        window_access(1'b0, AddrCycles, '0, value);
        $display("case %0d: lag %0d fraction %0d, %0d cycles to the checks, %0d tuples in %0d %s",
                 c, field[ExpLag], field[ExpFraction], value, expect_block,
                 stream_last_cycle - stream_first_cycle + 1, "cycles");

        // with every read accepted the evaluate stream runs at one tuple per cycle
        if ((ready_percent == 100)
            && (stream_last_cycle - stream_first_cycle + 1 > expect_block + 40)) begin
          $error("case %0d: %0d tuples took %0d cycles", c, expect_block,
                 stream_last_cycle - stream_first_cycle + 1);
          errors++;
        end

        // estimate against the true delay, both in 1/4096 sample
        if (field[CheckAccuracy] != 0) begin
          longint signed miss;
          miss = 64 * (64 * field[ExpLag] + field[ExpFraction]) - field[TrueDelay];
          $display("case %0d: delay error %0.2f/64, parabola %0.2f/64", c, real'(miss) / 64.0,
                   real'(64 * (64 * field[ExpLag] + field[ExpParabola]) - field[TrueDelay]) / 64.0);
          if (miss > 64 || miss < -64) begin
            $error("case %0d: estimate misses the delay by more than 1/64 sample", c);
            errors++;
          end
        end

        // cycle budget of one alignment at a 4K window
        if (field[CaseWindow] == 4096 && value > 80_000) begin
          check($sformatf("case %0d cycles over the budget of 80000", c), value, 80_000);
        end

        // learn pass with engine backpressure
        engine_ready_percent = 60;
        received = 0;
        run_pass(PASS_LEARN, capture_length, fail, reason);
        check($sformatf("case %0d learn fail", c), fail, 0);
        check($sformatf("case %0d learn tuples", c), received, expect_block);
        engine_ready_percent = 100;
      end else begin
        check($sformatf("case %0d tuples", c), received, 0);
        window_access(1'b0, AddrLag, '0, value);
        check($sformatf("case %0d lag", c), sign_extend(value, 32), field[ExpLag]);
        window_access(1'b0, AddrFraction, '0, value);
        check($sformatf("case %0d fraction", c), sign_extend(value, 32), field[ExpFraction]);
        window_access(1'b0, AddrQuality, '0, value);
        check($sformatf("case %0d quality", c), value, field[ExpQuality]);
        window_access(1'b0, AddrCurvature, '0, value);
        check($sformatf("case %0d curvature", c), value, field[ExpCurvature]);
        window_access(1'b0, AddrPhase, '0, value);
        check($sformatf("case %0d phase", c), value, field[ExpPhase]);
        window_access(1'b0, AddrParabola, '0, value);
        check($sformatf("case %0d parabola", c), sign_extend(value, 32), field[ExpParabola]);
        window_access(1'b0, AddrNormRe, '0, value);
        check($sformatf("case %0d norm re kept", c), sign_extend(value, 32), field[ExpFactorRe]);
        window_access(1'b0, AddrNormIm, '0, value);
        check($sformatf("case %0d norm im kept", c), sign_extend(value, 32), field[ExpFactorIm]);
        $display("case %0d: fails with reason %0d as expected", c, field[ExpReason]);
        run_pass(PASS_CHAR, capture_length, fail, reason);
        check($sformatf("case %0d char after failure", c), fail, 1);
      end

      // applied delay and both holds
      window_access(1'b0, AddrDelay, '0, value);
      check($sformatf("case %0d delay", c), sign_extend(value, 32), field[ExpDelay]);
      window_access(1'b0, AddrStatus, '0, value);
      check($sformatf("case %0d delay hold", c), value[StDelayHold], field[ExpDelayHold]);
      check($sformatf("case %0d phase hold", c), value[StPhaseHold], field[ExpPhaseHold]);
      if (field[CaseInject] != 1 && field[CaseInject] != 2) begin
        check($sformatf("case %0d r in the status", c), value[StDecimation+:2],
              field[CaseDecimation]);
      end
      decimation_cover.sample(int'(field[CaseDecimation]), -int'(field[CaseObsFirst]),
                              int'(field[ExpFail]));
      check_stream = 1'b0;
    end

    // stop in the middle of a correlation
    stop_pass(capture_length, fail, reason);
    check("stop reason", reason, ALIGN_STOPPED);
    @(posedge clk);
    check("stop busy", alignctl.busy, 0);

    // manual start through the window
    window_access(1'b1, AddrLength, 32'(capture_length), value);
    window_access(1'b1, AddrControl, 32'h1, value);
    do window_access(1'b0, AddrStatus, '0, value); while (value[StBusy]);
    check("manual done", value[StDone], 1);
    window_access(1'b0, AddrUnmapped, '0, value);
    check("unmapped error", win.err, 1);

    $fclose(plan);
    $display("decimation cover points: %0.1f %%", decimation_cover.get_coverage());
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS: %0d cases", count);
    $finish;
  end

  tdpd_unit_watchdog u_watchdog (.clk(clk));

endmodule
