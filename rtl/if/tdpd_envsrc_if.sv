// =============================================================================
// tdpd_envsrc_if.sv : clip input and clip setting for the envelope path
// =============================================================================

// v, clip_enable and clip_level are what the hard clip's first register takes
// at the same edge, so a setting always belongs to the group it arrives with.
// v is zero for a beat that is not valid, as the clip output is.
interface tdpd_envsrc_if;
  import tdpd_pkg::*;

  group_t                 v;
  logic                   clip_enable;
  logic [SampleWidth-2:0] clip_level;

  modport cfr(
      output v,
      output clip_enable,
      output clip_level
  );

  modport env(
      input v,
      input clip_enable,
      input clip_level
  );
endinterface
