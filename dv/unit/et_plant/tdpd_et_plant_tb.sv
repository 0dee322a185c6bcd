// =============================================================================
// tdpd_et_plant_tb.sv : supply modulator and tracked PA against the model
// =============================================================================

module tdpd_et_plant_tb;
  import tdpd_pa_model::*;
  import tdpd_et_plant::et_modulator_c;

  localparam real Tolerance = 1.0e-9;

  initial begin
    pa_model_c     pa;
    et_modulator_c modulator;
    string         path;
    int            fd;
    int            got;
    int            valid;
    int            code;
    int            samples;
    int            failures;
    real           in_i;
    real           in_q;
    real           want_i;
    real           want_q;
    real           out_i;
    real           out_q;
    real           error;
    real           worst;

    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors=FILE given");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);

    pa = new();
    modulator = new();
    pa.kind = PA_WH_ET;
    got = $fscanf(
        fd,
        "%f %f %f %f %f %f\n",
        modulator.vmin,
        modulator.vmax,
        modulator.bandwidth,
        modulator.delay,
        pa.supply_nominal,
        pa.supply_phase_deg
    );
    if (got != 6) $fatal(1, "%s: bad settings line", path);
    modulator.update();
    modulator.clear();

    samples  = 0;
    failures = 0;
    worst    = 0.0;
    while ($fscanf(
        fd, "%d %d %f %f %f %f\n", valid, code, in_i, in_q, want_i, want_q
    ) == 6) begin
      pa.supply = modulator.step(valid[0], code[15:0]);
      pa.step(in_i, in_q, out_i, out_q);
      error = $sqrt((out_i - want_i) ** 2 + (out_q - want_q) ** 2);
      if (error > worst) worst = error;
      if (error > Tolerance) begin
        failures++;
        if (failures <= 10)
          $error(
              "sample %0d: PA output (%f, %f), model (%f, %f)",
              samples,
              out_i,
              out_q,
              want_i,
              want_q
          );
      end
      samples++;
    end
    $fclose(fd);

    $display("et plant tb: %0d samples, largest difference %e", samples, worst);
    if (samples == 0 || failures != 0) $fatal(1, "et plant tb: FAIL %0d", failures);
    $display("et plant tb: PASS %0d samples", samples);
    $finish;
  end

endmodule
