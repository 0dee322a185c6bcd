// =============================================================================
// tdpd_cfg_if.sv : applied configuration and the apply handshake
// =============================================================================

interface tdpd_cfg_if;
  import tdpd_pkg::*;

  cfg_t cfg;
  logic apply;
  logic structure_change;
  logic drain_req;
  logic drained;
  logic env_shadow_bank;

  modport regs(
      output cfg,
      output apply,
      output structure_change,
      output drain_req,
      input  drained,
      output env_shadow_bank
  );

  modport cfr(
      input  cfg,
      input  apply,
      input  drain_req,
      output drained
  );

  modport unit(input cfg, input apply, input structure_change);

  modport env(input cfg, input apply, input env_shadow_bank);
endinterface
