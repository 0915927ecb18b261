// Prefix-match unit testbench, paths relative to the repository root.
rtl/pkg/ita_pkg.sv
rtl/control/ita_ctrl_pkg.sv
-f rtl/common.f
-f rtl/lookup/lookup.f
+incdir+dv/model
// The route model runs for every lookup: its C++ at -O2 runs many times faster than at -Os.
-CFLAGS -O2
dv/lookup/ita_lpm_tb.sv
dv/env/ita_tb_exit.c
