// =============================================================================
// tdpd_regs_tb.sv : APB register file testbench
// =============================================================================

module tdpd_regs_tb;
  import tdpd_pkg::*;

  localparam int unsigned Windows = 14;
  localparam int unsigned EnvSpacing = 20;

  // ---------------------------------------------------------------------------
  // Clock, reset and unit
  // ---------------------------------------------------------------------------
  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  logic                    psel = 1'b0;
  logic                    penable = 1'b0;
  logic                    pwrite = 1'b0;
  logic [ApbAddrWidth-1:0] paddr = '0;
  logic [            31:0] pwdata = '0;
  logic [             3:0] pstrb = '0;
  logic [            31:0] prdata;
  logic                    pready;
  logic                    pslverr;
  logic                    irq;
  logic [             7:0] events         [Windows];

  always #5 clk = ~clk;

  tdpd_cfg_if cfg ();
  tdpd_ctl_if ctl ();
  tdpd_win_if wins[Windows] ();

  tdpd_regs dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (3'b000),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .irq        (irq),
      .cfg        (cfg.regs),
      .ctl        (ctl.regs),
      .win_act    (wins[1].host),
      .win_cfr    (wins[2].host),
      .win_coef   (wins[3].host),
      .win_pachar (wins[4].host),
      .win_learn  (wins[5].host),
      .win_align  (wins[6].host),
      .win_sup    (wins[7].host),
      .win_stat   (wins[8].host),
      .win_cap_u  (wins[9].host),
      .win_cap_y  (wins[10].host),
      .win_cap_obs(wins[11].host),
      .win_cap    (wins[12].host),
      .win_env    (wins[13].host)
  );

  int model_errors[Windows];

  for (genvar w = 1; w < Windows; w++) begin : g_model
    tdpd_regs_win_model #(
        .Window(4'(w))
    ) u_model (
        .clk   (clk),
        .rst_n (rst_n),
        .win   (wins[w].dev),
        .events(events[w])
    );
    assign model_errors[w] = u_model.errors;
  end

  // ---------------------------------------------------------------------------
  // Expected configuration map
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [15:0] offset;
    int          width;
    logic [31:0] reset;
    int          low;
    int          high;
    bit          is_signed;
    logic [31:0] written;
  } field_t;

  field_t fields[$];

  task automatic add(logic [15:0] offset, int width, logic [31:0] reset, int low = -1,
                     int high = -1, bit is_signed = 1'b0);
    field_t f;
    f.offset    = offset;
    f.width     = width;
    f.reset     = reset;
    f.low       = low;
    f.high      = high;
    f.is_signed = is_signed;
    f.written   = reset;
    fields.push_back(f);
  endtask

  // value held by the register at offset after a write the testbench made
  function automatic void note(logic [15:0] offset, logic [31:0] value);
    foreach (fields[i]) begin
      if (fields[i].offset == offset) fields[i].written = field_value(fields[i], value);
    end
  endfunction

  task automatic build_map();
    add(16'h100, 4, 1, 1, 13);
    add(16'h104, 3, 0);
    add(16'h108, 3, 0, 0, 4);
    add(16'h10C, 3, 0, 0, 4);
    add(16'h110, 3, 1, 1, 7);
    add(16'h114, 17, 32'h04000);
    add(16'h118, 16, 32'h0010);
    add(16'h120, 1, 0);
    add(16'h124, 16, 32'h7FFF);
    add(16'h128, 4, 8, 1, 8);
    add(16'h12C, 1, 0);
    add(16'h130, 16, 32'h7FFF);
    add(16'h134, 4, 8, 1, 8);
    add(16'h138, 1, 0);
    add(16'h13C, 16, 32'h7FFF);
    add(16'h140, 5, 16, 1, 16);
    add(16'h144, 4, 10);
    add(16'h148, 32, 0);
    add(16'h14C, 32, 32'hFFFF_FFFF);
    add(16'h150, 14, 260);
    add(16'h154, 16, 32'h7FFF);
    add(16'h158, 32, 32'h0010_0000);
    add(16'h15C, 3, 0, 0, 3);
    add(16'h160, 13, 4096);
    add(16'h164, 16, 32'h2000);
    add(16'h168, 8, 32'h40);
    add(16'h16C, 16, 32'h0100);
    add(16'h170, 18, 32768, -1, -1, 1'b1);
    add(16'h174, 18, 0, -1, -1, 1'b1);
    add(16'h180, 4, 5, 1, 13);
    add(16'h184, 3, 2);
    add(16'h1A0, 2, 0, 0, 2);
    add(16'h1A4, 16, 32'hFFFF_E700, -1, -1, 1'b1);
    add(16'h1A8, 16, 32'h0100);
    add(16'h1AC, 32, 32'h0010_0000);
    add(16'h1B0, 32, 32'h0040_0000);
    add(16'h1B4, 8, 4);
    add(16'h1C0, 4, 10);
    add(16'h1C4, 32, 32'hFFFF_FFFF);
    add(16'h1C8, 2, 0);
    add(16'h1CC, 2, 0);
    add(16'h1D0, 3, 0, 0, 4);
    add(16'h1D4, 16, 0);
    add(16'h1D8, 16, 0);
    add(16'h1DC, 16, 0);
    add(16'h1E0, 16, 0);
    add(16'h400, 1, 0);
    add(16'h404, 16, 32'hFFFF);
    add(16'h408, 1, 0);
    add(16'h40C, 13, 0, -1024, 3072, 1'b1);
    add(16'h410, 16, 0);
    add(16'h414, 16, 32'hFFFF);
    add(16'h420, 18, 32'h10000, -1, -1, 1'b1);
    for (int t = 1; t < 8; t++) add(16'h420 + 16'(4 * t), 18, 0, -1, -1, 1'b1);
  endtask

  function automatic logic [31:0] field_mask(field_t f);
    return (f.width == 32) ? 32'hFFFF_FFFF : (32'h1 << f.width) - 1;
  endfunction

  function automatic logic [31:0] field_value(field_t f, logic [31:0] raw);
    logic [31:0] mask;
    logic [31:0] v;
    mask = field_mask(f);
    v    = raw & mask;
    if (f.is_signed && v[f.width-1]) v = v | ~mask;
    return v;
  endfunction

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  int errors = 0;

  task automatic fail(string what);
    $error("%s", what);
    errors++;
  endtask

  task automatic apb(logic write, logic [19:0] addr, logic [31:0] wdata, logic [3:0] strb,
                     output logic [31:0] rdata, output logic err, output int waits);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = strb;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    while (!pready) begin
      @(negedge clk);
      waits++;
      if (waits > 20) begin
        fail($sformatf("no pready for 0x%05h", addr));
        break;
      end
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic rd(logic [19:0] addr, logic [31:0] want, logic want_err = 1'b0);
    logic [31:0] rdata;
    logic        err;
    int          waits;
    apb(1'b0, addr, 32'h0, 4'h0, rdata, err, waits);
    if (err !== want_err || rdata !== want) begin
      fail($sformatf(
           "read 0x%05h: got 0x%08h err %0b, expected 0x%08h err %0b",
           addr,
           rdata,
           err,
           want,
           want_err
           ));
    end
  endtask

  task automatic wr(logic [19:0] addr, logic [31:0] wdata, logic want_err = 1'b0,
                    logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic        err;
    int          waits;
    apb(1'b1, addr, wdata, strb, rdata, err, waits);
    if (err !== want_err) begin
      fail($sformatf("write 0x%05h: err %0b, expected %0b", addr, err, want_err));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Apply and command monitors
  // ---------------------------------------------------------------------------
  int apply_count = 0;
  int edge_count = 0;
  int apply_edge[$];
  logic last_structure;
  cfg_t last_cfg;
  int cmd_count[5];

  always @(posedge clk) begin
    edge_count++;
    if (rst_n && cfg.apply) begin
      apply_count++;
      apply_edge.push_back(edge_count - 1);
      last_structure = cfg.structure_change;
      last_cfg = cfg.cfg;
      if (cfg.drain_req) fail("drain request still high at apply");
    end
    if (rst_n) begin
      if (ctl.cmd_start) cmd_count[0]++;
      if (ctl.cmd_stop) cmd_count[1]++;
      if (ctl.cmd_cold_start) cmd_count[2]++;
      if (ctl.cmd_swap) cmd_count[3]++;
      if (ctl.cmd_clear_trip) cmd_count[4]++;
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequences
  // ---------------------------------------------------------------------------
  task automatic test_reset_access();
    logic [31:0] rdata;
    logic        err;
    int          waits;
    // setup phase in the first cycle after reset
    @(negedge clk);
    if (pready !== 1'b0) fail("pready high in reset");
    rst_n   = 1'b1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 20'h00000;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    while (!pready && waits < 10) begin
      @(negedge clk);
      waits++;
    end
    if (waits != 1 || prdata !== 32'h5444_5044) begin
      fail($sformatf("first access after reset: %0d waits, data 0x%08h", waits, prdata));
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;

    apb(1'b0, 20'h00004, 0, 0, rdata, err, waits);
    if (waits != 0 || rdata !== 32'h0001_0002 || err) fail("VERSION or its timing");
    rd(20'h00008, 94);
    rd(20'h0000C, 0);
    wr(20'h00000, 32'h1, 1'b1);
    rd(20'h00002, 0, 1'b1);
    rd(20'h00044, 0, 1'b1);
    rd(20'h00200, 0, 1'b1);
    rd(20'h001E4, 0, 1'b1);
    rd(20'h01100, 0, 1'b1);
    rd(20'hE0000, 0, 1'b1);
    rd(20'hF1234, 0, 1'b1);
    wr(20'h30001, 32'h1, 1'b1);
  endtask

  task automatic test_config();
    logic [31:0] value;
    foreach (fields[i]) begin
      field_t f;
      f = fields[i];
      rd(20'(f.offset), f.reset);
      rd(20'(f.offset) + 20'h200, f.reset);
      wr(20'(f.offset) + 20'h200, 32'h1, 1'b1);
      value = $urandom;
      if (f.low >= 0) begin
        value = 32'($urandom_range(f.low, f.high)) | (value & 32'hFFFF_FF00);
      end else if (f.high >= 0) begin
        value = 32'(f.low + int'($urandom_range(0, f.high - f.low))) & field_mask(f) |
            (value & ~field_mask(f));
      end
      wr(20'(f.offset), value);
      rd(20'(f.offset), field_value(f, value));
      rd(20'(f.offset) + 20'h200, f.reset);
      if (f.low > 0 || (f.high >= 0 && f.is_signed && f.low > -(1 << (f.width - 1)))) begin
        wr(20'(f.offset), 32'(f.low - 1), 1'b1);
        rd(20'(f.offset), field_value(f, value));
      end
      if (f.high >= 0 && f.high < (1 << f.width) - 1) begin
        wr(20'(f.offset), 32'(f.high + 1), 1'b1);
        rd(20'(f.offset), field_value(f, value));
      end
      note(f.offset, value);
    end

    // byte strobes
    wr(20'h00148, 32'h1122_3344);
    wr(20'h00148, 32'hAABB_CCDD, 1'b0, 4'b0101);
    rd(20'h00148, 32'h11BB_33DD);
    note(16'h0148, 32'h11BB_33DD);

    // decimation above 3 is refused and the shadow keeps its value
    wr(20'h0015C, 32'h1);
    for (int r = 4; r < 8; r++) begin
      wr(20'h0015C, 32'(r), 1'b1);
      rd(20'h0015C, 32'h1);
    end
    wr(20'h0015C, 32'h0000_0007, 1'b1, 4'b0001);
    wr(20'h0015C, 32'h0000_0007, 1'b0, 4'b1110);
    rd(20'h0015C, 32'h1);
    rd(20'h0035C, 32'h0);
    wr(20'h0015C, 32'h3);
    rd(20'h0015C, 32'h3);
    note(16'h015C, 32'h3);
  endtask

  task automatic test_apply();
    int previous;
    // apply waits for the safe point and the drain
    wr(20'h00020, 32'hFFFF_FFFF);
    ctl.safe    = 1'b0;
    cfg.drained = 1'b0;
    wr(20'h00100, 7);
    note(16'h0100, 7);
    previous = apply_count;
    wr(20'h0000C, 32'h20);
    rd(20'h00010, 32'h0000_0401);
    repeat (5) @(negedge clk);
    if (cfg.drain_req) fail("drain requested outside the safe point");
    ctl.safe = 1'b1;
    repeat (3) @(negedge clk);
    if (!cfg.drain_req) fail("no drain request at the safe point");
    rd(20'h00010, 32'h0000_0407);
    if (cfg.cfg.cap.obs_decimation !== '0) fail("decimation active before the apply");
    // leaving the safe point as the drain completes withdraws the request
    ctl.safe = 1'b0;
    cfg.drained = 1'b1;
    repeat (2) @(negedge clk);
    if (cfg.drain_req) fail("drain request kept after the safe point was left");
    if (apply_count != previous) fail("apply outside the safe point");
    cfg.drained = 1'b0;
    ctl.safe = 1'b1;
    repeat (3) @(negedge clk);
    cfg.drained = 1'b1;
    repeat (3) @(negedge clk);
    if (apply_count != previous + 1) fail("apply did not happen once");
    if (!last_structure) fail("order change not flagged as a structure change");
    if (last_cfg.act.order != 4'd7) fail("applied order wrong");
    if (last_cfg.cap.power_low != 32'h11BB_33DD) fail("applied power_low wrong");
    if (last_cfg.cap.obs_decimation != 2'd3) fail("applied decimation wrong");
    rd(20'h0035C, 32'h3);
    rd(20'h00010, 32'h0000_0404);
    rd(20'h00300, 7);
    foreach (fields[i]) begin
      rd(20'(fields[i].offset), fields[i].written);
      rd(20'(fields[i].offset) + 20'h200, fields[i].written);
    end
    rd(20'h00020, 32'h0000_0001);

    // apply without a structure change
    wr(20'h00118, 32'h40);
    wr(20'h0000C, 32'h20);
    repeat (4) @(negedge clk);
    if (apply_count != previous + 2 || last_structure) fail("plain apply wrong");
    if (last_cfg.act.gain_step != 16'h40) fail("applied gain step wrong");

    // every structure field counts, one at a time
    for (int i = 1; i < 5; i++) begin
      logic [31:0] rdata;
      logic        err;
      int          waits;
      apb(1'b0, 20'h00300 + 20'(4 * i), 0, 0, rdata, err, waits);
      wr(20'h00100 + 20'(4 * i), (rdata == 1) ? 32'h2 : 32'h1);
      // keep the previous apply edge far enough back to be taken at once
      repeat (EnvSpacing) @(negedge clk);
      wr(20'h0000C, 32'h20);
      repeat (4) @(negedge clk);
      if (apply_count != previous + 2 + i || !last_structure) begin
        fail($sformatf(
             "structure field %0d not flagged (%0d applies, structure %0b)",
             i,
             apply_count - previous,
             last_structure
             ));
      end
    end
    cfg.drained = 1'b0;
  endtask

  task automatic test_env();
    int first;
    int previous;
    cfg.drained = 1'b1;
    ctl.safe    = 1'b1;

    // The random pass of test_config may leave bank 1 selected, so bank 0
    // is applied first, as the checks below assume.
    wr(20'h00408, 32'h0);
    note(16'h0408, 32'h0);
    repeat (EnvSpacing) @(negedge clk);
    wr(20'h0000C, 32'h20);
    repeat (EnvSpacing) @(negedge clk);

    // the group and its active copy end where the table ends
    rd(20'h00418, 0, 1'b1);
    rd(20'h0041C, 0, 1'b1);
    rd(20'h00440, 0, 1'b1);
    rd(20'h004FC, 0, 1'b1);
    rd(20'h00618, 0, 1'b1);
    rd(20'h00640, 0, 1'b1);
    rd(20'h006FC, 0, 1'b1);
    rd(20'h00500, 0, 1'b1);
    rd(20'h00700, 0, 1'b1);
    rd(20'h00800, 0, 1'b1);
    wr(20'h0041C, 32'h1, 1'b1);
    wr(20'h00600, 32'h1, 1'b1);

    // delay limits, sign extension and refusals on the strobed value
    wr(20'h0040C, 32'hFFFF_FC00);
    rd(20'h0040C, 32'hFFFF_FC00);
    wr(20'h0040C, 32'h0000_0C00);
    rd(20'h0040C, 32'h0000_0C00);
    wr(20'h0040C, 32'h0000_1C00);
    rd(20'h0040C, 32'hFFFF_FC00);
    wr(20'h0040C, 32'hFFFF_FBFF, 1'b1);
    wr(20'h0040C, 32'h0000_0C01, 1'b1);
    wr(20'h0040C, 32'h0000_1000, 1'b1);
    wr(20'h0040C, 32'h0000_0FFF, 1'b1);
    rd(20'h0040C, 32'hFFFF_FC00);
    wr(20'h0040C, 32'h0000_0005, 1'b0, 4'b0001);
    rd(20'h0040C, 32'hFFFF_FC05);
    wr(20'h0040C, 32'h0000_1000, 1'b1, 4'b0010);
    rd(20'h0040C, 32'hFFFF_FC05);
    wr(20'h0040C, 32'h0000_0B00, 1'b0, 4'b0010);
    rd(20'h0040C, 32'h0000_0B05);
    wr(20'h0040C, 32'hFFFF_FF80);
    rd(20'h0040C, 32'hFFFF_FF80);
    note(16'h040C, 32'hFFFF_FF80);
    wr(20'h00420, 32'h0002_0000);
    rd(20'h00420, 32'hFFFE_0000);
    wr(20'h00420, 32'h0001_FFFF);
    rd(20'h00420, 32'h0001_FFFF);
    note(16'h0420, 32'h0001_FFFF);

    // the shadow bank select reaches the envelope unit before any apply
    wr(20'h00408, 32'h1);
    note(16'h0408, 32'h1);
    @(negedge clk);
    if (cfg.env_shadow_bank !== 1'b1 || cfg.cfg.env.bank !== 1'b0) begin
      fail("shadow bank select not passed on, or active bank changed without an apply");
    end
    rd(20'h00608, 0);

    // an apply edge right after another waits until 20 edges lie between them
    repeat (EnvSpacing) @(negedge clk);
    previous = apply_count;
    wr(20'h0000C, 32'h20);
    repeat (4) @(negedge clk);
    if (apply_count != previous + 1) fail("spaced apply not taken at once");
    first = apply_edge[$];
    if (cfg.env_shadow_bank !== 1'b1 || cfg.cfg.env.bank !== 1'b1) fail("bank select not applied");
    wr(20'h00408, 32'h0);
    note(16'h0408, 32'h0);
    wr(20'h0000C, 32'h20);
    if (apply_count != previous + 1) fail("second apply taken too early");
    rd(20'h00010, 32'h0000_0407);
    while (apply_count == previous + 1 && edge_count < first + 3 * EnvSpacing) @(negedge clk);
    if (apply_count != previous + 2) begin
      fail("second apply never taken");
    end else if (apply_edge[$] != first + EnvSpacing) begin
      fail($sformatf(
           "second apply edge %0d edges after the first, expected %0d",
           apply_edge[$] - first,
           EnvSpacing
           ));
    end
    rd(20'h00010, 32'h0000_0404);
    foreach (fields[i]) begin
      if (fields[i].offset >= 16'h400) rd(20'(fields[i].offset) + 20'h200, fields[i].written);
    end
    if (cfg.cfg.env.bank !== 1'b0 || cfg.cfg.env.delay !== -13'sd128 ||
        cfg.cfg.env.fir[0] !== 18'h1FFFF) begin
      fail("applied envelope fields wrong");
    end
    cfg.drained = 1'b0;
  endtask

  task automatic test_commands();
    int previous[5];
    for (int i = 0; i < 5; i++) previous[i] = cmd_count[i];
    wr(20'h0000C, 32'h1F, 1'b0, 4'b0001);
    wr(20'h0000C, 32'h0A);
    wr(20'h0000C, 32'h1F, 1'b0, 4'b1110);
    repeat (2) @(negedge clk);
    if (cmd_count[0] != previous[0] + 1 || cmd_count[1] != previous[1] + 2 ||
        cmd_count[2] != previous[2] + 1 || cmd_count[3] != previous[3] + 2 ||
        cmd_count[4] != previous[4] + 1) begin
      fail("command pulses wrong");
    end
  endtask

  task automatic test_windows();
    logic [31:0] rdata;
    logic        err;
    int          waits;
    for (int w = 1; w < Windows; w++) begin
      apb(1'b0, {4'(w), 16'h0124}, 0, 0, rdata, err, waits);
      if (err || rdata !== {4'(w), 12'h5A5, 16'h0124} || waits < 2) begin
        fail($sformatf("window %0d read: 0x%08h err %0b after %0d waits", w, rdata, err, waits));
      end
      wr({4'(w), 16'h0010}, 32'h1234);
      rd({4'(w), 16'hFFFC}, 0, 1'b1);
    end
    // bank fields of STATUS come from the coefficient window
    ctl.running = 1'b1;
    rd(20'h00010, 32'h0000_040C);
    ctl.running = 1'b0;
  endtask

  task automatic test_interrupts();
    // clear everything, then raise events of several windows
    wr(20'h00020, 32'hFFFF_FFFF);
    wr(20'h00024, 32'hFFFF_FFFF);
    wr(20'h00028, 32'hFFFF_FFFF);
    wr(20'h0002C, 32'hFFFF_FFFF);
    rd(20'h00020, 0);
    @(negedge clk);
    events[3]  = 8'h05;
    events[7]  = 8'h01;
    events[12] = 8'h80;
    events[13] = 8'hFF;
    @(negedge clk);
    events[3]  = 8'h00;
    events[7]  = 8'h00;
    events[12] = 8'h00;
    events[13] = 8'h00;
    rd(20'h00020, 32'h0500_0000);
    rd(20'h00024, 32'h0100_0000);
    rd(20'h0002C, 32'h0000_0080);
    rd(20'h00040, 0);
    if (irq) fail("irq without an enable");
    wr(20'h00034, 32'hFFFF_FFFF);
    rd(20'h00034, 32'hFFFF_FFFF);
    wr(20'h0003C, 32'hFFFF_FFFF);
    rd(20'h0003C, 32'h0000_00FF);
    @(negedge clk);
    if (!irq) fail("irq not raised");
    rd(20'h00040, 32'h8000_1080);
    wr(20'h00024, 32'h0100_0000);
    wr(20'h0002C, 32'h0000_0080);
    @(negedge clk);
    if (irq) fail("irq not cleared");
    // error transfers set the access error event
    rd(20'h00044, 0, 1'b1);
    rd(20'h00020, 32'h0500_0002);
    wr(20'h00020, 32'h0500_0002);
    rd(20'h00020, 0);
  endtask

  initial begin
    for (int w = 0; w < Windows; w++) events[w] = '0;
    for (int i = 0; i < 5; i++) cmd_count[i] = 0;
    ctl.safe    = 1'b1;
    ctl.running = 1'b0;
    cfg.drained = 1'b0;
    build_map();
    repeat (3) @(negedge clk);
    test_reset_access();
    test_config();
    test_apply();
    test_env();
    test_commands();
    test_windows();
    test_interrupts();
    for (int w = 1; w < Windows; w++) errors += model_errors[w];
    if (errors == 0) begin
      $display("tdpd_regs_tb: 1 passed, 0 failed");
    end else begin
      $error("tdpd_regs_tb: 0 passed, 1 failed (%0d errors)", errors);
    end
    $finish;
  end

  tdpd_unit_watchdog u_watchdog (.clk(clk));

endmodule
