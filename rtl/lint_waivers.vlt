// =============================================================================
// lint_waivers.vlt : lint waivers for the design and its checkers
// =============================================================================

`verilator_config

// abort is a C library name, not a SystemVerilog keyword. The generated model
// renames the symbol, so the warning carries no risk.
lint_off -rule SYMRSVDWORD -file "*" -match "*'abort'*"
