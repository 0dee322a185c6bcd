// =============================================================================
// tdpd_stream_if.sv : four-sample group stream without backpressure
// =============================================================================

interface tdpd_stream_if;
  import tdpd_pkg::*;

  logic   valid;
  group_t data;

  modport src(output valid, output data);
  modport snk(input valid, input data);
  modport mon(input valid, input data);
endinterface
