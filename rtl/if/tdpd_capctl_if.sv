// =============================================================================
// tdpd_capctl_if.sv : capture arming and result
// =============================================================================

interface tdpd_capctl_if;
  import tdpd_pkg::*;

  logic                             arm;
  logic                             stop;
  logic                             running;
  logic                             busy;
  logic                             done;
  cap_reason_e                      reason;
  logic        [    CapAddrWidth:0] length;
  logic        [              15:0] overrange_count;
  logic        [ObsEnergyWidth-1:0] energy;
  logic signed [ ObsFirstWidth-1:0] obs_first;
  logic        [    DecimWidth-1:0] decimation;

  modport sup(
      output arm,
      output stop,
      output running,
      input busy,
      input done,
      input reason,
      input length,
      input overrange_count,
      input energy,
      input obs_first,
      input decimation
  );

  modport cap(
      input arm,
      input stop,
      input running,
      output busy,
      output done,
      output reason,
      output length,
      output overrange_count,
      output energy,
      output obs_first,
      output decimation
  );

  modport align(input decimation, input obs_first);
endinterface
