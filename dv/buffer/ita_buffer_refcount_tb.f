// Reference-count unit testbench, paths relative to the repository root.
rtl/pkg/ita_pkg.sv
-f rtl/common.f
rtl/buffer/ita_buffer_pkg.sv
rtl/buffer/ita_buffer_refcount.sv
dv/buffer/ita_buffer_refcount_tb.sv
dv/env/ita_tb_exit.c
