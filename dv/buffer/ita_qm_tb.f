// Queue-manager unit testbench, paths relative to the repository root.
rtl/pkg/ita_pkg.sv
-f rtl/common.f
-f rtl/queue/queue.f
dv/common/ita_ub_pkg.sv
dv/common/ita_ub_clock.sv
dv/buffer/ita_qm_tb.sv
dv/env/ita_tb_exit.c
