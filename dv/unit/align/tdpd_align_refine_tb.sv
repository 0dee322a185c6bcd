// =============================================================================
// tdpd_align_refine_tb.sv : random neighbour sets through the refinement
// =============================================================================

module tdpd_align_refine_tb;
  import tdpd_pkg::*;

  localparam int unsigned CorrWidth = 24;
  localparam int unsigned Neighbours = 11;
  localparam int unsigned Taps = 8;
  localparam int unsigned TapWidth = 18;
  localparam int unsigned MaxCycles = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic                                                      start;
  logic                                                      start_hold;
  logic signed [    FracBits:0]                              start_fraction;
  logic signed [Neighbours-1:0][         1:0][CorrWidth-1:0] neighbours;
  logic                                                      taps_start;
  logic        [  FracBits-1:0]                              taps_fraction;
  logic                                                      done;
  logic signed [    FracBits:0]                              fraction;
  logic signed [      Taps-1:0][TapWidth-1:0]                taps;
  logic signed [ CorrWidth-1:0]                              corr_re;
  logic signed [ CorrWidth-1:0]                              corr_im;

  tdpd_align_refine dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .abort         (1'b0),
      .start         (start),
      .start_fraction(start_fraction),
      .start_hold    (start_hold),
      .neighbours    (neighbours),
      .taps_start    (taps_start),
      .taps_fraction (taps_fraction),
      .done          (done),
      .fraction      (fraction),
      .taps          (taps),
      .corr_re       (corr_re),
      .corr_im       (corr_im)
  );

  int unsigned errors;
  int unsigned longest;

  task automatic check(input string what, input longint signed got, input longint signed want);
    if (got != want) begin
      if (errors < 20) $error("%s: got %0d, expected %0d", what, got, want);
      errors++;
    end
  endtask

  string  path;
  int     file;
  int     count;
  longint value;
  longint expect_fraction;
  longint expect_taps         [Taps];
  longint expect_re;
  longint expect_im;
  longint expect_fraction_taps[Taps];

  function automatic longint read_value();
    longint number;
    if ($fscanf(file, "%d", number) != 1) $fatal(1, "%s ends early or is malformed", path);
    return number;
  endfunction

  function automatic void check_known(input string what);
    if ($isunknown({fraction, taps, corr_re, corr_im})) begin
      $error("%s: unknown output", what);
      errors++;
    end
  endfunction

  initial begin
    errors         = 0;
    longest        = 0;
    start          = 1'b0;
    start_hold     = 1'b0;
    start_fraction = '0;
    neighbours     = '0;
    taps_start     = 1'b0;
    taps_fraction  = '0;
    if (!$value$plusargs("VECTORS=%s", path)) path = "build/align/refine_vectors.txt";
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    count = int'(read_value());
    if (count < 1) $fatal(1, "no sets in %s", path);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    for (int v = 0; v < count; v++) begin
      int unsigned cycles;

      // hold, start, neighbours, then the expected delay, taps and interpolated correlation,
      // then a fraction and its taps
      value          = read_value();
      start_hold     = value[0];
      start_fraction = (FracBits + 1)'(read_value());
      for (int n = 0; n < Neighbours; n++) begin
        for (int part = 0; part < 2; part++) begin
          neighbours[n][part] = CorrWidth'(read_value());
        end
      end
      expect_fraction = read_value();
      for (int t = 0; t < Taps; t++) expect_taps[t] = read_value();
      expect_re     = read_value();
      expect_im     = read_value();
      taps_fraction = FracBits'(read_value());
      for (int t = 0; t < Taps; t++) expect_fraction_taps[t] = read_value();

      @(posedge clk);
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      cycles = 1;
      while (!done && cycles < MaxCycles) begin
        @(posedge clk);
        cycles++;
      end
      if (!done) $fatal(1, "set %0d: no done within %0d cycles", v, MaxCycles);
      if (cycles > longest) longest = cycles;
      check_known($sformatf("set %0d", v));

      check($sformatf("set %0d fraction", v), fraction, expect_fraction);
      for (int t = 0; t < Taps; t++) begin
        check($sformatf("set %0d tap %0d", v, t), signed'(taps[t]), expect_taps[t]);
      end
      check($sformatf("set %0d correlation re", v), corr_re, expect_re);
      check($sformatf("set %0d correlation im", v), corr_im, expect_im);

      // taps alone at another fraction, refined delay and correlation kept
      @(posedge clk);
      taps_start <= 1'b1;
      @(posedge clk);
      taps_start <= 1'b0;
      cycles = 1;
      while (!done && cycles < MaxCycles) begin
        @(posedge clk);
        cycles++;
      end
      if (!done) $fatal(1, "set %0d: no done of the taps within %0d cycles", v, MaxCycles);
      check_known($sformatf("set %0d taps at fraction %0d", v, taps_fraction));
      for (int t = 0; t < Taps; t++) begin
        check($sformatf("set %0d tap %0d at fraction %0d", v, t, taps_fraction), signed'(taps[t]),
              expect_fraction_taps[t]);
      end
      check($sformatf("set %0d fraction kept", v), fraction, expect_fraction);
      check($sformatf("set %0d correlation re kept", v), corr_re, expect_re);
      check($sformatf("set %0d correlation im kept", v), corr_im, expect_im);
    end

    $fclose(file);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS: %0d sets, longest refinement %0d cycles", count, longest);
    $finish;
  end

  tdpd_unit_watchdog u_watchdog (.clk(clk));

endmodule
