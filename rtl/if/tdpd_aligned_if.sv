// =============================================================================
// tdpd_aligned_if.sv : aligned (u, y_c, z) tuples to the engines
// =============================================================================

// observed is low on a tuple with no observation sample, whose z is zero.
// A tuple is taken when valid is high and every engine named by take has its
// ready high in the same cycle. An engine's ready must not depend on the
// other engine's ready.
interface tdpd_aligned_if;
  import tdpd_pkg::*;

  logic    valid;
  sample_t u;
  sample_t yc;
  sample_t z;
  logic    observed;
  logic    first;
  logic    last;
  logic    take_pachar;
  logic    take_learn;
  logic    ready_pachar;
  logic    ready_learn;

  modport src(
      output valid,
      output u,
      output yc,
      output z,
      output observed,
      output first,
      output last,
      output take_pachar,
      output take_learn,
      input ready_pachar,
      input ready_learn
  );

  modport pachar(
      input valid,
      input yc,
      input z,
      input observed,
      input first,
      input last,
      input take_pachar,
      input take_learn,
      input ready_learn,
      output ready_pachar
  );

  modport learn(
      input valid,
      input u,
      input yc,
      input z,
      input observed,
      input first,
      input last,
      input take_learn,
      input take_pachar,
      input ready_pachar,
      output ready_learn
  );
endinterface
