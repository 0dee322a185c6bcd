// =============================================================================
// tdpd_capctl_if.sv : capture arming and result
// =============================================================================

interface tdpd_capctl_if;
  import tdpd_pkg::*;

  logic                  arm;
  logic                  stop;
  logic                  busy;
  logic                  done;
  cap_reason_e           reason;
  logic [CapAddrWidth:0] length;
  logic [15:0]           overrange_count;

  modport sup(
      output arm,
      output stop,
      input  busy,
      input  done,
      input  reason,
      input  length,
      input  overrange_count
  );

  modport cap(
      input  arm,
      input  stop,
      output busy,
      output done,
      output reason,
      output length,
      output overrange_count
  );
endinterface
