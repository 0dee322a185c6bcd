// =============================================================================
// tdpd_stat_tb.sv : statistics unit testbench against the Python model
// =============================================================================

// Plays one case written by gen_stat_case.py. Every input changes on the
// falling edge, so stream line t and the operations of time t are sampled at
// the rising edge that follows falling edge t. Outputs are read on the
// falling edge as well. Event and clear pulses last one cycle and do not hold
// the operations that follow.
module tdpd_stat_tb;
  import tdpd_pkg::*;

  localparam int unsigned AckTimeout = 400;

  // ---------------------------------------------------------------------------
  // Clock and unit
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic tx_ready;
  logic obs_ready;

  always #5 clk = ~clk;

  tdpd_cfg_if cfg_bus ();
  tdpd_stream_if tx_tap ();
  tdpd_stream_if act_tap ();
  tdpd_stream_if out_tap ();
  tdpd_stream_if obs_tap ();
  tdpd_stat_ev_if events ();
  tdpd_trip_if trip ();
  tdpd_win_if win ();

  tdpd_stat dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .tx_ready (tx_ready),
      .obs_ready(obs_ready),
      .cfg      (cfg_bus.unit),
      .tx_tap   (tx_tap.mon),
      .act_tap  (act_tap.mon),
      .out_tap  (out_tap.mon),
      .obs_tap  (obs_tap.mon),
      .events   (events.stat),
      .trip     (trip.stat),
      .win      (win.dev)
  );

  tdpd_unit_watchdog u_watchdog (.clk(clk));

  // ---------------------------------------------------------------------------
  // Case files
  // ---------------------------------------------------------------------------
  string case_dir;
  int    stream_file;
  int    op_file;
  int    failures = 0;
  int    checks = 0;
  longint unsigned now = 0;

  initial begin
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "no +case");
    stream_file = $fopen({case_dir, "/stream.txt"}, "r");
    op_file     = $fopen({case_dir, "/ops.txt"}, "r");
    if (stream_file == 0 || op_file == 0) $fatal(1, "case files missing in %s", case_dir);
  end

  // ---------------------------------------------------------------------------
  // Streams, one line per falling edge
  // ---------------------------------------------------------------------------
  logic [  3:0] line_valid;
  logic [127:0] line_input;
  logic [127:0] line_cfr;
  logic [127:0] line_output;
  logic [127:0] line_obs;

  initial begin
    tx_ready  = 1'b1;
    obs_ready = 1'b1;
    tx_tap.valid  = 1'b0;
    tx_tap.data   = '0;
    act_tap.valid = 1'b0;
    act_tap.data  = '0;
    out_tap.valid = 1'b0;
    out_tap.data  = '0;
    obs_tap.valid = 1'b0;
    obs_tap.data  = '0;
    forever begin
      @(negedge clk);
      if ($fscanf(stream_file, "%h %h %h %h %h\n", line_valid, line_input, line_cfr,
                  line_output, line_obs) == 5) begin
        tx_tap.valid  = line_valid[0];
        tx_tap.data   = group_t'(line_input);
        act_tap.valid = line_valid[1];
        act_tap.data  = group_t'(line_cfr);
        out_tap.valid = line_valid[2];
        out_tap.data  = group_t'(line_output);
        obs_tap.valid = line_valid[3];
        obs_tap.data  = group_t'(line_obs);
      end else begin
        tx_tap.valid  = 1'b0;
        act_tap.valid = 1'b0;
        out_tap.valid = 1'b0;
        obs_tap.valid = 1'b0;
      end
    end
  end

  always @(negedge clk) now <= now + 1;

  // ---------------------------------------------------------------------------
  // Event pulses, counted at the rising edge that ends them
  // ---------------------------------------------------------------------------
  int event_count[WinEvents];

  initial begin
    foreach (event_count[e]) event_count[e] = 0;
    forever begin
      @(posedge clk);
      if (rst_n !== 1'b1) continue;
      for (int e = 0; e < WinEvents; e++) begin
        if (win.events[e] === 1'b1) event_count[e]++;
        else if (win.events[e] !== 1'b0) begin
          $error("event %0d unknown at %0d", e, now);
          failures++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Operations
  // ---------------------------------------------------------------------------
  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      $error("t=%0d: %s", now, what);
    end
  endtask

  // pulses of the previous cycle end at every falling edge of the operation loop
  task automatic next_cycle();
    @(negedge clk);
    trip.clear = 1'b0;
    {events.frozen, events.rollback, events.commit, events.eng_saturated, events.cfr_dropped,
     events.cfr_clipped, events.act_saturated} = '0;
  endtask

  function automatic void args(input string op, input int got, input int wanted);
    if (got != wanted)
      $fatal(1, "operation %s at %0d: %0d of %0d arguments read", op, now, got, wanted);
  endfunction

  task automatic access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                        input logic [3:0] wstrb, output logic [31:0] rdata, output logic err);
    int waited;
    win.req   = 1'b1;
    win.write = write;
    win.addr  = addr;
    win.wdata = wdata;
    win.wstrb = wstrb;
    next_cycle();
    win.req = 1'b0;
    waited  = 0;
    while (win.ack !== 1'b1) begin
      next_cycle();
      waited++;
      if (waited > AckTimeout) $fatal(1, "no ack for %h at %0d", addr, now);
    end
    rdata = win.rdata;
    err   = win.err;
  endtask

  initial begin
    string             op;
    longint unsigned   at;
    logic       [31:0] a;
    logic       [31:0] b;
    logic       [31:0] c;
    logic       [31:0] rdata;
    logic              err;
    int                n[4];
    stat_cfg_t         stat;
    logic       [31:0] field   [10];
    string             line;
    int                fields;

    win.req   = 1'b0;
    win.write = 1'b0;
    win.addr  = '0;
    win.wdata = '0;
    win.wstrb = '0;
    trip.clear = 1'b0;
    events.act_saturated = 1'b0;
    events.cfr_clipped   = 1'b0;
    events.cfr_dropped   = 1'b0;
    events.eng_saturated = 1'b0;
    events.commit        = 1'b0;
    events.rollback      = 1'b0;
    events.frozen        = 1'b0;
    events.env_clamped   = 1'b0;
    cfg_bus.cfg                        = '0;
    cfg_bus.cfg.stat.power_window_log2 = 4'd10;
    cfg_bus.cfg.stat.trip_level        = '1;
    cfg_bus.apply            = 1'b0;
    cfg_bus.structure_change = 1'b0;
    cfg_bus.drain_req        = 1'b0;

    @(negedge clk);
    forever begin
      if ($fscanf(op_file, "%d %s", at, op) != 2) $fatal(1, "ops file ends without end");
      if (at < now) $fatal(1, "operation %s for %0d is late at %0d", op, at, now);
      while (now < at) next_cycle();

      // one-cycle pulses end at the next falling edge
      case (op)
        "reset": begin
          args(op, $fscanf(op_file, "%d\n", a), 1);
          rst_n = 1'b0;
          repeat (a) next_cycle();
          rst_n = 1'b1;
        end
        // a reset driven just after a rising edge, as a synchronous source drives it
        "reset_late": begin
          args(op, $fscanf(op_file, "%d\n", a), 1);
          @(posedge clk);
          rst_n <= 1'b0;
          repeat (a) @(posedge clk);
          rst_n <= 1'b1;
          next_cycle();
        end
        // The tenth field, OBS_DECIMATION, is 0 when a case leaves it out. The
        // default goes after the line, because a $sscanf that runs out of
        // text may return -1 rather than the count of fields read.
        "cfg": begin
          if ($fgets(line, op_file) == 0) $fatal(1, "operation cfg at %0d: no fields", now);
          fields = $sscanf({line, " 0"}, "%h %h %h %h %h %h %h %h %h %h", field[0], field[1],
                           field[2], field[3], field[4], field[5], field[6], field[7], field[8],
                           field[9]);
          if (fields != 10) begin
            $fatal(1, "operation cfg at %0d: %0d fields read", now, fields);
          end
          stat.power_window_log2 = field[0][3:0];
          stat.trip_level        = field[1];
          stat.fft_tap           = field[2][1:0];
          stat.hist_tap          = field[3][1:0];
          stat.carriers          = field[4][2:0];
          for (int c = 0; c < 4; c++) stat.carrier_bins[c] = field[5+c][15:0];
          cfg_bus.cfg.stat = stat;
          cfg_bus.cfg.cap.obs_decimation = field[9][DecimWidth-1:0];
        end
        "clear_trip": begin
          trip.clear = 1'b1;
        end
        "event": begin
          args(op, $fscanf(op_file, "%h\n", a), 1);
          {events.frozen, events.rollback, events.commit, events.eng_saturated,
           events.cfr_dropped, events.cfr_clipped, events.act_saturated} = a[6:0];
        end
        "read": begin
          args(op, $fscanf(op_file, "%h %h %h\n", a, b, c), 3);
          access(1'b0, a[15:0], '0, '0, rdata, err);
          check(err === 1'b0 && (rdata & c) === (b & c),
                $sformatf("read %h: %h err %b, expected %h mask %h", a, rdata, err, b, c));
        end
        "read_err": begin
          args(op, $fscanf(op_file, "%h\n", a), 1);
          access(1'b0, a[15:0], '0, '0, rdata, err);
          check(err === 1'b1 && rdata === '0, $sformatf("read %h: no error", a));
        end
        "write": begin
          args(op, $fscanf(op_file, "%h %h %h\n", a, b, c), 3);
          access(1'b1, a[15:0], b, c[3:0], rdata, err);
          check(err === 1'b0, $sformatf("write %h: error", a));
        end
        "write_err": begin
          args(op, $fscanf(op_file, "%h %h %h\n", a, b, c), 3);
          access(1'b1, a[15:0], b, c[3:0], rdata, err);
          check(err === 1'b1, $sformatf("write %h: no error", a));
        end
        "trip": begin
          args(op, $fscanf(op_file, "%d\n", a), 1);
          check(trip.trip === a[0], $sformatf("trip %b, expected %0d", trip.trip, a));
        end
        "events": begin
          args(op, $fscanf(op_file, "%d %d %d %d\n", n[0], n[1], n[2], n[3]), 4);
          for (int e = 0; e < 4; e++) begin
            check(event_count[e] == n[e], $sformatf("event %0d: %0d pulses, expected %0d", e,
                                                    event_count[e], n[e]));
          end
          for (int e = 4; e < WinEvents; e++) begin
            check(event_count[e] == 0, $sformatf("event %0d pulsed", e));
          end
        end
        "end": begin
          if (failures == 0 && checks > 0) $display("PASS: %0d checks passed, 0 failed", checks);
          else $error("FAIL: %0d checks, %0d failed", checks, failures);
          $finish;
        end
        default: $fatal(1, "unknown operation %s", op);
      endcase
    end
  end

endmodule
