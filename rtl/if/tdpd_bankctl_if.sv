// =============================================================================
// tdpd_bankctl_if.sv : bank commands from the supervisor
// =============================================================================

// Commands are one-cycle pulses, taken only while busy is low. swap is the
// firmware swap, which makes the new active bank the last good bank. commit
// is the learned swap, which leaves the old active bank as the last good one
// until confirm.
interface tdpd_bankctl_if;
  logic        copy;
  logic        swap;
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
      output swap,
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
      input  swap,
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
