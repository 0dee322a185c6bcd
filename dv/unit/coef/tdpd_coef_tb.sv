// =============================================================================
// tdpd_coef_tb.sv : coefficient bank unit testbench
// =============================================================================

module tdpd_coef_tb;
  import tdpd_pkg::*;
  import tdpd_coef_tb_pkg::*;

  localparam int unsigned Actions = 4000;

  // ---------------------------------------------------------------------------
  // Clock, reset and unit
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  tdpd_cfg_if cfg ();
  tdpd_ctl_if ctl ();
  tdpd_coef_if coef ();
  tdpd_bankctl_if bankctl ();
  tdpd_bankwr_if bankwr ();
  tdpd_win_if win ();

  tdpd_coef dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg.unit),
      .ctl    (ctl.mon),
      .coef   (coef.bank),
      .bankctl(bankctl.bank),
      .bankwr (bankwr.bank),
      .win    (win.dev)
  );

  tdpd_coef_model model (
      .cfg    (cfg),
      .ctl    (ctl),
      .bankctl(bankctl),
      .bankwr (bankwr)
  );

  // the model takes every edge out of reset
  always @(posedge clk) begin
    if (rst_n) begin
      model.model_step();
    end
  end

  int          errors = 0;
  int          cycles = 0;

  // ---------------------------------------------------------------------------
  // Window transaction in flight
  // ---------------------------------------------------------------------------
  logic        t_write;
  logic [15:0] t_addr;
  logic [31:0] t_wdata;
  logic        t_open = 1'b0;
  logic [31:0] t_rdata;
  logic        t_err;
  int          t_cycles;

  // ---------------------------------------------------------------------------
  // Checks, once a cycle at the falling edge
  // ---------------------------------------------------------------------------
  task automatic check(string where);
    logic [31:0] rdata;
    logic        err;
    if (win.ack) begin
      if (!t_open) begin
        $error("%s: window ack without a request", where);
        errors++;
      end
      model.window_complete(t_write, t_addr, t_wdata, rdata, err);
      if (win.err !== err || win.rdata !== rdata) begin
        $error("%s: window %s 0x%04h: got err %0b data 0x%08h, expected err %0b data 0x%08h",
               where, t_write ? "write" : "read", t_addr, win.err, win.rdata, err, rdata);
        errors++;
      end
      t_rdata = win.rdata;
      t_err   = win.err;
      t_open  = 1'b0;
    end
    if (coef.tag !== model.m_active || coef.learned !== model.m_learned[model.m_active]) begin
      $error("%s: tag %0b learned %0b, expected %0b %0b", where, coef.tag, coef.learned,
             model.m_active, model.m_learned[model.m_active]);
      errors++;
    end
    for (int s = 0; s < Slots; s++) begin
      if (coef.coef[s] !== model.m_bank[model.m_active][s]) begin
        $error("%s: active slot %0d is (%0d, %0d), expected (%0d, %0d)", where, s, coef.coef[s].re,
               coef.coef[s].im, model.m_bank[model.m_active][s].re,
               model.m_bank[model.m_active][s].im);
        errors++;
        break;
      end
    end
    if (bankctl.busy !== (model.m_held != OP_NONE) || bankctl.active !== model.m_active ||
        bankctl.last_good !== model.m_last_good || bankctl.last_good_nmse !== model.m_nmse ||
        bankctl.verified !== (model.m_active == model.m_last_good) ||
        bankctl.learned_active !== model.m_learned[model.m_active]) begin
      $error("%s: bank state busy %0b active %0b last good %0b nmse %04h verified %0b learned %0b",
             where, bankctl.busy, bankctl.active, bankctl.last_good, bankctl.last_good_nmse,
             bankctl.verified, bankctl.learned_active);
      errors++;
    end
    if (bankwr.refused !== model.exp_refused) begin
      $error("%s: refused %0b, expected %0b", where, bankwr.refused, model.exp_refused);
      errors++;
    end
    if (win.events !== model.exp_events) begin
      $error("%s: events %08b, expected %08b", where, win.events, model.exp_events);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  task automatic clear_pulses();
    bankctl.copy         = 1'b0;
    bankctl.swap         = 1'b0;
    bankctl.commit       = 1'b0;
    bankctl.rollback     = 1'b0;
    bankctl.confirm      = 1'b0;
    bankctl.baseline     = 1'b0;
    bankwr.valid         = 1'b0;
    bankwr.close         = 1'b0;
    bankwr.abort         = 1'b0;
    cfg.apply            = 1'b0;
    cfg.structure_change = 1'b0;
    win.req              = 1'b0;
  endtask

  task automatic tick(string where = "tick");
    @(negedge clk);
    cycles++;
    check(where);
    clear_pulses();
  endtask

  task automatic idle(int n);
    repeat (n) tick("idle");
  endtask

  task automatic command(op_e op, logic [15:0] nmse = 16'h0000);
    case (op)
      OP_ROLLBACK: bankctl.rollback = 1'b1;
      OP_COMMIT:   bankctl.commit = 1'b1;
      OP_SWAP:     bankctl.swap = 1'b1;
      OP_COPY:     bankctl.copy = 1'b1;
      OP_CONFIRM:  bankctl.confirm = 1'b1;
      OP_BASELINE: bankctl.baseline = 1'b1;
      default: begin
      end
    endcase
    bankctl.nmse = nmse;
  endtask

  task automatic win_access(logic write, logic [15:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output logic err);
    win.req   = 1'b1;
    win.write = write;
    win.addr  = addr;
    win.wdata = wdata;
    win.wstrb = 4'hF;
    t_write   = write;
    t_addr    = addr;
    t_wdata   = wdata;
    t_open    = 1'b1;
    t_cycles  = 0;
    tick("window request");
    while (t_open) begin
      tick("window wait");
      t_cycles++;
      if (t_cycles > 8) begin
        $error("window access 0x%04h got no ack", addr);
        errors++;
        t_open = 1'b0;
      end
    end
    rdata = t_rdata;
    err   = t_err;
  endtask

  function automatic logic [15:0] slot_addr(int bank, int slot, int part);
    return 16'((bank << 12) | (slot << 3) | (part << 2));
  endfunction

  task automatic win_read(logic [15:0] addr, output logic [31:0] rdata);
    logic err;
    win_access(1'b0, addr, 32'h0, rdata, err);
  endtask

  task automatic win_write(logic [15:0] addr, logic [31:0] wdata, output logic err);
    logic [31:0] rdata;
    win_access(1'b1, addr, wdata, rdata, err);
  endtask

  task automatic expect_value(string what, logic [31:0] got, logic [31:0] want);
    if (got !== want) begin
      $error("%s: got 0x%08h, expected 0x%08h", what, got, want);
      errors++;
    end
  endtask

  // write-back of n beats with optional command injected at beat inject
  task automatic writeback(int beats, logic abort_end, op_e inject, int inject_at,
                           logic bad_slots = 1'b1);
    bankwr.open = 1'b1;
    for (int i = 0; i < beats; i++) begin
      if ($urandom_range(0, 7) == 0) begin
        tick("writeback gap");
        bankwr.open = 1'b1;
      end
      bankwr.valid = 1'b1;
      bankwr.slot = SlotWidth'((bad_slots && $urandom_range(0, 19) == 0) ?
                               $urandom_range(Slots, 255) : $urandom_range(0, Slots - 1));
      bankwr.value.re = 18'($urandom);
      bankwr.value.im = 18'($urandom);
      if (i == inject_at) command(inject, 16'($urandom));
      if (i == beats - 1) begin
        if (abort_end) bankwr.abort = 1'b1;
        else bankwr.close = 1'b1;
      end
      tick("writeback beat");
    end
    if (beats == 0) begin
      if (abort_end) bankwr.abort = 1'b1;
      else bankwr.close = 1'b1;
      tick("writeback empty");
    end
    bankwr.open = 1'b0;
  endtask

  task automatic check_banks(string where, int samples);
    logic [31:0] rdata;
    int          errors_at_start;
    errors_at_start = errors;
    for (int i = 0; i < samples; i++) begin
      int b;
      int s;
      b = (samples >= 2 * Slots) ? i / Slots : $urandom_range(0, 1);
      s = (samples >= 2 * Slots) ? i % Slots : $urandom_range(0, Slots - 1);
      win_read(slot_addr(b, s, 0), rdata);
      win_read(slot_addr(b, s, 1), rdata);
    end
    if (errors != errors_at_start) begin
      $error("%s: %0d errors while reading the banks back", where, errors - errors_at_start);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed sequences
  // ---------------------------------------------------------------------------
  task automatic directed();
    logic [31:0] rdata;
    logic        err;

    // reset state from the specification
    win_read(AddrStatus, rdata);
    expect_value("status after reset", rdata, 32'h7FFF_0004);
    win_read(slot_addr(0, 0, 0), rdata);
    expect_value("bank 0 slot 0 re", rdata, 32'h0000_8000);
    win_read(slot_addr(1, 0, 0), rdata);
    expect_value("bank 1 slot 0 re", rdata, 32'h0000_8000);
    win_read(slot_addr(1, 159, 1), rdata);
    expect_value("bank 1 slot 159 im", rdata, 32'h0000_0000);
    win_read(slot_addr(0, 160, 0), rdata);

    // words past slot 159 complete with an error and change nothing
    for (int b = 0; b < 2; b++) begin
      for (int part = 0; part < 2; part++) begin
        win_access(1'b0, slot_addr(b, 255, part), 32'h0, rdata, err);
        expect_value("error on a read past the bank", 32'(err), 32'h1);
        expect_value("data of a read past the bank", rdata, 32'h0);
        win_write(slot_addr(b, 160 + 95 * part, part), 32'h0000_1234, err);
        expect_value("error on a write past the bank", 32'(err), 32'h1);
      end
    end
    win_read(AddrFlags, rdata);
    expect_value("no flag for words past the bank", rdata, 32'h0);

    // firmware load of the shadow, then swap
    win_write(slot_addr(0, 3, 0), 32'h0001_0000, err);
    expect_value("write to active refused", 32'(err), 32'h1);
    win_read(AddrFlags, rdata);
    expect_value("active flag", rdata, 32'h1);
    win_write(AddrFlags, 32'h1, err);
    win_write(slot_addr(1, 3, 0), 32'hFFFE_0000, err);
    expect_value("write to shadow", 32'(err), 32'h0);
    win_read(slot_addr(1, 3, 0), rdata);
    expect_value("sign extension", rdata, 32'hFFFE_0000);
    command(OP_SWAP);
    tick("swap");
    idle(2);
    win_read(AddrStatus, rdata);
    expect_value("status after swap", rdata, 32'h7FFF_0007);

    // learned commit protects the old set until confirm
    writeback(4, 1'b0, OP_NONE, -1, 1'b0);
    idle(1);
    command(OP_COMMIT);
    tick("commit");
    idle(1);
    win_read(AddrStatus, rdata);
    expect_value("status after commit", rdata, 32'h7FFF_000A);
    win_write(slot_addr(1, 5, 1), 32'h0000_0123, err);
    expect_value("write to last good refused", 32'(err), 32'h1);
    command(OP_COPY);
    tick("copy into last good");
    idle(1);
    command(OP_CONFIRM, 16'hF000);
    tick("confirm");
    idle(1);
    win_read(AddrStatus, rdata);
    expect_value("status after confirm", rdata, 32'hF000_002C);

    // rollback to the last good bank, and a no-op rollback
    command(OP_COMMIT);
    tick("commit");
    command(OP_ROLLBACK);
    tick("rollback");
    command(OP_ROLLBACK);
    tick("rollback no-op");
    idle(1);
    win_read(AddrStatus, rdata);
    expect_value("status after rollback", rdata, 32'hF000_002C);

    // a swap during a write-back waits for the close
    command(OP_COPY);
    tick("copy");
    writeback(6, 1'b0, OP_SWAP, 1, 1'b0);
    idle(2);

    // a running adaptation refuses APB writes
    ctl.running = 1'b1;
    win_write(slot_addr(~model.m_active, 7, 0), 32'h5, err);
    expect_value("write while running", 32'(err), 32'h1);
    ctl.running = 1'b0;

    // structure change loads the identity and makes it last good
    cfg.apply = 1'b1;
    cfg.structure_change = 1'b1;
    tick("structure change");
    idle(1);
    win_read(AddrStatus, rdata);
    expect_value("status after structure change", {rdata[31:16], 10'h0, rdata[5:0]}, {
                 16'h7FFF, 10'h0, 4'b0001, model.m_active, model.m_active});
    structure_operations();
    check_banks("directed", 2 * Slots);
  endtask

  // Operations that meet the identity load are held over it and taken one
  // edge later on the roles that it leaves.
  task automatic structure_operations();
    logic [31:0] rdata;
    logic        old_tag;

    // a swap in the cycle of the load puts the old set back on air
    old_tag = coef.tag;
    cfg.apply = 1'b1;
    cfg.structure_change = 1'b1;
    command(OP_SWAP);
    tick("structure change with a swap");
    expect_value("identity on air at the load", {31'h0, coef.tag}, {31'h0, ~old_tag});
    expect_value("swap held over the load", {31'h0, bankctl.busy}, 32'h1);
    tick("held swap");
    expect_value("old set on air one edge later", {31'h0, coef.tag}, {31'h0, old_tag});
    expect_value("swap released", {31'h0, bankctl.busy}, 32'h0);
    win_read(AddrStatus, rdata);
    expect_value("status after the held swap", {rdata[31:16], 10'h0, rdata[5:0]}, {
                 16'h7FFF, 10'h0, 4'b0001, old_tag, old_tag});

    // a confirm in that cycle confirms the identity set with its own NMSE
    old_tag = coef.tag;
    cfg.apply = 1'b1;
    cfg.structure_change = 1'b1;
    command(OP_CONFIRM, 16'hE123);
    tick("structure change with a confirm");
    bankctl.nmse = 16'h0BAD;
    tick("held confirm");
    win_read(AddrStatus, rdata);
    expect_value("status after the held confirm", {rdata[31:16], 10'h0, rdata[5:0]}, {
                 16'hE123, 10'h0, 4'b1001, ~old_tag, ~old_tag});

    // a commit in that cycle puts the old set on air unverified
    old_tag = coef.tag;
    cfg.apply = 1'b1;
    cfg.structure_change = 1'b1;
    command(OP_COMMIT);
    tick("structure change with a commit");
    tick("held commit");
    win_read(AddrStatus, rdata);
    expect_value("status after the held commit", {rdata[31:16], 10'h0, rdata[5:0]}, {
                 16'h7FFF, 10'h0, 4'b0000, ~old_tag, old_tag});
    command(OP_ROLLBACK);
    tick("rollback after the held commit");
    idle(1);
  endtask

  // ---------------------------------------------------------------------------
  // Random sequences
  // ---------------------------------------------------------------------------
  task automatic random_window();
    logic [31:0] rdata;
    logic        err;
    int          kind;
    kind = $urandom_range(0, 9);
    if ($urandom_range(0, 5) == 0) ctl.running = 1'b1;
    if ($urandom_range(0, 7) == 0) bankwr.open = 1'b1;
    case (kind)
      0, 1, 2:
      win_read(slot_addr($urandom_range(0, 1), $urandom_range(0, Slots - 1), $urandom_range(0, 1)),
               rdata);
      3, 4, 5:
      win_write(slot_addr($urandom_range(0, 1), $urandom_range(0, Slots - 1), $urandom_range(0, 1)),
                $urandom, err);
      6: win_write(AddrControl, 32'($urandom_range(0, 3)), err);
      7: win_read(AddrStatus, rdata);
      8: begin
        if ($urandom_range(0, 1) == 0) win_read(AddrFlags, rdata);
        else win_write(AddrFlags, $urandom, err);
      end
      default: begin
        if ($urandom_range(0, 1) == 0) win_read(16'($urandom) | 16'h0800, rdata);
        else win_write(16'($urandom) & 16'hFFFC, $urandom, err);
      end
    endcase
    ctl.running = 1'b0;
    bankwr.open = 1'b0;
  endtask

  task automatic random_command();
    op_e op;
    op = op_e'($urandom_range(1, 6));
    command(op, 16'($urandom));
    if ($urandom_range(0, 9) == 0) command(op_e'($urandom_range(1, 6)), 16'($urandom));
    tick("random command");
  endtask

  task automatic random_actions(int n);
    for (int i = 0; i < n; i++) begin
      case ($urandom_range(
          0, 9
      ))
        0, 1, 2: random_command();
        3, 4:
        writeback($urandom_range(0, 12), $urandom_range(0, 4) == 0, op_e'($urandom_range(0, 6)),
                  $urandom_range(0, 12));
        5, 6: random_window();
        7: begin
          // structure change only at the safe point
          if (model.m_active == model.m_last_good) begin
            cfg.apply = 1'b1;
            cfg.structure_change = $urandom_range(0, 1);
            if ($urandom_range(0, 2) == 0) command(op_e'($urandom_range(1, 6)), 16'($urandom));
            tick("apply");
          end
        end
        8: begin
          bankwr.valid = 1'b1;
          bankwr.slot  = SlotWidth'($urandom_range(0, Slots - 1));
          bankwr.value = coef_t'($urandom);
          tick("stray beat");
        end
        default: idle($urandom_range(1, 3));
      endcase
      if (i % 500 == 499) check_banks("random", 16);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    ctl.cmd_start      = 1'b0;
    ctl.cmd_stop       = 1'b0;
    ctl.cmd_cold_start = 1'b0;
    ctl.cmd_swap       = 1'b0;
    ctl.cmd_clear_trip = 1'b0;
    ctl.apply_pending  = 1'b0;
    ctl.safe           = 1'b1;
    ctl.running        = 1'b0;
    cfg.cfg            = '0;
    cfg.drain_req      = 1'b0;
    cfg.drained        = 1'b0;
    bankwr.open        = 1'b0;
    bankwr.slot        = '0;
    bankwr.value       = '0;
    bankctl.nmse       = '0;
    win.write          = 1'b0;
    win.addr           = '0;
    win.wdata          = '0;
    win.wstrb          = '0;
    clear_pulses();
    model.model_reset();

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    tick("reset");

    directed();
    random_actions(Actions);
    check_banks("final", 2 * Slots);

    $display("coverage: swap %0d commit %0d rollback %0d copy %0d confirm %0d baseline %0d",
             model.count_op[int'(OP_SWAP)], model.count_op[int'(OP_COMMIT)],
             model.count_op[int'(OP_ROLLBACK)], model.count_op[int'(OP_COPY)],
             model.count_op[int'(OP_CONFIRM)], model.count_op[int'(OP_BASELINE)]);
    $display("coverage: held %0d dropped %0d beats %0d refused beats %0d window refusals %0d",
             model.count_held, model.count_dropped, model.count_wb_beats, model.count_wb_refused,
             model.count_win_refused);
    $display("coverage: structure changes %0d held over one %0d learned closes %0d cycles %0d",
             model.count_structure, model.count_structure_held, model.count_learned_close, cycles);
    if (model.count_op[int'(OP_SWAP)] < 10 || model.count_op[int'(OP_COMMIT)] < 10 ||
        model.count_op[int'(OP_ROLLBACK)] < 10 || model.count_op[int'(OP_COPY)] < 10 ||
        model.count_op[int'(OP_CONFIRM)] < 10 || model.count_op[int'(OP_BASELINE)] < 10 ||
        model.count_held < 10 || model.count_dropped < 5 || model.count_wb_refused < 10 ||
        model.count_win_refused < 10 || model.count_structure < 5 || model.count_structure_held < 5 ||
        model.count_learned_close < 5) begin
      $error("a scenario was not reached often enough");
      errors++;
    end
    if (errors == 0) begin
      $display("tdpd_coef_tb: 1 passed, 0 failed");
    end else begin
      $error("tdpd_coef_tb: 0 passed, 1 failed (%0d errors)", errors);
    end
    $finish;
  end

  tdpd_unit_watchdog u_watchdog (.clk(clk));

endmodule
