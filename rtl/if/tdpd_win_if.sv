// =============================================================================
// tdpd_win_if.sv : register window from the APB slave to one unit
// =============================================================================

// One request is outstanding at a time. req is a one-cycle pulse and the unit
// answers with a one-cycle ack at least one cycle later.
interface tdpd_win_if;
  import tdpd_pkg::*;

  logic                    req;
  logic                    write;
  logic [WinAddrWidth-1:0] addr;
  logic [31:0]             wdata;
  logic [3:0]              wstrb;
  logic                    ack;
  logic [31:0]             rdata;
  logic                    err;
  logic [WinEvents-1:0]    events;

  modport host(
      output req,
      output write,
      output addr,
      output wdata,
      output wstrb,
      input  ack,
      input  rdata,
      input  err,
      input  events
  );

  modport dev(
      input  req,
      input  write,
      input  addr,
      input  wdata,
      input  wstrb,
      output ack,
      output rdata,
      output err,
      output events
  );
endinterface
