// =============================================================================
// tdpd_learn_tb.sv : learning engine unit testbench
// =============================================================================

module tdpd_learn_tb;
  import tdpd_pkg::*;

  localparam int MaxTuples = 4096;
  localparam int MaxBlocks = 4;
  localparam int Timeout = 200000;
  localparam int StopTuples = 1;
  localparam int StopBeat = 2;
  localparam int ResetBefore = 1;
  localparam int ResetWithStart = 2;

  localparam int AddrStatus = 32'h0000;
  localparam int AddrTuples = 32'h0004;
  localparam int AddrPeriod = 32'h000C;
  localparam int AddrStep = 32'h2000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1356 clk = ~clk;

  tdpd_cfg_if cfg_link ();
  tdpd_ctl_if ctl ();
  tdpd_engctl_if engctl ();
  tdpd_aligned_if aligned ();
  tdpd_hmodel_if hmodel ();
  tdpd_coef_if coef_link ();
  tdpd_bankwr_if bankwr ();
  tdpd_win_if win ();

  tdpd_learn dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg_link.unit),
      .ctl    (ctl.mon),
      .engctl (engctl.eng),
      .aligned(aligned.learn),
      .hmodel (hmodel.learn),
      .coef   (coef_link.learn),
      .bankwr (bankwr.learn),
      .win    (win.dev)
  );

  // ---------------------------------------------------------------------------
  // Case data
  // ---------------------------------------------------------------------------
  int order, memory, lag, lead, cross_order, pa_order, pa_memory;
  int blocks, gaps, stop_mode, stop_at, step_check;
  int h_re[PaSlots], h_im[PaSlots], step[Slots];
  int count[MaxBlocks], learned[MaxBlocks], reset_mode[MaxBlocks], refuse_slot[MaxBlocks];
  int expect_sat[MaxBlocks], expect_kept[MaxBlocks], base[MaxBlocks];
  longint expect_err[MaxBlocks], expect_ref[MaxBlocks];
  int coef_re[MaxBlocks][Slots], coef_im[MaxBlocks][Slots];
  int expect_re[MaxBlocks][Slots], expect_im[MaxBlocks][Slots];
  int u_i[MaxTuples], u_q[MaxTuples], yc_i[MaxTuples], yc_q[MaxTuples];
  int z_i[MaxTuples], z_q[MaxTuples];
  int seen[MaxTuples];
  int errors;

  task automatic fail(input string message);
    errors++;
    if (errors < 30) $error("learn tb: %s", message);
  endtask

  // the next line of the case file that is not blank
  task automatic next_line(input int fd, output string line);
    do begin
      if ($fgets(line, fd) == 0) $fatal(1, "learn tb: case file ends early");
    end while (line.len() <= 1);
  endtask

  task automatic scan(input int got, input int wanted);
    if (got != wanted) $fatal(1, "learn tb: case file ends early or is malformed");
  endtask

  task automatic read_case(input string path);
    int fd;
    int n;
    int total;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "learn tb: cannot open %s", path);
    n = $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d",
        order,
        memory,
        lag,
        lead,
        cross_order,
        pa_order,
        pa_memory,
        blocks,
        gaps,
        stop_mode,
        stop_at,
        step_check
    );
    scan(n, 12);
    if (blocks < 1 || blocks > MaxBlocks) $fatal(1, "learn tb: %0d blocks", blocks);
    for (int s = 0; s < PaSlots; s++) begin
      n = $fscanf(fd, "%d %d", h_re[s], h_im[s]);
      scan(n, 2);
    end
    for (int s = 0; s < Slots; s++) begin
      n = $fscanf(fd, "%d", step[s]);
      scan(n, 1);
    end
    total = 0;
    for (int b = 0; b < blocks; b++) begin
      n = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d",
          count[b],
          learned[b],
          reset_mode[b],
          refuse_slot[b],
          expect_sat[b],
          expect_err[b],
          expect_ref[b],
          expect_kept[b]
      );
      scan(n, 8);
      if (count[b] < 1 || total + count[b] > MaxTuples) $fatal(1, "learn tb: block too long");
      base[b] = total;
      for (int s = 0; s < Slots; s++) begin
        n = $fscanf(fd, "%d %d", coef_re[b][s], coef_im[b][s]);
        scan(n, 2);
      end
      // A seventh field is the observed flag, 1 when it is left out. The
      // default goes after the line, because a $sscanf that runs out of
      // text may return -1 rather than the count of fields read.
      for (int i = total; i < total + count[b]; i++) begin
        string line;
        next_line(fd, line);
        n = $sscanf({line, " 1"}, "%d %d %d %d %d %d %d", u_i[i], u_q[i], yc_i[i], yc_q[i],
                    z_i[i], z_q[i], seen[i]);
        scan(n, 7);
      end
      for (int s = 0; s < Slots; s++) begin
        n = $fscanf(fd, "%d %d", expect_re[b][s], expect_im[b][s]);
        scan(n, 2);
      end
      total += count[b];
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Window access
  // ---------------------------------------------------------------------------
  // pulse 1 raises reset_model and pulse 2 raises start in the cycle after req
  task automatic win_access(input bit write, input int addr, input int data,
                            output logic [31:0] rdata, output logic err, input int pulse = 0);
    @(negedge clk);
    win.req   = 1'b1;
    win.write = write;
    win.addr  = WinAddrWidth'(addr);
    win.wdata = data;
    @(negedge clk);
    win.req = 1'b0;
    engctl.reset_model = (pulse == 1);
    engctl.start = (pulse == 2);
    @(negedge clk);
    engctl.reset_model = 1'b0;
    engctl.start = 1'b0;
    while (!win.ack) @(negedge clk);
    rdata = win.rdata;
    err   = win.err;
  endtask

  task automatic expect_access(input bit write, input int addr, input int data,
                               input bit expect_err, input string what, input int pulse = 0);
    logic [31:0] rdata;
    logic        err;
    win_access(write, addr, data, rdata, err, pulse);
    if (err !== expect_err) fail($sformatf("%s: pslverr %b, expected %0d", what, err, expect_err));
  endtask

  task automatic expect_read(input int addr, input int value, input string what);
    logic [31:0] rdata;
    logic        err;
    win_access(1'b0, addr, 0, rdata, err);
    if (err !== 1'b0) fail($sformatf("%s: pslverr %b on a read", what, err));
    if (rdata !== 32'(value)) fail($sformatf("%s: read %0d, expected %0d", what, rdata, value));
  endtask

  // ---------------------------------------------------------------------------
  // Stream
  // ---------------------------------------------------------------------------
  longint cycle;
  int index;
  int stream_first;
  int stream_end;
  int refuse_now;
  logic restart;
  logic streaming;
  logic holding;
  logic gap;
  logic take;
  int at;

  assign take = aligned.valid && aligned.take_learn && aligned.ready_learn &&
      (!aligned.take_pachar || aligned.ready_pachar);
  assign at = (index >= 0 && index < MaxTuples) ? index : 0;

  always_comb begin
    aligned.valid = streaming && (index < stream_end) && (holding || !gap);
    aligned.u.i   = 16'(u_i[at]);
    aligned.u.q   = 16'(u_q[at]);
    aligned.yc.i  = 16'(yc_i[at]);
    aligned.yc.q  = 16'(yc_q[at]);
    aligned.z.i   = 16'(z_i[at]);
    aligned.z.q   = 16'(z_q[at]);
    aligned.observed = (seen[at] != 0);
    aligned.first = (index == stream_first);
    aligned.last  = (index == stream_end - 1);
  end

  // random holes and a PA engine that is not always ready
  always @(posedge clk) begin
    gap                  <= (gaps != 0) && ($urandom % 4 == 0);
    aligned.ready_pachar <= (gaps == 0) || ($urandom % 3 != 0);
    holding              <= aligned.valid && !take;
  end

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  longint take_time[MaxTuples];
  int taken;
  int beats;
  int aborts;
  int closes;
  int dones;
  int open_cycles;
  int refusals;
  int done_events;
  int saturate_events;
  int refuse_events;
  int misplaced_events;
  int got_re[Slots], got_im[Slots];
  bit got[Slots];
  logic refused_last;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    bankwr.refused <= rst_n && bankwr.valid && (int'(bankwr.slot) == refuse_now);
    refused_last <= bankwr.refused;
    if (restart) begin
      index            <= stream_first;
      taken            <= 0;
      beats            <= 0;
      aborts           <= 0;
      closes           <= 0;
      dones            <= 0;
      open_cycles      <= 0;
      refusals         <= 0;
      done_events      <= 0;
      saturate_events  <= 0;
      refuse_events    <= 0;
      misplaced_events <= 0;
      for (int s = 0; s < Slots; s++) got[s] <= 1'b0;
    end else if (rst_n) begin
      if (take) begin
        take_time[taken%MaxTuples] <= cycle;
        taken <= taken + 1;
        index <= index + 1;
      end
      if (bankwr.valid && $isunknown({bankwr.slot, bankwr.value})) begin
        fail($sformatf("write-back beat with slot %0h value %h", bankwr.slot, bankwr.value));
      end
      if (bankwr.valid) begin
        got_re[int'(bankwr.slot)%Slots] <= int'(bankwr.value.re);
        got_im[int'(bankwr.slot)%Slots] <= int'(bankwr.value.im);
        got[int'(bankwr.slot)%Slots]    <= 1'b1;
        beats <= beats + 1;
      end
      if (bankwr.open) open_cycles <= open_cycles + 1;
      if (bankwr.abort) aborts <= aborts + 1;
      if (bankwr.close) closes <= closes + 1;
      if (bankwr.refused) refusals <= refusals + 1;
      if (engctl.done) dones <= dones + 1;
      if (win.events[0]) done_events <= done_events + 1;
      if (win.events[1]) saturate_events <= saturate_events + 1;
      if (win.events[2]) refuse_events <= refuse_events + 1;
      // done and saturation events with done, refusal events after refused
      if ((win.events[0] && !engctl.done) ||
          (win.events[1] && !(engctl.done && engctl.saturated)) ||
          (win.events[2] && !refused_last)) begin
        misplaced_events <= misplaced_events + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Block runner
  // ---------------------------------------------------------------------------
  task automatic pulse_start(input int b);
    @(negedge clk);
    stream_first = base[b];
    stream_end   = base[b] + count[b];
    refuse_now   = refuse_slot[b];
    restart      = 1'b1;
    @(negedge clk);
    restart = 1'b0;
    engctl.start = 1'b1;
    engctl.reset_model = (reset_mode[b] == ResetWithStart);
    @(negedge clk);
    engctl.start = 1'b0;
    engctl.reset_model = 1'b0;
    streaming = 1'b1;
  endtask

  task automatic pulse_stop();
    engctl.stop = 1'b1;
    @(negedge clk);
    engctl.stop = 1'b0;
  endtask

  task automatic check_steps_running();
    int probe;
    probe = (step[0] % 40) + 1;
    expect_access(1'b1, AddrStep, probe, 1'b1, "STEP write while busy");
    expect_read(AddrStep, step[0], "STEP after a refused write");
    expect_read(AddrStatus, 32'(engctl.saturated) << 1 | 32'd1, "STATUS while busy");
  endtask

  task automatic check_steps_idle();
    logic [31:0] rdata;
    logic        err;
    ctl.running = 1'b1;
    expect_access(1'b1, AddrStep + 4 * 5, 7, 1'b1, "STEP write while running");
    ctl.running = 1'b0;
    expect_access(1'b1, AddrStep + 4 * 5, 0, 1'b1, "STEP write of 0");
    expect_access(1'b1, AddrStep + 4 * 5, 41, 1'b1, "STEP write of 41");
    expect_access(1'b1, AddrStep + 4 * 5, 63, 1'b1, "STEP write of 63");
    expect_access(1'b1, AddrStep + 4 * 5, 9, 1'b1, "STEP write with reset_model", 1);
    expect_read(AddrStep + 4 * 5, step[5], "STEP after refused writes");
    expect_access(1'b1, AddrStep + 4 * Slots, 5, 1'b1, "STEP write above slot 159");
    win_access(1'b0, AddrStep + 4 * Slots, 0, rdata, err);
    if (err !== 1'b1 || rdata !== '0) fail("read above slot 159 not refused");
    expect_access(1'b1, AddrStatus, 1, 1'b1, "STATUS write");
    win_access(1'b0, 32'h0020, 0, rdata, err);
    if (err !== 1'b1 || rdata !== '0) fail("read of an unlisted offset not refused");
    expect_access(1'b1, AddrStep + 4 * 7, 40, 1'b0, "STEP write of 40");
    expect_read(AddrStep + 4 * 7, 40, "STEP of 40");
    expect_access(1'b1, AddrStep + 4 * 7, 1, 1'b0, "STEP write of 1");
    expect_read(AddrStep + 4 * 7, 1, "STEP of 1");
    expect_access(1'b1, AddrStep + 4 * 7, step[7], 1'b0, "STEP restore");

    // a start in the cycle after req refuses the write and begins a block
    stream_end = stream_first;
    expect_access(1'b1, AddrStep + 4 * 7, 9, 1'b1, "STEP write with start", 2);
    if (!engctl.busy) fail("start with a window write not taken");
    pulse_stop();
    repeat (3) @(negedge clk);
    if (engctl.busy) fail("busy after a stop of an empty block");
    expect_read(AddrStep + 4 * 7, step[7], "STEP after a write with start");
  endtask

  task automatic run_block(input int b);
    int          wait_cycles;
    bit          stopped;
    logic [31:0] status;
    logic [31:0] rdata;
    logic        err;

    for (int s = 0; s < Slots; s++) begin
      coef_link.coef[s].re = CoefWidth'(coef_re[b][s]);
      coef_link.coef[s].im = CoefWidth'(coef_im[b][s]);
    end
    coef_link.learned = (learned[b] != 0);

    if (reset_mode[b] == ResetBefore) begin
      @(negedge clk);
      engctl.reset_model = 1'b1;
      @(negedge clk);
      engctl.reset_model = 1'b0;
      win_access(1'b0, AddrStatus, 0, status, err);
      if (status[3] !== 1'b0) begin
        fail($sformatf("block %0d: kept bit %b after reset_model", b, status[3]));
      end
    end

    pulse_start(b);
    stopped = 1'b0;
    wait_cycles = 0;
    while (dones == 0 && wait_cycles < Timeout && !stopped) begin
      if (b == 0 && step_check != 0 && taken == 4) begin
        check_steps_running();
      end
      if (b == 0 && stop_mode == StopTuples && taken >= stop_at && engctl.busy) begin
        pulse_stop();
        stopped = 1'b1;
      end else if (b == 0 && stop_mode == StopBeat && bankwr.valid &&
                   int'(bankwr.slot) == stop_at) begin
        pulse_stop();
        stopped = 1'b1;
      end else begin
        @(negedge clk);
        wait_cycles++;
      end
    end
    if (wait_cycles >= Timeout) fail($sformatf("block %0d: no done", b));

    if (stopped) begin
      repeat (2) @(negedge clk);
      if (engctl.busy) fail($sformatf("block %0d: busy two cycles after stop", b));
      repeat (400) @(negedge clk);
      streaming = 1'b0;
      if (dones != 0) fail($sformatf("block %0d: done after stop", b));
      if (stop_mode == StopTuples && (beats != 0 || open_cycles != 0)) begin
        fail($sformatf("block %0d: write-back after stop", b));
      end
      if (stop_mode == StopTuples && taken > stop_at + 1) begin
        fail($sformatf("block %0d: %0d tuples taken after stop", b, taken));
      end
      if (stop_mode == StopBeat && (beats != stop_at + 1 || aborts != 1 || closes != 0)) begin
        fail($sformatf(
             "block %0d: stopped write-back beats %0d aborts %0d closes %0d",
             b,
             beats,
             aborts,
             closes
             ));
      end
      win_access(1'b0, AddrStatus, 0, status, err);
      if (status[3:2] !== 2'b00) fail($sformatf("block %0d: STATUS %0h after stop", b, status));
      return;
    end

    repeat (4) @(negedge clk);
    streaming = 1'b0;
    if (dones != 1) fail($sformatf("block %0d: %0d done pulses", b, dones));
    if (taken != count[b]) fail($sformatf("block %0d: %0d tuples taken", b, taken));
    if (engctl.saturated !== 1'(expect_sat[b])) begin
      fail($sformatf("block %0d: saturated %0d, expected %0d", b, engctl.saturated, expect_sat[b]));
    end
    if (expect_sat[b] != 0) begin
      // open for one cycle with abort and no beat
      if (beats != 0 || aborts != 1 || closes != 0 || open_cycles != 1) begin
        fail($sformatf(
             "block %0d: saturated write-back beats %0d aborts %0d closes %0d open %0d",
             b,
             beats,
             aborts,
             closes,
             open_cycles
             ));
      end
    end else begin
      if (beats != Slots || closes != 1 || aborts != 0 || open_cycles != Slots + 1) begin
        fail($sformatf(
             "block %0d: write-back beats %0d closes %0d aborts %0d open %0d",
             b,
             beats,
             closes,
             aborts,
             open_cycles
             ));
      end
      for (int s = 0; s < Slots; s++) begin
        if (!got[s] || got_re[s] != expect_re[b][s] || got_im[s] != expect_im[b][s]) begin
          fail($sformatf(
               "block %0d slot %0d: got (%0d, %0d), expected (%0d, %0d)",
               b,
               s,
               got_re[s],
               got_im[s],
               expect_re[b][s],
               expect_im[b][s]
               ));
        end
      end
    end
    if ($isunknown(engctl.err_energy) || longint'(engctl.err_energy) != expect_err[b]) begin
      fail($sformatf("block %0d: err_energy %0d, expected %0d", b, engctl.err_energy, expect_err[b]
           ));
    end
    if ($isunknown(engctl.ref_energy) || longint'(engctl.ref_energy) != expect_ref[b]) begin
      fail($sformatf("block %0d: ref_energy %0d, expected %0d", b, engctl.ref_energy, expect_ref[b]
           ));
    end

    // events and status
    if (done_events != 1 || saturate_events != expect_sat[b] || misplaced_events != 0) begin
      fail($sformatf(
           "block %0d: events done %0d saturate %0d misplaced %0d",
           b,
           done_events,
           saturate_events,
           misplaced_events
           ));
    end
    if (refuse_events != refusals || refusals != 32'(refuse_slot[b] >= 0)) begin
      fail($sformatf("block %0d: %0d refusals, %0d refusal events", b, refusals, refuse_events));
    end
    win_access(1'b0, AddrStatus, 0, status, err);
    if (status[4:0] !==
        {1'(refuse_slot[b] >= 0), 1'(expect_kept[b]), 1'b1, 1'(expect_sat[b]), 1'b0}) begin
      fail($sformatf("block %0d: STATUS %0h", b, status));
    end
    expect_read(AddrTuples, count[b], "TUPLES");
    win_access(1'b0, AddrPeriod, 0, rdata, err);
    $display("learn tb: block %0d, %0d tuples, PERIOD register %0d cycles", b, count[b], rdata);
    if (err !== 1'b0 || $isunknown(rdata)) begin
      fail($sformatf("block %0d: PERIOD read %0h with pslverr %b", b, rdata, err));
    end
    if (count[b] == 1 && rdata !== '0) begin
      fail($sformatf("block %0d: PERIOD %0d for a block of one sample", b, rdata));
    end
    if (gaps == 0 && count[b] > 20) begin
      real per_sample;
      real budget;
      bit  budget_given;
      per_sample = real'(take_time[count[b]-1] - take_time[9]) / real'(count[b] - 10);
      $display("learn tb: block %0d, stream measured %0.2f cycles per sample", b, per_sample);
      budget_given = $value$plusargs("MAX_PERIOD=%f", budget);
      if (budget_given && per_sample > budget) begin
        fail($sformatf("block %0d: %0.2f cycles per sample, budget %0.2f", b, per_sample, budget));
      end
      if (budget_given && real'(rdata) > budget) begin
        fail($sformatf("block %0d: PERIOD %0d above the budget %0.2f", b, rdata, budget));
      end

      // The stream follows the sample periods, so the longest period is at
      // least its mean spacing. One cycle is allowed for the ends of the span.
      if (real'(rdata) < per_sample - 1.0) begin
        fail($sformatf("block %0d: PERIOD %0d below the spacing %0.2f", b, rdata, per_sample));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    string        path;
    logic  [31:0] rdata;
    logic         err;
    errors       = 0;
    cycle        = 0;
    streaming    = 1'b0;
    restart      = 1'b0;
    stream_first = 0;
    stream_end   = 0;
    refuse_now   = -1;
    if (!$value$plusargs("CASE=%s", path)) $fatal(1, "learn tb: no +CASE=<case file>");
    read_case(path);

    cfg_link.cfg = '0;
    cfg_link.cfg.act.order = 4'(order);
    cfg_link.cfg.act.memory = 3'(memory);
    cfg_link.cfg.act.lag = 3'(lag);
    cfg_link.cfg.act.lead = 3'(lead);
    cfg_link.cfg.act.cross_order = 3'(cross_order);
    cfg_link.cfg.eng.pa_order = 4'(pa_order);
    cfg_link.cfg.eng.pa_memory = 3'(pa_memory);
    cfg_link.apply = 1'b0;
    cfg_link.structure_change = 1'b0;
    ctl.running = 1'b0;
    engctl.start = 1'b0;
    engctl.stop = 1'b0;
    engctl.reset_model = 1'b0;
    aligned.take_learn = 1'b1;
    aligned.take_pachar = (gaps != 0);
    win.req = 1'b0;
    win.write = 1'b0;
    win.addr = '0;
    win.wdata = '0;
    win.wstrb = '0;
    coef_link.tag = 1'b0;
    coef_link.learned = 1'b0;
    for (int s = 0; s < PaSlots; s++) begin
      hmodel.h[s].re = CoefWidth'(h_re[s]);
      hmodel.h[s].im = CoefWidth'(h_im[s]);
    end
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int s = 0; s < Slots; s++) begin
      win_access(1'b1, AddrStep + 4 * s, step[s], rdata, err);
      if (err !== 1'b0) fail($sformatf("STEP write refused at slot %0d", s));
    end

    for (int b = 0; b < blocks; b++) begin
      run_block(b);
    end
    if (step_check != 0) check_steps_idle();
    repeat (4) @(negedge clk);

    if (dut.u_learn_chk.failures != 0) begin
      fail($sformatf("%0d checker assertions failed", dut.u_learn_chk.failures));
    end
    if (errors != 0) $fatal(1, "learn tb: FAIL with %0d errors", errors);
    $display("learn tb: PASS");
    $finish;
  end

  tdpd_unit_watchdog u_watchdog (.clk(clk));

endmodule
