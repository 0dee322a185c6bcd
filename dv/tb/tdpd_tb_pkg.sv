// =============================================================================
// tdpd_tb_pkg.sv : testbench constants, file readers and bookkeeping
// =============================================================================

package tdpd_tb_pkg;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned BeatBits = 128;
  localparam int unsigned EnvBits = 64;
  localparam int unsigned OutLatency = 94;
  localparam int unsigned EndTail = 100;
  localparam int unsigned ResetCycles = 16;
  localparam int unsigned DefaultCycles = 2000000;
  localparam int unsigned ApbTimeout = 100000;
  localparam int unsigned ReportLimit = 20;

  // valid in the top bit, data below
  typedef bit [BeatBits:0] beat_t;

  // skip flag, then valid, then data
  typedef bit [BeatBits+1:0] expect_t;
  typedef bit [EnvBits+1:0] env_expect_t;

  // ---------------------------------------------------------------------------
  // Failure bookkeeping
  // ---------------------------------------------------------------------------
  int unsigned errors = 0;
  int unsigned reported = 0;

  // Checks print through $display so that one failure does not stop the run
  // before the summary line.
  function automatic void fail(input string msg);
    errors++;
    if (reported < ReportLimit) begin
      $display("ERROR [%0t] %s", $time, msg);
      reported++;
      if (reported == ReportLimit) $display("ERROR further messages suppressed");
    end
  endfunction

  // A broken case file or a hang prints regardless of the limit.
  function automatic void fail_loud(input string msg);
    errors++;
    $display("ERROR [%0t] %s", $time, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Paths and text
  // ---------------------------------------------------------------------------
  function automatic string join_path(input string dir, input string name);
    if (name.len() > 0 && name[0] == "/") return name;
    if (dir.len() == 0) return name;
    return {dir, "/", name};
  endfunction

  function automatic string base_name(input string path);
    int last;
    string trimmed = path;
    while (trimmed.len() > 1 && trimmed[trimmed.len()-1] == "/")
    trimmed = trimmed.substr(0, trimmed.len() - 2);
    last = -1;
    for (int i = 0; i < trimmed.len(); i++) if (trimmed[i] == "/") last = i;
    return trimmed.substr(last + 1, trimmed.len() - 1);
  endfunction

  function automatic bit is_space(input byte c);
    return c == " " || c == 8'd9 || c == 8'd10 || c == 8'd13;
  endfunction

  // strips a comment and surrounding white space
  function automatic string clean_line(input string line);
    int first;
    int last;
    int stop = line.len();
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == "#") begin
        stop = i;
        break;
      end
    end
    first = 0;
    while (first < stop && is_space(line[first])) first++;
    last = stop - 1;
    while (last >= first && is_space(line[last])) last--;
    if (last < first) return "";
    return line.substr(first, last);
  endfunction

  // ---------------------------------------------------------------------------
  // Stream and expect files
  // ---------------------------------------------------------------------------
  function automatic bit is_hex(input byte c);
    return (c >= "0" && c <= "9") || (c >= "a" && c <= "f") || (c >= "A" && c <= "F");
  endfunction

  // "V DATA" with V of 0 or 1 and exactly 32 hexadecimal digits, trailing
  // white space allowed. Parsed by hand because $sscanf dominates the load
  // time of a long case.
  function automatic bit parse_beat(input string text, output beat_t beat);
    int                 last;
    byte                c;
    bit  [         3:0] nibble;
    bit  [BeatBits-1:0] data;
    beat = '0;
    last = text.len() - 1;
    while (last >= 0 && is_space(text[last])) last--;
    if (last != 1 + BeatBits / 4 || text[1] != " ") return 1'b0;
    if (text[0] != "0" && text[0] != "1") return 1'b0;
    data = '0;
    for (int i = 2; i <= last; i++) begin
      c = text[i];
      if (c >= "0" && c <= "9") nibble = 4'(c - 8'h30);
      else if (c >= "a" && c <= "f") nibble = 4'(c - 8'h57);
      else if (c >= "A" && c <= "F") nibble = 4'(c - 8'h37);
      else return 1'b0;
      data = {data[BeatBits-5:0], nibble};
    end
    beat = {text[0] == "1", data};
    return 1'b1;
  endfunction

  function automatic bit load_beats(input string path, ref beat_t lines[$]);
    int fd;
    int number;
    string line;
    string text;
    beat_t beat;
    lines.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail_loud($sformatf("cannot open stream file %s", path));
      return 1'b0;
    end
    number = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      number++;
      if (parse_beat(line, beat)) begin
        lines.push_back(beat);
        continue;
      end
      text = clean_line(line);
      if (text.len() == 0) continue;
      if (!parse_beat(text, beat)) begin
        fail_loud($sformatf("%s:%0d: bad beat '%s'", path, number, text));
        $fclose(fd);
        return 1'b0;
      end
      lines.push_back(beat);
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  function automatic bit load_expect(input string path, ref expect_t lines[$]);
    int fd;
    int number;
    string line;
    string text;
    beat_t beat;
    lines.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail_loud($sformatf("cannot open expect file %s", path));
      return 1'b0;
    end
    number = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      number++;
      if (parse_beat(line, beat)) begin
        lines.push_back({1'b0, beat});
        continue;
      end
      text = clean_line(line);
      if (text.len() == 0) continue;
      if (text == "X" || text == "x") begin
        lines.push_back({1'b1, {(BeatBits + 1) {1'b0}}});
        continue;
      end
      if (!parse_beat(text, beat)) begin
        fail_loud($sformatf("%s:%0d: bad expect line '%s'", path, number, text));
        $fclose(fd);
        return 1'b0;
      end
      lines.push_back({1'b0, beat});
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Stream driver
  // ---------------------------------------------------------------------------
  // The source is isochronous: line n is driven in the cycle sampled on edge
  // base + 2 + n whatever tready is, so a line offered during reset is lost.
  class tdpd_tb_stream;
    string name;
    beat_t lines[$];
    bit    started;
    int    base;

    function new(input string stream_name);
      name    = stream_name;
      started = 1'b0;
      base    = 0;
    endfunction

    function bit start(input string path, input int cycle);
      if (started) begin
        fail_loud($sformatf("%s stream started twice", name));
        return 1'b0;
      end
      if (!load_beats(path, lines)) return 1'b0;
      started = 1'b1;
      base    = cycle;
      return 1'b1;
    endfunction

    // beat to drive after edge cycle, sampled on edge cycle + 1
    function beat_t drive(input int cycle);
      int index = cycle - base - 1;
      if (!started || index < 0 || index >= lines.size()) return '0;
      return lines[index];
    endfunction

    // edge that samples line index
    function int edge_of(input int index);
      return base + 2 + index;
    endfunction

    // edge that samples the last line
    function int last_edge();
      return edge_of(lines.size() - 1);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Output scoreboard and dump
  // ---------------------------------------------------------------------------
  // Output line i is the output sampled on the edge that samples transmit
  // line i + OutLatency.
  class tdpd_tb_scoreboard;
    expect_t     lines       [$];
    bit          have_expect;
    int          dump_fd;
    int          last_index;
    int unsigned compared;
    int unsigned mismatches;

    function new();
      have_expect = 1'b0;
      dump_fd     = 0;
      last_index  = -1;
      compared    = 0;
      mismatches  = 0;
    endfunction

    function bit load(input string path);
      if (have_expect) begin
        fail_loud("expect given twice");
        return 1'b0;
      end
      if (last_index >= 0) begin
        fail_loud($sformatf("expect given after output line %0d", last_index));
        return 1'b0;
      end
      if (!load_expect(path, lines)) return 1'b0;
      have_expect = 1'b1;
      return 1'b1;
    endfunction

    function bit open_dump(input string path);
      if (dump_fd != 0) begin
        fail_loud("dump given twice");
        return 1'b0;
      end
      if (last_index >= 0) begin
        fail_loud($sformatf("dump given after output line %0d", last_index));
        return 1'b0;
      end
      dump_fd = $fopen(path, "w");
      if (dump_fd == 0) begin
        fail_loud($sformatf("cannot write dump file %s", path));
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function void sample (input int index, input logic valid, input logic [BeatBits-1:0] data);
      expect_t line;
      bit      good;
      if (index < 0) return;
      last_index = index;
      if (dump_fd != 0) $fwrite(dump_fd, "%b %032h\n", valid, data);
      if (index >= lines.size()) return;
      line = lines[index];
      if (line[BeatBits+1]) return;
      compared++;
      if (line[BeatBits]) good = valid === 1'b1 && data === line[BeatBits-1:0];
      else good = valid === 1'b0 && data === '0;
      if (!good) begin
        mismatches++;
        fail($sformatf(
             "output line %0d: got %b %032h, expected %b %032h",
             index,
             valid,
             data,
             line[BeatBits],
             line[BeatBits-1:0]
             ));
      end
    endfunction

    function void close();
      if (dump_fd != 0) $fclose(dump_fd);
      dump_fd = 0;
      if (have_expect && last_index < int'(lines.size()) - 1)
        fail_loud($sformatf(
                  "%0d expected lines were never reached (last output line %0d of %0d)",
                  int'(lines.size()) - 1 - last_index,
                  last_index,
                  lines.size()
                  ));
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Supply stream scoreboard and dump
  // ---------------------------------------------------------------------------
  // "V DATA" with 16 hexadecimal digits of tdata[63:0], or X for a line that
  // is not compared
  function automatic bit parse_env_line(input string text, output env_expect_t line);
    int                last;
    byte               c;
    bit  [        3:0] nibble;
    bit  [EnvBits-1:0] data;
    line = '0;
    last = text.len() - 1;
    while (last >= 0 && is_space(text[last])) last--;
    if (last == 0 && (text[0] == "X" || text[0] == "x")) begin
      line = {1'b1, {(EnvBits + 1) {1'b0}}};
      return 1'b1;
    end
    if (last != 1 + EnvBits / 4 || text[1] != " ") return 1'b0;
    if (text[0] != "0" && text[0] != "1") return 1'b0;
    data = '0;
    for (int i = 2; i <= last; i++) begin
      c = text[i];
      if (c >= "0" && c <= "9") nibble = 4'(c - 8'h30);
      else if (c >= "a" && c <= "f") nibble = 4'(c - 8'h57);
      else if (c >= "A" && c <= "F") nibble = 4'(c - 8'h37);
      else return 1'b0;
      data = {data[EnvBits-5:0], nibble};
    end
    line = {1'b0, text[0] == "1", data};
    return 1'b1;
  endfunction

  // Line i of the expected stream is the supply beat sampled on the edge that
  // samples transmit output line i - pre, so that it leaves with that line.
  class tdpd_tb_env_board;
    env_expect_t lines       [$];
    bit          have_expect;
    int          first;
    int          dump_fd;
    int          first_index;
    int          last_index;
    bit          sampled;
    int unsigned compared;
    int unsigned mismatches;

    function new();
      have_expect = 1'b0;
      first       = 0;
      dump_fd     = 0;
      first_index = 0;
      last_index  = 0;
      sampled     = 1'b0;
      compared    = 0;
      mismatches  = 0;
    endfunction

    function bit load(input string path, input int pre);
      int fd;
      int number;
      string text;
      env_expect_t line;
      if (have_expect) begin
        fail_loud("supply expect given twice");
        return 1'b0;
      end
      if (sampled) begin
        fail_loud($sformatf("supply expect given after line %0d", last_index));
        return 1'b0;
      end
      fd = $fopen(path, "r");
      if (fd == 0) begin
        fail_loud($sformatf("cannot open supply expect file %s", path));
        return 1'b0;
      end
      number = 0;
      while ($fgets(
          text, fd
      ) != 0) begin
        number++;
        text = clean_line(text);
        if (text.len() == 0) continue;
        if (!parse_env_line(text, line)) begin
          fail_loud($sformatf("%s:%0d: bad supply expect line '%s'", path, number, text));
          $fclose(fd);
          return 1'b0;
        end
        lines.push_back(line);
      end
      $fclose(fd);
      have_expect = 1'b1;
      first = -pre;
      return 1'b1;
    endfunction

    function bit open_dump(input string path);
      if (dump_fd != 0 || sampled) begin
        fail_loud("supply dump given twice or after the stream started");
        return 1'b0;
      end
      dump_fd = $fopen(path, "w");
      if (dump_fd == 0) begin
        fail_loud($sformatf("cannot write supply dump file %s", path));
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function void sample (input int index, input logic valid, input logic [EnvBits-1:0] data);
      env_expect_t line;
      int          offset;
      if (!have_expect && dump_fd == 0) return;
      if (index < first) return;
      if (!sampled) first_index = index;
      sampled    = 1'b1;
      last_index = index;
      if (dump_fd != 0) $fwrite(dump_fd, "%0d %b %016h\n", index, valid, data);
      offset = index - first;
      if (!have_expect || offset >= lines.size()) return;
      line = lines[offset];
      if (line[EnvBits+1]) return;
      compared++;
      if (valid !== line[EnvBits] || data !== line[EnvBits-1:0]) begin
        mismatches++;
        fail($sformatf(
             "supply line %0d: got %b %016h, expected %b %016h",
             index,
             valid,
             data,
             line[EnvBits],
             line[EnvBits-1:0]
             ));
      end
    endfunction

    function void close();
      if (dump_fd != 0) $fclose(dump_fd);
      dump_fd = 0;
      if (have_expect && (!sampled || first_index != first ||
                          last_index - first < int'(lines.size()) - 1))
        fail_loud($sformatf(
                  "supply lines %0d to %0d expected, lines %0d to %0d sampled",
                  first,
                  first + int'(lines.size()) - 1,
                  sampled ? first_index : 0,
                  sampled ? last_index : -1
                  ));
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Seeded generator
  // ---------------------------------------------------------------------------
  // xorshift32, so that both simulators draw the same idle cycles for a seed
  class tdpd_tb_rng;
    bit [31:0] state;

    function new(input int unsigned seed);
      state = seed ^ 32'h9E37_79B9;
      if (state == 0) state = 32'h1;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int unsigned below(input int unsigned limit);
      if (limit == 0) return 0;
      return next() % limit;
    endfunction
  endclass

endpackage
