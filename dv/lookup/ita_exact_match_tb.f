// Exact-match unit testbench, paths relative to the repository root.
rtl/pkg/ita_pkg.sv
-f rtl/common.f
-f rtl/lookup/lookup.f
+incdir+dv/model
dv/lookup/ita_exact_match_tb.sv
dv/env/ita_tb_exit.c
