// Egress-scheduler unit testbench, paths relative to the repository root.
rtl/pkg/ita_pkg.sv
-f rtl/common.f
-f rtl/egress/egress.f
+incdir+dv/model
// The testbench's model runs every cycle: its C++ at -O2 runs many times faster than at -Os.
-CFLAGS -O2
dv/egress/ita_sched_tb.sv
dv/env/ita_tb_exit.c
