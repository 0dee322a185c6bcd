// =============================================================================
// tdpd_alignctl_if.sv : alignment and aligned-stream passes
// =============================================================================

// start with pass = PASS_EVALUATE first runs the correlation, then streams the
// block once for the sums. Later passes stream the same block to the engines.
interface tdpd_alignctl_if;
  import tdpd_pkg::*;

  logic                  start;
  pass_e                 pass;
  logic [CapAddrWidth:0] cap_length;
  logic                  stop;
  logic                  busy;
  logic                  done;
  logic                  fail;
  align_reason_e         reason;
  logic [47:0]           err_energy;
  logic [47:0]           ref_energy;
  logic [47:0]           obs_energy;
  logic [CapAddrWidth:0] block_length;

  modport sup(
      output start,
      output pass,
      output cap_length,
      output stop,
      input  busy,
      input  done,
      input  fail,
      input  reason,
      input  err_energy,
      input  ref_energy,
      input  obs_energy,
      input  block_length
  );

  modport align(
      input  start,
      input  pass,
      input  cap_length,
      input  stop,
      output busy,
      output done,
      output fail,
      output reason,
      output err_energy,
      output ref_energy,
      output obs_energy,
      output block_length
  );
endinterface
