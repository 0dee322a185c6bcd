// =============================================================================
// tdpd_sup_nmse_tb.sv : NMSE unit testbench against model vectors
// =============================================================================

module tdpd_sup_nmse_tb;

  localparam int unsigned MaxVectors = 8192;
  localparam int unsigned Latency = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic               start;
  logic        [47:0] err_energy;
  logic        [47:0] ref_energy;
  logic               valid;
  logic signed [15:0] nmse;

  tdpd_sup_nmse dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .err_energy(err_energy),
      .ref_energy(ref_energy),
      .valid     (valid),
      .nmse      (nmse)
  );

  // err, ref and expected NMSE per vector
  logic  [47:0] table_words[3*MaxVectors];
  string        path;
  int           count;
  int           errors = 0;

  task automatic run_one(input int v, input bit back_to_back);
    start      <= 1'b1;
    err_energy <= table_words[3*v];
    ref_energy <= table_words[3*v+1];
    @(posedge clk);
    start      <= 1'b0;
    err_energy <= back_to_back ? 48'hDEAD_BEEF_0001 : '0;
    ref_energy <= back_to_back ? 48'h0000_0001_0000 : '0;
    for (int c = 1; c < Latency; c++) begin
      @(posedge clk);
      if (valid) begin
        $error("vector %0d: valid after %0d cycles", v, c);
        errors++;
      end
    end
    @(posedge clk);
    if (!valid) begin
      $error("vector %0d: no valid after %0d cycles", v, Latency);
      errors++;
    end
    if (nmse !== table_words[3*v+2][15:0]) begin
      $error("vector %0d: err %h ref %h nmse %h expected %h", v, table_words[3*v],
             table_words[3*v+1], nmse, table_words[3*v+2][15:0]);
      errors++;
    end
    // the result holds
    @(posedge clk);
    if (valid || nmse !== table_words[3*v+2][15:0]) begin
      $error("vector %0d: result not held", v);
      errors++;
    end
  endtask

  initial begin
    for (int i = 0; i < 3 * MaxVectors; i++) table_words[i] = 'x;
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "no +vectors= file");
    end
    $readmemh(path, table_words);

    // count the lines, because a two-state simulator reads the unset words as zero
    count = 0;
    begin
      int    fd;
      string line;
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      while (!$feof(fd) && count < MaxVectors) begin
        line = "";
        void'($fgets(line, fd));
        if (line.len() > 1) count++;
      end
      $fclose(fd);
    end
    if (count < 100) $fatal(1, "only %0d vectors read from %s", count, path);

    start      = 1'b0;
    err_energy = '0;
    ref_energy = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int v = 0; v < count; v++) begin
      run_one(v, v[0]);
    end

    if (errors == 0) begin
      $display("PASS tdpd_sup_nmse_tb: %0d vectors", count);
    end else begin
      $error("FAIL tdpd_sup_nmse_tb: %0d errors", errors);
    end
    $finish;
  end

  tdpd_unit_watchdog u_watchdog (.clk(clk));

endmodule
