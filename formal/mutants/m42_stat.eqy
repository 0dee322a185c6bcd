# =============================================================================
# m42_stat.eqy : mutant M42 against the original statistics unit top
# =============================================================================

# The mutant takes the MinWindowLog2 branch when the programmed window equals
# it, and both branches then carry the same value. The meters, spectrum,
# histogram and counters are black boxes in both designs, because the
# mutated line lies in the top module's own logic and their memories make
# the flattened unit too large to partition.

[gold]
read_slang --allow-toplevel-iface-ports --blackboxed-module tdpd_stat_meter --blackboxed-module tdpd_stat_fft --blackboxed-module tdpd_stat_spec --blackboxed-module tdpd_stat_hist --blackboxed-module tdpd_stat_counters --top tdpd_stat rtl/pkg/tdpd_pkg.sv rtl/stat/tdpd_stat_pkg.sv rtl/stat/tdpd_stat_tables.sv rtl/if/tdpd_cfg_if.sv rtl/if/tdpd_stream_if.sv rtl/if/tdpd_stat_ev_if.sv rtl/if/tdpd_trip_if.sv rtl/if/tdpd_win_if.sv rtl/common/tdpd_ram_sp.sv rtl/stat/tdpd_stat_meter.sv rtl/stat/tdpd_stat_bfly.sv rtl/stat/tdpd_stat_fft.sv rtl/stat/tdpd_stat_spec.sv rtl/stat/tdpd_stat_level.sv rtl/stat/tdpd_stat_hist.sv rtl/stat/tdpd_stat_counters.sv rtl/stat/tdpd_stat_win.sv rtl/stat/tdpd_stat.sv
prep -top tdpd_stat
memory_map

[gate]
read_slang --allow-toplevel-iface-ports --blackboxed-module tdpd_stat_meter --blackboxed-module tdpd_stat_fft --blackboxed-module tdpd_stat_spec --blackboxed-module tdpd_stat_hist --blackboxed-module tdpd_stat_counters --top tdpd_stat rtl/pkg/tdpd_pkg.sv rtl/stat/tdpd_stat_pkg.sv rtl/stat/tdpd_stat_tables.sv rtl/if/tdpd_cfg_if.sv rtl/if/tdpd_stream_if.sv rtl/if/tdpd_stat_ev_if.sv rtl/if/tdpd_trip_if.sv rtl/if/tdpd_win_if.sv rtl/common/tdpd_ram_sp.sv rtl/stat/tdpd_stat_meter.sv rtl/stat/tdpd_stat_bfly.sv rtl/stat/tdpd_stat_fft.sv rtl/stat/tdpd_stat_spec.sv rtl/stat/tdpd_stat_level.sv rtl/stat/tdpd_stat_hist.sv rtl/stat/tdpd_stat_counters.sv rtl/stat/tdpd_stat_win.sv build/mutants/M42/rtl/stat/tdpd_stat.sv
prep -top tdpd_stat
memory_map

[strategy sat]
use sat
depth 5
