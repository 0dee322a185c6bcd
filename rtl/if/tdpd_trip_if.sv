// =============================================================================
// tdpd_trip_if.sv : output power trip from the statistics unit
// =============================================================================

interface tdpd_trip_if;
  logic trip;
  logic clear;

  modport stat(output trip, input clear);
  modport sup(input trip, output clear);
endinterface
