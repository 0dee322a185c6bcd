// =============================================================================
// tdpd_bankwr_if.sv : learning write-back into the shadow bank
// =============================================================================

// open marks a write-back in progress from its first slot to close. A write
// while the shadow is protected or active is refused and flagged.
interface tdpd_bankwr_if;
  import tdpd_pkg::*;

  logic                 open;
  logic                 valid;
  logic [SlotWidth-1:0] slot;
  coef_t                value;
  logic                 close;
  logic                 abort;
  logic                 refused;

  modport learn(
      output open,
      output valid,
      output slot,
      output value,
      output close,
      output abort,
      input  refused
  );

  modport bank(
      input  open,
      input  valid,
      input  slot,
      input  value,
      input  close,
      input  abort,
      output refused
  );
endinterface
