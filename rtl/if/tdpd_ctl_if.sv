// =============================================================================
// tdpd_ctl_if.sv : commands from the register file to the supervisor
// =============================================================================

interface tdpd_ctl_if;
  logic cmd_start;
  logic cmd_stop;
  logic cmd_cold_start;
  logic cmd_swap;
  logic cmd_clear_trip;
  logic apply_pending;
  logic safe;
  logic running;

  modport regs(
      output cmd_start,
      output cmd_stop,
      output cmd_cold_start,
      output cmd_swap,
      output cmd_clear_trip,
      output apply_pending,
      input  safe,
      input  running
  );

  modport sup(
      input  cmd_start,
      input  cmd_stop,
      input  cmd_cold_start,
      input  cmd_swap,
      input  cmd_clear_trip,
      input  apply_pending,
      output safe,
      output running
  );

  modport mon(input running);
endinterface
