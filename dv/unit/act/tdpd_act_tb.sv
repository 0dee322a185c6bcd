// =============================================================================
// tdpd_act_tb.sv : actuator unit testbench against the Python model
// =============================================================================

// Plays one case written by gen_act_case.py. Inputs change on the falling
// edge, so row c of the stimulus is sampled at rising edge c, and the
// outputs seen just before that edge are compared with row c of the
// expected values.
module tdpd_act_tb;
  import tdpd_pkg::*;

  localparam int unsigned MaxCycles = 65536;
  localparam int unsigned Sets = 16;
  localparam int unsigned StimWidth = 216;
  localparam int unsigned ExpectWidth = 176;
  localparam int unsigned SetWidth = Slots * 2 * CoefWidth;
  localparam int unsigned ResetCycles = 4;

  // ---------------------------------------------------------------------------
  // Clock, reset and unit
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  tdpd_cfg_if cfg_bus ();
  tdpd_stream_if act_in ();
  tdpd_stream_if act_out ();
  tdpd_coef_if coef_bus ();
  tdpd_gain_if gain ();
  tdpd_win_if win ();

  tdpd_act dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_bus.unit),
      .in   (act_in.snk),
      .out  (act_out.src),
      .coef (coef_bus.act),
      .gain (gain.act),
      .win  (win.dev)
  );

  // ---------------------------------------------------------------------------
  // Case files
  // ---------------------------------------------------------------------------
  logic [  StimWidth-1:0] stim       [MaxCycles];
  logic [ExpectWidth-1:0] expected   [MaxCycles];
  logic [   SetWidth-1:0] sets       [     Sets];
  logic [           31:0] length_word[        1];

  typedef struct packed {
    logic [9:0]  spare;
    logic        rst_n;
    logic        valid;
    logic        ramp_down;
    logic        ramp_up;
    logic [3:0]  set;
    logic        tag;
    logic [3:0]  order;
    logic [2:0]  memory;
    logic [2:0]  lag;
    logic [2:0]  lead;
    logic [2:0]  cross_order;
    logic [16:0] gain_floor;
    logic [15:0] gain_step;
    logic        win_req;
    logic        win_write;
    logic [15:0] win_addr;
    logic        win_wdata;
    logic        win_wstrb;
    group_t      data;
  } stim_t;

  typedef struct packed {
    logic [1:0]  spare;
    logic        check;
    logic        valid;
    logic        at_unity;
    logic        at_floor;
    logic        ack;
    logic        err;
    logic [31:0] rdata;
    logic [7:0]  events;
    group_t      data;
  } expect_t;

  // ---------------------------------------------------------------------------
  // Drive
  // ---------------------------------------------------------------------------
  task automatic drive(input stim_t row, input logic in_reset);
    rst_n                       = row.rst_n && !in_reset;
    act_in.valid                = row.valid;
    act_in.data                 = row.data;
    gain.ramp_down              = row.ramp_down;
    gain.ramp_up                = row.ramp_up;
    coef_bus.coef               = coef_set_t'(sets[row.set]);
    coef_bus.tag                = row.tag;
    coef_bus.learned            = 1'b0;
    cfg_bus.cfg                 = '0;
    cfg_bus.cfg.act.order       = row.order;
    cfg_bus.cfg.act.memory      = row.memory;
    cfg_bus.cfg.act.lag         = row.lag;
    cfg_bus.cfg.act.lead        = row.lead;
    cfg_bus.cfg.act.cross_order = row.cross_order;
    cfg_bus.cfg.act.gain_floor  = row.gain_floor;
    cfg_bus.cfg.act.gain_step   = row.gain_step;
    cfg_bus.apply               = 1'b0;
    cfg_bus.structure_change    = 1'b0;
    win.req                     = row.win_req && !in_reset;
    win.write                   = row.win_write;
    win.addr                    = row.win_addr;
    win.wdata                   = {31'(0), row.win_wdata};
    win.wstrb                   = {3'b000, row.win_wstrb};
  endtask

  // ---------------------------------------------------------------------------
  // Check
  // ---------------------------------------------------------------------------
  int unsigned errors = 0;
  int unsigned checked_groups = 0;
  int unsigned checked_accesses = 0;

  task automatic report(input string what, input int unsigned cycle, input logic [127:0] seen,
                        input logic [127:0] wanted);
    errors++;
    if (errors <= 10) begin
      $error("tdpd_act_tb: cycle %0d %s: seen %h expected %h", cycle, what, seen, wanted);
    end
  endtask

  task automatic check(input int unsigned cycle, input expect_t want);
    if (!want.check) begin
      return;
    end
    if (act_out.valid !== want.valid) begin
      report("valid", cycle, 128'(act_out.valid), 128'(want.valid));
    end
    if (act_out.data !== want.data) begin
      report("data", cycle, act_out.data, want.data);
    end
    if (gain.at_unity !== want.at_unity || gain.at_floor !== want.at_floor) begin
      report("gain status", cycle, 128'({gain.at_unity, gain.at_floor}), 128'({
             want.at_unity, want.at_floor}));
    end
    if (win.ack !== want.ack || win.err !== want.err || win.rdata !== want.rdata) begin
      report("window", cycle, 128'({win.ack, win.err, win.rdata}), 128'({
             want.ack, want.err, want.rdata}));
    end
    if (win.events !== want.events) begin
      report("events", cycle, 128'(win.events), 128'(want.events));
    end
    if (want.valid) begin
      checked_groups++;
    end
    if (want.ack) begin
      checked_accesses++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    string       case_dir;
    string       dump_name;
    int          dump;
    int unsigned cycles;

    if (!$value$plusargs("case=%s", case_dir)) begin
      $fatal(1, "tdpd_act_tb: +case=DIR is required");
    end
    $readmemh({case_dir, "/stim.hex"}, stim);
    $readmemh({case_dir, "/expect.hex"}, expected);
    $readmemh({case_dir, "/sets.hex"}, sets);
    $readmemh({case_dir, "/length.hex"}, length_word);
    cycles = length_word[0];

    // output groups, one hex line each, for the error measurement of a case
    dump = 0;
    if ($value$plusargs("dump=%s", dump_name)) begin
      dump = $fopen(dump_name, "w");
      if (dump == 0) begin
        $fatal(1, "tdpd_act_tb: cannot open %s", dump_name);
      end
    end

    for (int unsigned cycle = 0; cycle < ResetCycles; cycle++) begin
      drive(stim_t'(stim[0]), 1'b1);
      @(negedge clk);
    end

    // the gain status follows the floor combinationally, so check after driving
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      drive(stim_t'(stim[cycle]), 1'b0);
      #1;
      check(cycle, expect_t'(expected[cycle]));
      if (dump != 0 && act_out.valid === 1'b1) begin
        $fdisplay(dump, "%h", act_out.data);
      end
      @(negedge clk);
    end

    if (dump != 0) begin
      $fclose(dump);
    end

    $display("tdpd_act_tb: %0d cycles, %0d groups and %0d window accesses checked", cycles,
             checked_groups, checked_accesses);
    if (errors == 0 && checked_groups > 0) begin
      $display("tdpd_act_tb: 1 passed, 0 failed");
    end else begin
      $error("tdpd_act_tb: 0 passed, 1 failed (%0d errors)", errors);
    end
    $finish;
  end

  tdpd_unit_watchdog u_watchdog (.clk(clk));

endmodule
