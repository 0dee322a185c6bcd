// =============================================================================
// tdpd_learn_tb.sv : learning engine unit testbench
// =============================================================================

module tdpd_learn_tb;
  import tdpd_pkg::*;

  localparam int unsigned MaxTuples = 4096;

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
  int order, memory, lag, lead, cross_order, pa_order, pa_memory, count, expect_sat;
  longint expect_err, expect_ref;
  int coef_re[Slots], coef_im[Slots], step[Slots];
  int h_re[PaSlots], h_im[PaSlots];
  int u_i[MaxTuples], u_q[MaxTuples], yc_i[MaxTuples], yc_q[MaxTuples];
  int z_i[MaxTuples], z_q[MaxTuples];
  int expect_re[Slots], expect_im[Slots];
  int got_re[Slots], got_im[Slots];
  bit got[Slots];
  int errors;
  int beats;
  int aborts;
  int closes;
  int dones;
  longint take_time[MaxTuples];
  int taken;
  int stop_at;

  task automatic read_case(input string path);
    int fd, n;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    n = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d", order, memory, lag, lead, cross_order,
                pa_order, pa_memory, count, expect_sat, expect_err, expect_ref);
    for (int s = 0; s < Slots; s++) n = $fscanf(fd, "%d %d", coef_re[s], coef_im[s]);
    for (int s = 0; s < PaSlots; s++) n = $fscanf(fd, "%d %d", h_re[s], h_im[s]);
    for (int s = 0; s < Slots; s++) n = $fscanf(fd, "%d", step[s]);
    for (int i = 0; i < count; i++) begin
      n = $fscanf(fd, "%d %d %d %d %d %d", u_i[i], u_q[i], yc_i[i], yc_q[i], z_i[i], z_q[i]);
    end
    for (int s = 0; s < Slots; s++) n = $fscanf(fd, "%d %d", expect_re[s], expect_im[s]);
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Window access
  // ---------------------------------------------------------------------------
  task automatic win_access(input bit write, input int addr, input int data, output int rdata,
                            output bit err);
    @(negedge clk);
    win.req   = 1'b1;
    win.write = write;
    win.addr  = WinAddrWidth'(addr);
    win.wdata = data;
    @(negedge clk);
    win.req = 1'b0;
    while (!win.ack) @(negedge clk);
    rdata = win.rdata;
    err   = win.err;
  endtask

  // ---------------------------------------------------------------------------
  // Stream and write-back monitor
  // ---------------------------------------------------------------------------
  longint cycle;
  logic streaming;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && aligned.valid && aligned.take_learn && aligned.ready_learn) begin
      take_time[taken] = cycle;
      taken = taken + 1;
    end
    if (rst_n && bankwr.valid) begin
      if (!bankwr.open) begin
        $error("write-back beat outside open");
        errors++;
      end
      got_re[bankwr.slot] = bankwr.value.re;
      got_im[bankwr.slot] = bankwr.value.im;
      got[bankwr.slot]    = 1'b1;
      beats++;
    end
    if (rst_n && bankwr.abort) aborts++;
    if (rst_n && bankwr.close) closes++;
    if (rst_n && engctl.done) dones++;
  end

  always_comb begin
    aligned.valid = streaming && (taken < count);
    aligned.u.i   = u_i[taken];
    aligned.u.q   = u_q[taken];
    aligned.yc.i  = yc_i[taken];
    aligned.yc.q  = yc_q[taken];
    aligned.z.i   = z_i[taken];
    aligned.z.q   = z_q[taken];
    aligned.first = (taken == 0);
    aligned.last  = (taken == count - 1);
  end

  initial begin
    string path;
    int rdata;
    bit err;
    int timeout;
    errors    = 0;
    beats     = 0;
    aborts    = 0;
    closes    = 0;
    dones     = 0;
    taken     = 0;
    cycle     = 0;
    streaming = 1'b0;
    if (!$value$plusargs("CASE=%s", path)) path = "case.txt";
    if (!$value$plusargs("STOP_AT=%d", stop_at)) stop_at = -1;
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
    aligned.take_pachar = 1'b0;
    aligned.ready_pachar = 1'b0;
    bankwr.refused = 1'b0;
    win.req = 1'b0;
    win.write = 1'b0;
    win.addr = '0;
    win.wdata = '0;
    win.wstrb = '0;
    coef_link.tag = 1'b0;
    coef_link.learned = 1'b0;
    for (int s = 0; s < Slots; s++) begin
      coef_link.coef[s].re = CoefWidth'(coef_re[s]);
      coef_link.coef[s].im = CoefWidth'(coef_im[s]);
    end
    for (int s = 0; s < PaSlots; s++) begin
      hmodel.h[s].re = CoefWidth'(h_re[s]);
      hmodel.h[s].im = CoefWidth'(h_im[s]);
    end
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // steps
    for (int s = 0; s < Slots; s++) begin
      win_access(1'b1, 32'h2000 + 4 * s, step[s], rdata, err);
      if (err) begin
        $error("step write refused at slot %0d", s);
        errors++;
      end
    end

    @(negedge clk);
    engctl.start = 1'b1;
    @(negedge clk);
    engctl.start = 1'b0;
    streaming = 1'b1;

    timeout = 0;
    while (dones == 0 && timeout < 200000) begin
      @(negedge clk);
      timeout++;
      if (stop_at >= 0 && taken >= stop_at && engctl.busy) begin
        engctl.stop = 1'b1;
        @(negedge clk);
        engctl.stop = 1'b0;
        repeat (3) @(negedge clk);
        break;
      end
    end

    if (stop_at >= 0) begin
      repeat (400) @(negedge clk);
      if (engctl.busy) begin
        $error("busy after stop");
        errors++;
      end
      if (dones != 0 || beats != 0) begin
        $error("stopped block wrote %0d beats, %0d dones", beats, dones);
        errors++;
      end
      if (taken > stop_at + 1) begin
        $error("tuples taken after stop: %0d", taken);
        errors++;
      end
    end else begin
      if (dones != 1) begin
        $error("done count %0d", dones);
        errors++;
      end
      if (engctl.saturated !== 1'(expect_sat)) begin
        $error("saturated %0d, expected %0d", engctl.saturated, expect_sat);
        errors++;
      end
      if (expect_sat != 0) begin
        if (beats != 0 || aborts != 1 || closes != 0) begin
          $error("saturated block: beats %0d aborts %0d closes %0d", beats, aborts, closes);
          errors++;
        end
      end else begin
        if (beats != Slots || closes != 1 || aborts != 0) begin
          $error("write-back: beats %0d closes %0d aborts %0d", beats, closes, aborts);
          errors++;
        end
        for (int s = 0; s < Slots; s++) begin
          if (!got[s] || got_re[s] != expect_re[s] || got_im[s] != expect_im[s]) begin
            if (errors < 20) begin
              $error("slot %0d: got (%0d, %0d), expected (%0d, %0d)", s, got_re[s], got_im[s],
                     expect_re[s], expect_im[s]);
            end
            errors++;
          end
        end
        if (longint'(engctl.err_energy) != expect_err) begin
          $error("err_energy %0d, expected %0d", engctl.err_energy, expect_err);
          errors++;
        end
        if (longint'(engctl.ref_energy) != expect_ref) begin
          $error("ref_energy %0d, expected %0d", engctl.ref_energy, expect_ref);
          errors++;
        end
      end
      win_access(1'b0, 32'h000C, 0, rdata, err);
      $display("learn tb: %0d tuples, PERIOD register %0d cycles", count, rdata);
      if (count > 20) begin
        $display("learn tb: stream measured %0.2f cycles per sample",
                 real'(take_time[count-1] - take_time[9]) / real'(count - 10));
      end
    end

    if (errors == 0) $display("learn tb: PASS");
    else $error("learn tb: FAIL with %0d errors", errors);
    $finish;
  end

endmodule
