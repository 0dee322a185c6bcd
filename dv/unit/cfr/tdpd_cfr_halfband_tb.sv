// =============================================================================
// tdpd_cfr_halfband_tb.sv : interpolator testbench against the model
// =============================================================================

module tdpd_cfr_halfband_tb;
  import tdpd_pkg::*;
  import tdpd_cfr_pkg::*;

  // pipeline edges from the current group register to the output
  localparam int unsigned Depth = 3;
  localparam int unsigned MaxReports = 10;

  logic          clk;
  group_t        previous;
  group_t        current;
  group_t        next;
  interp_group_t interp;

  tdpd_cfr_halfband dut (
      .clk     (clk),
      .previous(previous),
      .current (current),
      .next    (next),
      .interp  (interp)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  initial begin
    string                         stim_path;
    string                         exp_path;
    int                            stim_file;
    int                            exp_file;
    int                            fields;
    int unsigned                   loaded;
    int unsigned                   tail;
    int unsigned                   compared;
    int unsigned                   errors;
    logic        [  BeatWidth-1:0] word;
    logic        [InterpWidth-1:0] expect_i  [Phases];
    logic        [InterpWidth-1:0] expect_q  [Phases];
    logic                          mismatch;

    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "missing +stim=FILE");
    if (!$value$plusargs("exp=%s", exp_path)) $fatal(1, "missing +exp=FILE");
    stim_file = $fopen(stim_path, "r");
    exp_file  = $fopen(exp_path, "r");
    if (stim_file == 0 || exp_file == 0) $fatal(1, "cannot open %s or %s", stim_path, exp_path);

    previous = '0;
    current  = '0;
    next     = '0;
    loaded   = 0;
    tail     = 0;
    compared = 0;
    errors   = 0;
    // One group per edge. The window set in iteration c holds group c - 1 as
    // current, and its interpolated samples are seen Depth iterations later.
    // The last window is held for Depth more edges, so that the samples of the
    // last windows are seen too.
    forever begin
      if (tail == 0) begin
        fields = $fscanf(stim_file, "%h\n", word);
        if (fields != -1 && fields != 1) $fatal(1, "stimulus line %0d is malformed", loaded + 1);
        if (fields == -1) tail = 1;
      end else begin
        tail++;
      end
      if (tail > Depth) break;
      @(negedge clk);

      if (loaded >= Depth + 1) begin
        for (int p = 0; p < Phases; p++) begin
          fields = $fscanf(exp_file, "%h %h", expect_i[p], expect_q[p]);
          if (fields != 2) $fatal(1, "expected file too short at group %0d", compared);
        end
        mismatch = 1'b0;
        for (int p = 0; p < Phases; p++) begin
          if (interp[p].i !== expect_i[p] || interp[p].q !== expect_q[p]) mismatch = 1'b1;
        end
        if (mismatch) begin
          errors++;
          if (errors <= MaxReports) begin
            for (int p = 0; p < Phases; p++) begin
              $error("group %0d phase %0d: got %h %h exp %h %h", compared, p, interp[p].i,
                     interp[p].q, expect_i[p], expect_q[p]);
            end
          end
        end
        compared++;
      end

      if (tail == 0) begin
        previous = current;
        current  = next;
        next     = group_t'(word);
        loaded++;
      end
    end

    if ($fscanf(exp_file, "%h", expect_i[0]) != -1)
      $fatal(1, "expected file continues past group %0d", compared);
    if (compared == 0) $fatal(1, "no group was compared");
    if (errors != 0) $fatal(1, "halfband FAIL: %0d of %0d groups differ", errors, compared);
    $display("halfband PASS: %0d groups compared", compared);
    $finish;
  end

  tdpd_unit_watchdog u_watchdog (.clk(clk));

endmodule
