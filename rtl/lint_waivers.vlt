// =============================================================================
// lint_waivers.vlt : lint waivers for the design and its checkers
// =============================================================================

`verilator_config

// abort is a C library name, not a SystemVerilog keyword. The generated model
// renames the symbol, so the warning carries no risk.
lint_off -rule SYMRSVDWORD

// The statistics unit is not built yet. It is the reader of the statistics
// configuration fields and of the trip clear.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/tdpd_cfg_if.sv" -match "*'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/tdpd_trip_if.sv" -match "*'clear'*"
