// =============================================================================
// tdpd_tb.sv : top-level testbench driven by a case folder
// =============================================================================

module tdpd_tb;
  import tdpd_pkg::*;
  import tdpd_tb_pkg::*;
  import tdpd_tb_apb_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------
  // 368.64 MHz. The literals keep the period whatever default time unit the
  // simulator gives the file, as far as its precision allows.
  localparam realtime HighTime = 1357ps;
  localparam realtime LowTime = 1356ps;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always begin
    #(LowTime) clk = 1'b1;
    #(HighTime) clk = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Block under test
  // ---------------------------------------------------------------------------
  logic                    s_axis_tx_tvalid = 1'b0;
  logic                    s_axis_tx_tready;
  logic [   BeatWidth-1:0] s_axis_tx_tdata = '0;
  logic                    m_axis_tx_tvalid;
  logic [   BeatWidth-1:0] m_axis_tx_tdata;
  logic                    m_axis_env_tvalid;
  logic [EnvBeatWidth-1:0] m_axis_env_tdata;
  logic                    s_axis_obs_tvalid;
  logic                    s_axis_obs_tready;
  logic [   BeatWidth-1:0] s_axis_obs_tdata;
  logic                    irq;

  // observation input: path when enabled, else the file driver
  logic                    file_obs_tvalid = 1'b0;
  logic [   BeatWidth-1:0] file_obs_tdata = '0;
  logic                    path_tvalid;
  logic [   BeatWidth-1:0] path_tdata;
  logic                    path_active;

  tdpd_obs_path #(
      .Seed(1)
  ) u_obs_path (
      .clk       (clk),
      .rst_n     (rst_n),
      .tx_tvalid (m_axis_tx_tvalid),
      .tx_tdata  (m_axis_tx_tdata),
      .env_tvalid(m_axis_env_tvalid),
      .env_tdata (m_axis_env_tdata),
      .obs_tvalid(path_tvalid),
      .obs_tdata (path_tdata),
      .active    (path_active)
  );

  assign s_axis_obs_tvalid = path_active ? path_tvalid : file_obs_tvalid;
  assign s_axis_obs_tdata  = path_active ? path_tdata : file_obs_tdata;

  tdpd_tb_apb_if apb (
      .clk  (clk),
      .rst_n(rst_n)
  );

  tdpd_top u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tx_tvalid (s_axis_tx_tvalid),
      .s_axis_tx_tready (s_axis_tx_tready),
      .s_axis_tx_tdata  (s_axis_tx_tdata),
      .m_axis_tx_tvalid (m_axis_tx_tvalid),
      .m_axis_tx_tdata  (m_axis_tx_tdata),
      .m_axis_env_tvalid(m_axis_env_tvalid),
      .m_axis_env_tdata (m_axis_env_tdata),
      .s_axis_obs_tvalid(s_axis_obs_tvalid),
      .s_axis_obs_tready(s_axis_obs_tready),
      .s_axis_obs_tdata (s_axis_obs_tdata),
      .psel             (apb.psel),
      .penable          (apb.penable),
      .pwrite           (apb.pwrite),
      .paddr            (apb.paddr),
      .pwdata           (apb.pwdata),
      .pstrb            (apb.pstrb),
      .pprot            (apb.pprot),
      .prdata           (apb.prdata),
      .pready           (apb.pready),
      .pslverr          (apb.pslverr),
      .irq              (irq)
  );

  // ---------------------------------------------------------------------------
  // Checkers
  // ---------------------------------------------------------------------------
  tdpd_tb_port_chk u_port_chk (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tx_tvalid (s_axis_tx_tvalid),
      .s_axis_tx_tready (s_axis_tx_tready),
      .m_axis_tx_tvalid (m_axis_tx_tvalid),
      .m_axis_tx_tdata  (m_axis_tx_tdata),
      .s_axis_obs_tready(s_axis_obs_tready),
      .pready           (apb.pready),
      .irq              (irq)
  );

  tdpd_tb_env_chk u_env_chk (
      .clk              (clk),
      .rst_n            (rst_n),
      .m_axis_env_tvalid(m_axis_env_tvalid),
      .m_axis_env_tdata (m_axis_env_tdata)
  );

  tdpd_tb_apb_chk u_apb_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (apb.psel),
      .penable(apb.penable),
      .pwrite (apb.pwrite),
      .paddr  (apb.paddr),
      .pwdata (apb.pwdata),
      .pstrb  (apb.pstrb),
      .prdata (apb.prdata),
      .pready (apb.pready),
      .pslverr(apb.pslverr)
  );

  tdpd_tb_cover u_cover (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tx_tvalid (s_axis_tx_tvalid),
      .m_axis_env_tvalid(m_axis_env_tvalid),
      .m_axis_env_tdata (m_axis_env_tdata),
      .psel             (apb.psel),
      .penable          (apb.penable),
      .pwrite           (apb.pwrite),
      .paddr            (apb.paddr),
      .pwdata           (apb.pwdata),
      .pstrb            (apb.pstrb),
      .prdata           (apb.prdata),
      .pready           (apb.pready),
      .pslverr          (apb.pslverr),
      .irq              (irq)
  );

  // ---------------------------------------------------------------------------
  // Case state
  // ---------------------------------------------------------------------------
  tdpd_tb_stream     tx_stream = new("transmit");
  tdpd_tb_stream     obs_stream = new("observation");
  tdpd_tb_scoreboard board = new();
  tdpd_tb_env_board  env_board = new();
  tdpd_tb_apb_master master;

  string             case_dir;
  string             case_name = "unnamed";
  string             command_text = "(reset)";
  int                command_line = 0;
  int                cycle = 0;
  int                max_cycles = DefaultCycles;
  int                stop_cycle = 32'h7FFF_FFFF;
  bit                finished = 1'b0;
  int                read_log = 0;
  int                last_reset_edge = 0;
  int                record_fd = 0;
  int                obs_record_fd = 0;
  int                obs_record_until = 0;
  int                env_record_fd = 0;
  int                try_fd = 0;
  int                env_record_first                [$];
  int                env_record_last                 [$];

  // ---------------------------------------------------------------------------
  // Per-cycle drivers, scoreboard and watchdog
  // ---------------------------------------------------------------------------
  // Every process wakes on the rising edge and writes shared signals with
  // nonblocking assignments, so all of them see the values sampled on that
  // edge whatever order the simulator runs them in.
  always @(posedge clk) begin
    beat_t tx_beat;
    beat_t obs_beat;

    tx_beat  = tx_stream.drive(cycle);
    obs_beat = obs_stream.drive(cycle);
    s_axis_tx_tvalid <= tx_beat[BeatBits];
    s_axis_tx_tdata  <= tx_beat[BeatBits-1:0];
    file_obs_tvalid  <= obs_beat[BeatBits];
    file_obs_tdata   <= obs_beat[BeatBits-1:0];

    if (tx_stream.started && cycle < stop_cycle) begin
      board.sample(cycle - tx_stream.edge_of(0) - int'(OutLatency), m_axis_tx_tvalid,
                   m_axis_tx_tdata);
      env_board.sample(cycle - tx_stream.edge_of(0) - int'(OutLatency), m_axis_env_tvalid,
                       m_axis_env_tdata);
    end

    // observation beats as the block samples them at this edge
    if (obs_record_fd != 0 && cycle < obs_record_until)
      $fwrite(obs_record_fd, "%0d %b %032h\n", cycle, s_axis_obs_tvalid, s_axis_obs_tdata);

    // supply beats of the recorded windows, numbered as the output lines
    // that leave with them
    if (env_record_fd != 0 && tx_stream.started) begin
      int line;
      line = cycle - tx_stream.edge_of(0) - int'(OutLatency);
      foreach (env_record_first[w]) begin
        if (line >= env_record_first[w] && line <= env_record_last[w]) begin
          $fwrite(env_record_fd, "%0d %b %016h\n", line, m_axis_env_tvalid, m_axis_env_tdata);
          break;
        end
      end
    end

    if (!rst_n) last_reset_edge <= cycle;

    if (cycle >= max_cycles && !finished) begin
      fail_loud($sformatf(
                "watchdog: %0d cycles, command file line %0d '%s' not finished",
                cycle,
                command_line,
                command_text
                ));
      finish_case();
    end
    cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------------------
  // Summary
  // ---------------------------------------------------------------------------
  function automatic void finish_case();
    if (finished) return;
    finished = 1'b1;
    board.close();
    env_board.close();
    if (read_log != 0) $fclose(read_log);
    if (try_fd != 0) $fclose(try_fd);
    if (obs_record_fd != 0) $fclose(obs_record_fd);
    if (env_record_fd != 0) $fclose(env_record_fd);
    $display(
        "case %s: %0d cycles, %0d output lines compared, %0d APB transfers, %0d beats in, %0d out",
        case_name, cycle, board.compared, u_apb_chk.transfers, u_port_chk.beats_in,
        u_port_chk.beats_out);
    $display(
        "supply of %s: %0d lines compared, %0d beats of reset codes, %0d in reset, %0d in fill",
        case_name, env_board.compared, u_env_chk.beats_constant, u_env_chk.beats_reset,
        u_env_chk.beats_fill);
    if (errors == 0) begin
      $display("CASE %s PASS", case_name);
      $finish;
    end else begin
      $display("CASE %s FAIL %0d", case_name, errors);
      $fatal(1, "case %s failed", case_name);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Argument parsing
  // ---------------------------------------------------------------------------
  function automatic void split(input string text, ref string words[$]);
    int start;
    words.delete();
    start = -1;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || is_space(text[i])) begin
        if (start >= 0) words.push_back(text.substr(start, i - 1));
        start = -1;
      end else if (start < 0) begin
        start = i;
      end
    end
  endfunction

  function automatic bit parse_hex(input string word, output logic [31:0] value);
    value = '0;
    if (word.len() == 0 || word.len() > 8) return 1'b0;
    for (int i = 0; i < word.len(); i++) if (!is_hex(word[i])) return 1'b0;
    value = word.atohex();
    return 1'b1;
  endfunction

  function automatic bit parse_dec(input string word, output int value);
    value = 0;
    if (word.len() == 0 || word.len() > 9) return 1'b0;
    for (int i = 0; i < word.len(); i++) if (word[i] < "0" || word[i] > "9") return 1'b0;
    value = word.atoi();
    return 1'b1;
  endfunction

  function automatic bit parse_real(input string word, output real value);
    value = 0.0;
    if (word.len() == 0) return 1'b0;
    for (int i = 0; i < word.len(); i++) begin
      byte c = word[i];
      if (!((c >= "0" && c <= "9") || c == "." || c == "-" || c == "+" || c == "e" || c == "E"))
        return 1'b0;
    end
    value = word.atoreal();
    return 1'b1;
  endfunction

  // Parses the arguments of the current command against a pattern of 'h'
  // (hexadecimal), 'd' (decimal) and 's' (string) letters.
  function automatic bit parse_args(input string words[$], input string pattern,
                                    output logic [31:0] hex[4], output int dec[4],
                                    output string text);
    int nh;
    int nd;
    bit good;
    nh   = 0;
    nd   = 0;
    text = "";
    for (int i = 0; i < 4; i++) begin
      hex[i] = '0;
      dec[i] = 0;
    end
    if (words.size() != pattern.len() + 1) return 1'b0;
    for (int i = 0; i < pattern.len(); i++) begin
      case (pattern[i])
        "h": begin
          good = parse_hex(words[i+1], hex[nh]);
          nh++;
        end
        "d": begin
          good = parse_dec(words[i+1], dec[nd]);
          nd++;
        end
        default: begin
          text = words[i+1];
          good = 1'b1;
        end
      endcase
      if (!good) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // APB commands
  // ---------------------------------------------------------------------------
  function automatic string where_text();
    return $sformatf("cmd.txt:%0d '%s'", command_line, command_text);
  endfunction

  task automatic apb_transfer(input bit write, input logic [31:0] addr, input logic [31:0] data,
                              input logic [3:0] strb);
    master.transfer(write, addr[ApbAddrWidth-1:0], data, strb);
    if (master.timed_out) begin
      fail_loud($sformatf("%s: APB transfer hung", where_text()));
      finish_case();
    end
    if (master.aborted) $display("NOTE [%0t] %s: transfer cut by reset", $time, where_text());
  endtask

  task automatic do_write(input logic [31:0] addr, input logic [31:0] data, input logic [3:0] strb,
                          input bit want_err);
    apb_transfer(1'b1, addr, data, strb);
    if (master.aborted) return;
    if (master.slverr !== want_err)
      fail($sformatf("%s: pslverr is %b, expected %b", where_text(), master.slverr, want_err));
  endtask

  task automatic do_read(input logic [31:0] addr, input logic [31:0] data, input logic [31:0] mask,
                         input bit want_err);
    apb_transfer(1'b0, addr, 32'h0, 4'h0);
    if (master.aborted) return;
    if (master.slverr !== want_err)
      fail($sformatf("%s: pslverr is %b, expected %b", where_text(), master.slverr, want_err));
    else if (want_err && master.rdata !== 32'h0)
      fail($sformatf("%s: prdata is %08h on an error, expected zero", where_text(), master.rdata));
    else if (!want_err && (master.rdata & mask) !== (data & mask))
      fail($sformatf(
           "%s: prdata is %08h, expected %08h under mask %08h",
           where_text(),
           master.rdata,
           data,
           mask
           ));
  endtask

  // The edge of reset release and the edge that samples transmit line 0 go
  // with every logged transfer, so that a post-check can place it against both.
  task automatic do_log(input bit write, input logic [31:0] addr, input logic [31:0] data);
    int setup_edge = cycle + 1;
    apb_transfer(write, addr, data, 4'hF);
    if (master.aborted) return;
    if (master.slverr !== 1'b0) begin
      fail($sformatf("%s: pslverr is %b", where_text(), master.slverr));
      return;
    end
    if (read_log == 0) begin
      read_log = $fopen(join_path(case_dir, "reads.txt"), "w");
      if (read_log == 0) begin
        fail_loud($sformatf("%s: cannot open reads.txt", where_text()));
        finish_case();
      end
    end
    $fdisplay(read_log, "%s %0d %0d %05h %08h %0d %0d", write ? "w" : "r", setup_edge, cycle,
              addr[ApbAddrWidth-1:0], write ? data : master.rdata, last_reset_edge + 1,
              tx_stream.started ? tx_stream.edge_of(0) : -1);
  endtask

  // Write whose outcome the post-check decides, written to tries.txt with the
  // edges of its transfer counted as for log
  task automatic do_try(input logic [31:0] addr, input logic [31:0] data);
    int setup_edge = cycle + 1;
    apb_transfer(1'b1, addr, data, 4'hF);
    if (master.aborted) return;
    if (master.slverr !== 1'b0 && master.slverr !== 1'b1) begin
      fail($sformatf("%s: pslverr is %b", where_text(), master.slverr));
      return;
    end
    if (try_fd == 0) try_fd = $fopen(join_path(case_dir, "tries.txt"), "w");
    if (try_fd == 0) begin
      fail_loud($sformatf("%s: cannot open tries.txt", where_text()));
      finish_case();
    end
    $fdisplay(try_fd, "%0d %0d %05h %08h %b %0d", setup_edge, cycle, addr[ApbAddrWidth-1:0], data,
              master.slverr, last_reset_edge + 1);
  endtask

  // Read data whose expected value the post-check decides, written to record.txt
  task automatic do_record(input logic [31:0] addr);
    apb_transfer(1'b0, addr, 32'h0, 4'h0);
    if (master.aborted) return;
    if (master.slverr !== 1'b0) begin
      fail($sformatf("%s: pslverr is %b", where_text(), master.slverr));
      return;
    end
    if (record_fd == 0) record_fd = $fopen(join_path(case_dir, "record.txt"), "w");
    if (record_fd == 0) begin
      fail_loud($sformatf("%s: cannot open record.txt", where_text()));
      return;
    end
    $fdisplay(record_fd, "%05h %08h", addr[ApbAddrWidth-1:0], master.rdata);
    $fflush(record_fd);
  endtask

  task automatic do_poll(input logic [31:0] addr, input logic [31:0] data, input logic [31:0] mask,
                         input int limit);
    int start = cycle;
    forever begin
      apb_transfer(1'b0, addr, 32'h0, 4'h0);
      if (master.aborted) return;
      if (master.slverr !== 1'b0) begin
        fail($sformatf("%s: pslverr is %b while polling", where_text(), master.slverr));
        return;
      end
      if ((master.rdata & mask) === (data & mask)) return;
      if (cycle - start >= limit) begin
        fail($sformatf(
             "%s: last read %08h after %0d cycles", where_text(), master.rdata, cycle - start));
        return;
      end
    end
  endtask

  // Observation beats of the next edges, appended to obs_record.txt
  task automatic do_obs_record(input int edges);
    if (obs_record_fd == 0) obs_record_fd = $fopen(join_path(case_dir, "obs_record.txt"), "w");
    if (obs_record_fd == 0) begin
      fail_loud($sformatf("%s: cannot open obs_record.txt", where_text()));
      finish_case();
    end
    obs_record_until = cycle + edges;
  endtask

  // Supply beats of output lines first to last, appended to env_record.txt
  task automatic do_env_record(input int first, input int last);
    if (env_record_fd == 0) env_record_fd = $fopen(join_path(case_dir, "env_record.txt"), "w");
    if (env_record_fd == 0) begin
      fail_loud($sformatf("%s: cannot open env_record.txt", where_text()));
      finish_case();
    end
    env_record_first.push_back(first);
    env_record_last.push_back(last);
  endtask

  // ---------------------------------------------------------------------------
  // Stream and reset commands
  // ---------------------------------------------------------------------------
  task automatic do_reset(input int length);
    rst_n <= 1'b0;
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic do_at(input int line);
    int target;
    if (!tx_stream.started) begin
      fail_loud($sformatf("%s: no transmit stream", where_text()));
      return;
    end
    target = tx_stream.edge_of(line) - 1;
    if (cycle > target) begin
      fail_loud($sformatf("%s: transmit cycle %0d has passed", where_text(), line));
      return;
    end
    while (cycle < target) @(posedge clk);
  endtask

  task automatic do_end();
    int target = cycle + int'(EndTail);
    if (tx_stream.started && tx_stream.last_edge() + int'(EndTail) > target)
      target = tx_stream.last_edge() + int'(EndTail);
    if (obs_stream.started && obs_stream.last_edge() + int'(EndTail) > target)
      target = obs_stream.last_edge() + int'(EndTail);
    // The last edge is not compared, and the case ends between edges, so the
    // dump length and the checks of the last edge do not depend on the order
    // in which the simulator runs the processes of that edge.
    stop_cycle = target;
    while (cycle < target) @(posedge clk);
    @(negedge clk);
    finish_case();
  endtask

  // ---------------------------------------------------------------------------
  // Command interpreter
  // ---------------------------------------------------------------------------
  task automatic run_command(input string words[$]);
    logic  [31:0] hex             [4];
    int           dec             [4];
    string        name;
    bit           good;
    string        word = words[0];

    good = 1'b1;
    if (word == "tx" || word == "obs" || word == "expect" || word == "dump") begin
      good = parse_args(words, "s", hex, dec, name);
      if (good) begin
        name = join_path(case_dir, name);
        if (word == "tx") begin
          good = tx_stream.start(name, cycle);
          u_obs_path.set_origin(tx_stream.edge_of(0));
        end else if (word == "obs") good = obs_stream.start(name, cycle);
        else if (word == "expect") good = board.load(name);
        else good = board.open_dump(name);
        if (!good) begin
          fail_loud($sformatf("%s: command failed", where_text()));
          finish_case();
        end
        return;
      end
    end else if (word == "env_expect") begin
      good = parse_args(words, "sd", hex, dec, name);
      if (good) begin
        u_env_chk.constant = 1'b0;
        if (!env_board.load(join_path(case_dir, name), dec[0])) finish_case();
      end
    end else if (word == "env_dump") begin
      good = parse_args(words, "s", hex, dec, name);
      if (good && !env_board.open_dump(join_path(case_dir, name))) finish_case();
    end else if (word == "env_nocheck") begin
      good = parse_args(words, "", hex, dec, name);
      if (good) u_env_chk.constant = 1'b0;
    end else if (word == "at") begin
      good = parse_args(words, "d", hex, dec, name);
      if (good) do_at(dec[0]);
    end else if (word == "wait") begin
      good = parse_args(words, "d", hex, dec, name);
      if (good) repeat (dec[0]) @(posedge clk);
    end else if (word == "write") begin
      good = parse_args(words, "hh", hex, dec, name);
      if (good) do_write(hex[0], hex[1], 4'hF, 1'b0);
    end else if (word == "write_strb") begin
      good = parse_args(words, "hhh", hex, dec, name) && hex[2] <= 32'hF;
      if (good) do_write(hex[0], hex[1], hex[2][3:0], 1'b0);
    end else if (word == "write_strb_err") begin
      good = parse_args(words, "hhh", hex, dec, name) && hex[2] <= 32'hF;
      if (good) do_write(hex[0], hex[1], hex[2][3:0], 1'b1);
    end else if (word == "write_err") begin
      good = parse_args(words, "hh", hex, dec, name);
      if (good) do_write(hex[0], hex[1], 4'hF, 1'b1);
    end else if (word == "read") begin
      good = parse_args(words, "hhh", hex, dec, name);
      if (good) do_read(hex[0], hex[1], hex[2], 1'b0);
    end else if (word == "log") begin
      good = parse_args(words, "h", hex, dec, name);
      if (good) do_log(1'b0, hex[0], 32'h0);
    end else if (word == "logw") begin
      good = parse_args(words, "hh", hex, dec, name);
      if (good) do_log(1'b1, hex[0], hex[1]);
    end else if (word == "try") begin
      good = parse_args(words, "hh", hex, dec, name);
      if (good) do_try(hex[0], hex[1]);
    end else if (word == "read_err") begin
      good = parse_args(words, "h", hex, dec, name);
      if (good) do_read(hex[0], 32'h0, 32'h0, 1'b1);
    end else if (word == "record") begin
      good = parse_args(words, "h", hex, dec, name);
      if (good) do_record(hex[0]);
    end else if (word == "obsrecord") begin
      good = parse_args(words, "d", hex, dec, name);
      if (good) do_obs_record(dec[0]);
    end else if (word == "envrecord") begin
      good = parse_args(words, "dd", hex, dec, name) && dec[1] >= dec[0];
      if (good) do_env_record(dec[0], dec[1]);
    end else if (word == "poll") begin
      good = parse_args(words, "hhhd", hex, dec, name);
      if (good) do_poll(hex[0], hex[1], hex[2], dec[0]);
    end else if (word == "waits") begin
      good = parse_args(words, "d", hex, dec, name);
      if (good && int'(master.waits) != dec[0])
        fail($sformatf("%s: last transfer had %0d wait states", where_text(), master.waits));
    end else if (word == "read_noise") begin
      good = parse_args(words, "d", hex, dec, name) && dec[0] <= 1;
      if (good) master.noise = dec[0][0];
    end else if (word == "irq") begin
      good = parse_args(words, "d", hex, dec, name) && dec[0] <= 1;
      if (good && irq !== dec[0][0]) fail($sformatf("%s: irq is %b", where_text(), irq));
    end else if (word == "reset") begin
      good = parse_args(words, "d", hex, dec, name) && dec[0] >= 1;
      if (good) do_reset(dec[0]);
    end else if (word == "reset_after") begin
      good = parse_args(words, "dd", hex, dec, name) && dec[1] >= 1;
      if (good) begin
        fork
          begin
            automatic int delay = dec[0];
            automatic int length = dec[1];
            repeat (delay) @(posedge clk);
            do_reset(length);
          end
        join_none
      end
    end else if (word == "obspath") begin
      real value;
      good = words.size() == 3 && parse_real(words[2], value);
      if (good) u_obs_path.set_param(words[1], value);
    end else if (word == "end") begin
      good = parse_args(words, "", hex, dec, name);
      if (good) do_end();
    end else begin
      fail_loud($sformatf("%s: unknown command", where_text()));
      finish_case();
    end
    if (!good) begin
      fail_loud($sformatf("%s: bad arguments", where_text()));
      finish_case();
    end
  endtask

  initial begin
    int    fd;
    int    number;
    int    seed;
    int    idle;
    int    timeout;
    string line;
    string text;
    string words   [$];
    string lines   [$];
    int    numbers [$];

    if (!$value$plusargs("case=%s", case_dir)) begin
      $display("CASE unnamed FAIL 1");
      $fatal(1, "no +case=DIR given");
    end
    case_name = base_name(case_dir);
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = DefaultCycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("apb_idle=%d", idle)) idle = 0;
    if (!$value$plusargs("apb_timeout=%d", timeout)) timeout = ApbTimeout;

    apb.psel    <= 1'b0;
    apb.penable <= 1'b0;
    apb.pwrite  <= 1'b0;
    apb.paddr   <= '0;
    apb.pwdata  <= '0;
    apb.pstrb   <= '0;
    apb.pprot   <= '0;
    master = new(apb, seed, idle, timeout);

    // command file
    fd = $fopen(join_path(case_dir, "cmd.txt"), "r");
    if (fd == 0) begin
      $display("CASE %s FAIL 1", case_name);
      $fatal(1, "cannot open %s", join_path(case_dir, "cmd.txt"));
    end
    number = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      number++;
      text = clean_line(line);
      if (text.len() == 0) continue;
      lines.push_back(text);
      numbers.push_back(number);
    end
    $fclose(fd);

    // initial reset, after which the first command is in the first cycle with
    // rst_n high
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;

    foreach (lines[i]) begin
      if (finished) break;
      command_line = numbers[i];
      command_text = lines[i];
      split(lines[i], words);
      run_command(words);
    end
    if (!finished) begin
      command_text = "(end of file)";
      fail_loud("command file has no end command");
      finish_case();
    end
  end

endmodule
