// =============================================================================
// tdpd_obs_path_tb.sv : observation path beats against the model
// =============================================================================

module tdpd_obs_path_tb;
  import tdpd_pkg::*;

  localparam realtime HalfPeriod = 1356ps;
  localparam int MaxLines = 1 << 16;
  localparam int MaxReports = 10;

  logic clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  logic                 tx_tvalid = 1'b0;
  logic [BeatWidth-1:0] tx_tdata = '0;
  logic                 obs_tvalid;
  logic [BeatWidth-1:0] obs_tdata;
  logic                 active;

  tdpd_obs_path #(
      .Seed(1)
  ) u_path (
      .clk       (clk),
      .rst_n     (1'b1),
      .tx_tvalid (tx_tvalid),
      .tx_tdata  (tx_tdata),
      .env_tvalid(1'b0),
      .env_tdata ('0),
      .obs_tvalid(obs_tvalid),
      .obs_tdata (obs_tdata),
      .active    (active)
  );

  // ---------------------------------------------------------------------------
  // Vectors
  // ---------------------------------------------------------------------------
  logic                 in_valid  [MaxLines];
  logic [BeatWidth-1:0] in_data   [MaxLines];
  logic                 want_valid[MaxLines];
  logic [BeatWidth-1:0] want_data [MaxLines];
  int                   lines = 0;

  // Settings go to the path before the first edge, and line 0 is sampled on
  // edge 1, so the first noise draws belong to line 0 as in the model.
  initial begin
    string path;
    string key;
    string word;
    real   value;
    int    fd;
    int    got;
    int    tv;
    int    ov;

    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors=FILE given");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    u_path.set_origin(1);
    while (!$feof(
        fd
    )) begin
      got = $fscanf(fd, "%s", word);
      if (got != 1) break;
      if (word == "set") begin
        if ($fscanf(fd, "%s %f\n", key, value) != 2) $fatal(1, "%s: bad set line", path);
        u_path.set_param(key, value);
      end else if (word == "line") begin
        if (lines >= MaxLines) $fatal(1, "%s: more than %0d lines", path, MaxLines);
        if ($fscanf(fd, "%d %h %d %h\n", tv, in_data[lines], ov, want_data[lines]) != 4)
          $fatal(1, "%s: bad line %0d", path, lines);
        in_valid[lines]   = tv[0];
        want_valid[lines] = ov[0];
        lines++;
      end else begin
        $fatal(1, "%s: unknown word %s", path, word);
      end
    end
    $fclose(fd);
    if (lines == 0) $fatal(1, "%s: no lines", path);
  end

  // ---------------------------------------------------------------------------
  // Drive and compare
  // ---------------------------------------------------------------------------
  int edge_count = 0;
  int failures = 0;
  int valid_beats = 0;

  always @(posedge clk) begin
    int line;

    line = edge_count - 1;
    if (line >= 0 && line < lines) begin
      if (obs_tvalid !== want_valid[line] || obs_tdata !== want_data[line]) begin
        failures++;
        if (failures <= MaxReports)
          $error(
              "line %0d: beat %b %h, model %b %h",
              line,
              obs_tvalid,
              obs_tdata,
              want_valid[line],
              want_data[line]
          );
      end
      if (obs_tvalid === 1'b1) valid_beats++;
    end

    if (edge_count < lines) begin
      tx_tvalid <= in_valid[edge_count];
      tx_tdata  <= in_data[edge_count];
    end else begin
      tx_tvalid <= 1'b0;
      tx_tdata  <= '0;
    end

    if (line == lines - 1) begin
      $display("obs path tb: %0d lines, %0d valid beats, %0d mismatches", lines, valid_beats,
               failures);
      if (failures != 0) $fatal(1, "obs path tb: FAIL");
      $display("obs path tb: PASS %0d lines", lines);
      $finish;
    end
    edge_count = edge_count + 1;
  end

endmodule
