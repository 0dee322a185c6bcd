// =============================================================================
// tdpd_stat_ev_if.sv : events counted by the statistics unit
// =============================================================================

interface tdpd_stat_ev_if;
  logic act_saturated;
  logic cfr_clipped;
  logic cfr_dropped;
  logic eng_saturated;
  logic commit;
  logic rollback;
  logic frozen;
  logic env_clamped;

  modport src(
      output act_saturated,
      output cfr_clipped,
      output cfr_dropped,
      output eng_saturated,
      output commit,
      output rollback,
      output frozen,
      output env_clamped
  );

  modport stat(
      input act_saturated,
      input cfr_clipped,
      input cfr_dropped,
      input eng_saturated,
      input commit,
      input rollback,
      input frozen,
      input env_clamped
  );
endinterface
