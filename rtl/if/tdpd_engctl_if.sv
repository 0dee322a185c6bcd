// =============================================================================
// tdpd_engctl_if.sv : engine pass control and result
// =============================================================================

interface tdpd_engctl_if;
  logic        start;
  logic        stop;
  logic        reset_model;
  logic        busy;
  logic        done;
  logic        saturated;
  logic [47:0] err_energy;
  logic [47:0] ref_energy;

  modport sup(
      output start,
      output stop,
      output reset_model,
      input  busy,
      input  done,
      input  saturated,
      input  err_energy,
      input  ref_energy
  );

  modport eng(
      input  start,
      input  stop,
      input  reset_model,
      output busy,
      output done,
      output saturated,
      output err_energy,
      output ref_energy
  );
endinterface
