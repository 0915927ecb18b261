rtl/observe/ita_stats_pkg.sv
rtl/observe/ita_stats_bank.sv
rtl/observe/ita_stats_counters.sv
