// =============================================================================
// cov_config.vlt : coverage settings of the Verilator builds
// =============================================================================

`verilator_config

// The structural multiplier counts no line or branch. Every product reaches
// its lines and both sides of its per-bit row select, and their counters
// took most of the time of a top-level coverage run.
coverage_off -file "rtl/act/tdpd_act_mult.sv"
