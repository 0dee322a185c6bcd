// =============================================================================
// tdpd_bankctl_if.sv : bank commands from the supervisor
// =============================================================================

// Commands are one-cycle pulses, taken only while busy is low.
interface tdpd_bankctl_if;
  logic        copy;
  logic        commit;
  logic        rollback;
  logic        confirm;
  logic        baseline;
  logic [15:0] nmse;
  logic        busy;
  logic        active;
  logic        last_good;
  logic [15:0] last_good_nmse;
  logic        verified;
  logic        learned_active;

  modport sup(
      output copy,
      output commit,
      output rollback,
      output confirm,
      output baseline,
      output nmse,
      input  busy,
      input  active,
      input  last_good,
      input  last_good_nmse,
      input  verified,
      input  learned_active
  );

  modport bank(
      input  copy,
      input  commit,
      input  rollback,
      input  confirm,
      input  baseline,
      input  nmse,
      output busy,
      output active,
      output last_good,
      output last_good_nmse,
      output verified,
      output learned_active
  );
endinterface
