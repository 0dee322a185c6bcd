// =============================================================================
// tdpd_pachar_tb.sv : PA characterization unit testbench
// =============================================================================

module tdpd_pachar_tb;
  import tdpd_pkg::*;

  localparam int unsigned Slots = PaSlots;
  localparam logic [15:0] AddrStatus = 16'h0000;
  localparam logic [15:0] AddrTuples = 16'h0004;
  localparam logic [15:0] AddrCycles = 16'h0008;
  localparam logic [15:0] AddrErrLo = 16'h0010;
  localparam logic [15:0] AddrErrHi = 16'h0014;
  localparam logic [15:0] AddrRefLo = 16'h0018;
  localparam logic [15:0] AddrRefHi = 16'h001C;
  localparam logic [15:0] AddrModel = 16'h1000;
  localparam logic [15:0] AddrStep = 16'h2000;

  logic clk;
  logic rst_n;

  tdpd_cfg_if cfg ();
  tdpd_ctl_if ctl ();
  tdpd_engctl_if engctl ();
  tdpd_aligned_if aligned ();
  tdpd_hmodel_if hmodel ();
  tdpd_win_if win ();

  tdpd_pachar dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg.unit),
      .ctl    (ctl.mon),
      .engctl (engctl.eng),
      .aligned(aligned.pachar),
      .hmodel (hmodel.pachar),
      .win    (win.dev)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  int     errors;
  int     done_count;
  int     done_events;
  int     saturation_events;
  int     take_count;
  longint cycle_now;
  longint first_take_cycle;
  longint last_take_cycle;

  always @(posedge clk) begin
    cycle_now <= cycle_now + 1;
    if (rst_n) begin
      if (engctl.done) done_count <= done_count + 1;
      if (win.events[0]) done_events <= done_events + 1;
      if (win.events[1]) saturation_events <= saturation_events + 1;
      if (win.events[7:2] != '0) begin
        $error("undefined event bits %b", win.events);
        errors <= errors + 1;
      end
      if (aligned.valid && aligned.take_pachar && aligned.ready_pachar) begin
        if (take_count == 0) first_take_cycle <= cycle_now;
        last_take_cycle <= cycle_now;
        take_count      <= take_count + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window access
  // ---------------------------------------------------------------------------
  task automatic window(input logic write, input logic [15:0] addr, input logic [31:0] data,
                        output logic [31:0] rdata, output logic err);
    @(negedge clk);
    win.req   = 1'b1;
    win.write = write;
    win.addr  = addr;
    win.wdata = data;
    win.wstrb = 4'hF;
    @(negedge clk);
    win.req = 1'b0;
    do @(negedge clk); while (!win.ack);
    rdata = win.rdata;
    err   = win.err;
  endtask

  task automatic expect_write(input logic [15:0] addr, input logic [31:0] data, input logic refuse,
                              input string what);
    logic [31:0] rdata;
    logic        err;
    window(1'b1, addr, data, rdata, err);
    if (err !== refuse) begin
      $error("%s: write 0x%04h err %0b, expected %0b", what, addr, err, refuse);
      errors++;
    end
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] value, input logic refuse,
                             input string what);
    logic [31:0] rdata;
    logic        err;
    window(1'b0, addr, '0, rdata, err);
    if (err !== refuse || rdata !== value) begin
      $error("%s: read 0x%04h = 0x%08h err %0b, expected 0x%08h err %0b", what, addr, rdata, err,
             value, refuse);
      errors++;
    end
  endtask

  function automatic logic [31:0] extend(input logic signed [CoefWidth-1:0] value);
    return 32'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  task automatic pulse_reset_model();
    @(negedge clk);
    engctl.reset_model = 1'b1;
    @(negedge clk);
    engctl.reset_model = 1'b0;
  endtask

  task automatic configure(input int order, input int memory);
    @(negedge clk);
    cfg.cfg.eng.pa_order  = 4'(order);
    cfg.cfg.eng.pa_memory = 3'(memory);
    repeat (3) @(negedge clk);
  endtask

  int  file;
  int  block_index;
  int  model_re   [Slots];
  int  model_im   [Slots];
  int  saturated_blocks;
  real worst_full;
  real worst_mid;

  task automatic check_model(input string what);
    int re;
    int im;
    int code;
    for (int slot = 0; slot < Slots; slot++) begin
      code = $fscanf(file, "%d %d\n", re, im);
      if (code != 2) $fatal(1, "case file: model line");
      model_re[slot] = re;
      model_im[slot] = im;
      if (hmodel.h[slot].re !== CoefWidth'(re) || hmodel.h[slot].im !== CoefWidth'(im)) begin
        if (errors < 20) begin
          $error("%s block %0d slot %0d: h = (%0d, %0d), expected (%0d, %0d)", what, block_index,
                 slot, $signed(hmodel.h[slot].re), $signed(hmodel.h[slot].im), re, im);
        end
        errors++;
      end
    end
  endtask

  task automatic check_sums(input string what);
    longint err_energy;
    longint ref_energy;
    int     saturated;
    int     code;
    string  tag;
    code = $fscanf(file, "%s %d %d %d\n", tag, err_energy, ref_energy, saturated);
    if (code != 4 || tag != "E") $fatal(1, "case file: sums line");
    if (engctl.err_energy !== 48'(err_energy) || engctl.ref_energy !== 48'(ref_energy)) begin
      $error("%s block %0d: sums %0d %0d, expected %0d %0d", what, block_index, engctl.err_energy,
             engctl.ref_energy, err_energy, ref_energy);
      errors++;
    end
    if (engctl.saturated !== 1'(saturated)) begin
      $error("%s block %0d: saturated %0b, expected %0d", what, block_index, engctl.saturated,
             saturated);
      errors++;
    end
    if (saturated != 0) saturated_blocks++;
    expect_read(AddrErrLo, err_energy[31:0], 1'b0, "ERR_LO");
    expect_read(AddrErrHi, 32'(err_energy[47:32]), 1'b0, "ERR_HI");
    expect_read(AddrRefLo, ref_energy[31:0], 1'b0, "REF_LO");
    expect_read(AddrRefHi, 32'(ref_energy[47:32]), 1'b0, "REF_HI");
  endtask

  task automatic run_block(input int count, input int gaps, input int toggle, input int stop,
                           input int bound, input string what);
    logic [15:0] yr          [$];
    logic [15:0] yi          [$];
    logic [15:0] zr          [$];
    logic [15:0] zi          [$];
    logic        seen        [$];
    string       line;
    int          a;
    int          b;
    int          c;
    int          d;
    int          flag;
    int          code;
    int          index;
    int          done_before;
    int          timeout;
    logic        will_take;
    logic        stopped;
    logic [31:0] tuples;
    logic [31:0] cycles;
    logic        err;
    real         per_sample;

    for (int n = 0; n < count; n++) begin
      // A fifth field is the observed flag, 1 when it is left out. The
      // default goes after the line, because a $sscanf that runs out of
      // text may return -1 rather than the count of fields read.
      if ($fgets(line, file) == 0) $fatal(1, "case file: tuple line missing");
      code = $sscanf({line, " 1"}, "%d %d %d %d %d", a, b, c, d, flag);
      if (code != 5) $fatal(1, "case file: tuple line");
      yr.push_back(16'(a));
      yi.push_back(16'(b));
      zr.push_back(16'(c));
      zi.push_back(16'(d));
      seen.push_back(flag != 0);
    end

    done_before = done_count;
    @(negedge clk);
    engctl.start = 1'b1;
    take_count   = 0;
    @(negedge clk);
    engctl.start = 1'b0;

    index        = 0;
    will_take    = 1'b0;
    stopped      = 1'b0;
    timeout      = 0;
    while (!stopped && index < count) begin
      if (will_take) index++;
      if (stop >= 0 && index == stop) begin
        aligned.valid = 1'b0;
        engctl.stop   = 1'b1;
        stopped       = 1'b1;
        @(negedge clk);
        engctl.stop = 1'b0;
        break;
      end
      if (index >= count) break;
      if (!(aligned.valid && aligned.take_pachar) || will_take) begin
        if ($urandom_range(99) < gaps) begin
          aligned.valid = 1'b0;
        end else if ($urandom_range(99) < toggle) begin
          aligned.valid       = 1'b1;
          aligned.take_pachar = 1'b0;
          aligned.yc          = sample_t'($urandom);
          aligned.z           = sample_t'($urandom);
          aligned.observed    = 1'($urandom);
          aligned.first       = 1'($urandom);
          aligned.last        = 1'($urandom);
        end else begin
          aligned.valid       = 1'b1;
          aligned.take_pachar = 1'b1;
          aligned.yc.i        = yr[index];
          aligned.yc.q        = yi[index];
          aligned.z.i         = zr[index];
          aligned.z.q         = zi[index];
          aligned.observed    = seen[index];
          aligned.first       = (index == 0);
          aligned.last        = (index == count - 1);
        end
      end
      will_take = aligned.valid && aligned.take_pachar && aligned.ready_pachar;
      @(negedge clk);
      if (!aligned.take_pachar) aligned.valid = 1'b0;
      timeout++;
      if (timeout > 200 * count + 1000)
        $fatal(1, "%s block %0d: stream stalled", what, block_index);
    end
    aligned.valid       = 1'b0;
    aligned.take_pachar = 1'b0;

    // the last sample is still in flight, so a write must be refused
    if (stop < 0) begin
      window(1'b1, AddrModel, 32'h0001_2345, tuples, err);
      if (!err) begin
        $error("%s block %0d: coefficient write accepted while busy", what, block_index);
        errors++;
      end
    end

    timeout = 0;
    while (engctl.busy) begin
      @(negedge clk);
      timeout++;
      if (timeout > 2000) $fatal(1, "%s block %0d: busy stuck", what, block_index);
    end
    repeat (2) @(negedge clk);

    if (stop >= 0) begin
      if (done_count != done_before) begin
        $error("%s block %0d: done after stop", what, block_index);
        errors++;
      end
      if (take_count != stop) begin
        $error("%s block %0d: %0d tuples taken, expected %0d", what, block_index, take_count, stop);
        errors++;
      end
    end else begin
      if (done_count != done_before + 1) begin
        $error("%s block %0d: %0d done pulses", what, block_index, done_count - done_before);
        errors++;
      end
      if (take_count != count) begin
        $error("%s block %0d: %0d tuples taken of %0d", what, block_index, take_count, count);
        errors++;
      end
      window(1'b0, AddrTuples, '0, tuples, err);
      window(1'b0, AddrCycles, '0, cycles, err);
      if (tuples != 32'(count)) begin
        $error("%s block %0d: TUPLES %0d", what, block_index, tuples);
        errors++;
      end
      if (bound > 0) begin
        per_sample = real'(last_take_cycle - first_take_cycle) / real'(count - 1);
        $display(
            "cycles per sample: order %0d memory %0d: %0.2f between takes, %0.2f from CYCLES (%0d cycles, %0d samples)",
            cfg.cfg.eng.pa_order, cfg.cfg.eng.pa_memory, per_sample, real'(cycles) / real'(count),
            cycles, count);
        if (per_sample > real'(bound)) begin
          $error("%s block %0d: %0.2f cycles per sample, bound %0d", what, block_index, per_sample,
                 bound);
          errors++;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed window checks
  // ---------------------------------------------------------------------------
  task automatic window_checks();
    logic [31:0] rdata;
    logic        err;
    expect_read(AddrStatus, 32'h0, 1'b0, "STATUS idle");
    expect_read(AddrStep + 16'(4 * 17), 32'd12, 1'b0, "STEP reset");
    expect_write(AddrStep + 16'(4 * 17), 32'd2, 1'b1, "STEP below range");
    expect_write(AddrStep + 16'(4 * 17), 32'd35, 1'b1, "STEP above range");
    expect_write(AddrStep + 16'(4 * 17), 32'd34, 1'b0, "STEP in range");
    expect_read(AddrStep + 16'(4 * 17), 32'd34, 1'b0, "STEP read back");
    expect_write(AddrStep + 16'(4 * 17), 32'd12, 1'b0, "STEP restore");
    expect_write(AddrStatus, 32'd1, 1'b1, "STATUS write");
    expect_write(AddrErrLo, 32'd1, 1'b1, "ERR_LO write");
    expect_read(16'h3000, 32'h0, 1'b1, "unmapped page");
    expect_read(16'h0020, 32'h0, 1'b1, "unmapped status word");
    expect_read(AddrModel + 16'(8 * Slots), 32'h0, 1'b1, "slot past the model");
    expect_read(AddrStep + 16'(4 * Slots), 32'h0, 1'b1, "step past the model");

    // last words of the slot field, and writes past the model
    expect_read(AddrModel + 16'(8 * 127 + 4), 32'h0, 1'b1, "last model word");
    expect_read(AddrStep + 16'(4 * 127), 32'h0, 1'b1, "last step word");
    expect_write(AddrModel + 16'(8 * Slots), 32'h0000_1111, 1'b1, "H_RE past the model");
    expect_write(AddrModel + 16'(8 * 127 + 4), 32'h0000_2222, 1'b1, "H_IM past the model");
    expect_write(AddrStep + 16'(4 * Slots), 32'd20, 1'b1, "STEP past the model");
    expect_write(AddrStep + 16'(4 * 127), 32'd21, 1'b1, "STEP at the last word");
    for (int slot = 0; slot < Slots; slot++) begin
      expect_read(AddrStep + 16'(4 * slot), 32'd12, 1'b0, "STEP after writes past the model");
      if (hmodel.h[slot] !== '0) begin
        $error("slot %0d written by a write past the model", slot);
        errors++;
      end
    end

    // slot 0 is enabled at every order, so its writes read back
    expect_write(AddrModel, 32'h0003_FFFF, 1'b0, "H_RE write");
    expect_read(AddrModel, 32'hFFFF_FFFF, 1'b0, "H_RE sign extension");
    expect_write(AddrModel + 16'd4, 32'h0000_1234, 1'b0, "H_IM write");
    expect_read(AddrModel + 16'd4, 32'h0000_1234, 1'b0, "H_IM read back");
    ctl.running = 1'b1;
    expect_write(AddrModel, 32'h0000_0055, 1'b1, "H_RE write while running");
    expect_write(AddrStep, 32'd20, 1'b1, "STEP write while running");
    ctl.running = 1'b0;
    expect_read(AddrModel, 32'hFFFF_FFFF, 1'b0, "H_RE after refused write");
    expect_read(AddrStep, 32'd12, 1'b0, "STEP after refused write");

    // reset_model clears the model but keeps the steps
    pulse_reset_model();
    @(negedge clk);
    expect_read(AddrModel, 32'h0, 1'b0, "H_RE after reset_model");
    expect_read(AddrModel + 16'd4, 32'h0, 1'b0, "H_IM after reset_model");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    string        path;
    string        tag;
    int           code;
    int           x;
    int           y;
    int           z;
    int           v;
    int           blocks;
    logic  [31:0] rdata;
    logic         err;

    errors                = 0;
    done_count            = 0;
    done_events           = 0;
    saturation_events     = 0;
    take_count            = 0;
    cycle_now             = 0;
    saturated_blocks      = 0;
    block_index           = 0;
    blocks                = 0;

    rst_n                 = 1'b0;
    cfg.cfg               = '0;
    cfg.apply             = 1'b0;
    cfg.structure_change  = 1'b0;
    cfg.cfg.eng.pa_order  = 4'd5;
    cfg.cfg.eng.pa_memory = 3'd2;
    ctl.running           = 1'b0;
    engctl.start          = 1'b0;
    engctl.stop           = 1'b0;
    engctl.reset_model    = 1'b0;
    aligned.valid         = 1'b0;
    aligned.take_pachar   = 1'b0;
    aligned.take_learn    = 1'b0;
    aligned.first         = 1'b0;
    aligned.last          = 1'b0;
    aligned.u             = '0;
    aligned.yc            = '0;
    aligned.z             = '0;
    aligned.observed      = 1'b1;
    win.req               = 1'b0;
    win.write             = 1'b0;
    win.addr              = '0;
    win.wdata             = '0;
    win.wstrb             = '0;

    if (!$value$plusargs("case=%s", path)) $fatal(1, "no +case=FILE");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    if (engctl.busy !== 1'b0 || aligned.ready_pachar !== 1'b0) begin
      $error("engine not idle after reset");
      errors++;
    end
    for (int slot = 0; slot < Slots; slot++) begin
      if (hmodel.h[slot] !== '0) begin
        $error("model slot %0d not zero after reset", slot);
        errors++;
      end
    end
    window_checks();

    forever begin
      code = $fscanf(file, "%s", tag);
      if (code != 1) $fatal(1, "case file ends without X");
      if (tag == "X") break;
      case (tag)
        "C": begin
          code = $fscanf(file, "%d %d\n", x, y);
          if (code != 2) $fatal(1, "case file: configuration line");
          configure(x, y);
        end
        "S": begin
          code = $fscanf(file, "%d %d\n", x, y);
          if (code != 2) $fatal(1, "case file: step line");
          expect_write(AddrStep + 16'(4 * x), 32'(y), 1'b0, "STEP");
        end
        "W": begin
          code = $fscanf(file, "%d %d %d\n", x, y, z);
          if (code != 3) $fatal(1, "case file: model write line");
          expect_write(AddrModel + 16'(8 * x), 32'(y), 1'b0, "H_RE");
          expect_write(AddrModel + 16'(8 * x + 4), 32'(z), 1'b0, "H_IM");
        end
        "R": begin
          pulse_reset_model();
        end
        "B": begin
          code = $fscanf(file, "%d %d %d %d %d\n", x, y, z, v, blocks);
          if (code != 5) $fatal(1, "case file: block line");
          run_block(x, y, z, v, blocks, path);
          code = $fscanf(file, "%s\n", tag);
          if (code != 1 || tag != "H") $fatal(1, "case file: H expected");
          check_model(path);
          check_sums(path);
          for (int probe = 0; probe < 2; probe++) begin
            int slot;
            slot = (probe == 0) ? 0 : int'($urandom_range(Slots - 1));
            expect_read(AddrModel + 16'(8 * slot), extend(CoefWidth'(model_re[slot])), 1'b0,
                        "H_RE");
            expect_read(AddrModel + 16'(8 * slot + 4), extend(CoefWidth'(model_im[slot])), 1'b0,
                        "H_IM");
          end
          block_index++;
        end
        default: $fatal(1, "case file: unknown command %s", tag);
      endcase
    end

    if (done_events != done_count) begin
      $error("%0d done events for %0d done pulses", done_events, done_count);
      errors++;
    end
    if (saturation_events != saturated_blocks) begin
      $error("%0d saturation events for %0d saturated blocks", saturation_events, saturated_blocks);
      errors++;
    end

    if (errors == 0) begin
      $display("PASS %s: %0d blocks, %0d done pulses, %0d saturated blocks", path, block_index,
               done_count, saturated_blocks);
    end else begin
      $error("FAIL %s: %0d errors", path, errors);
    end
    $finish;
  end

  tdpd_unit_watchdog u_watchdog (.clk(clk));

endmodule
