// Buffer-manager unit testbench, paths relative to the repository root.
rtl/pkg/ita_pkg.sv
-f rtl/common.f
-f rtl/buffer/buffer.f
dv/common/ita_ub_pkg.sv
dv/common/ita_ub_clock.sv
dv/buffer/ita_bufq_tb.sv
dv/env/ita_tb_exit.c
