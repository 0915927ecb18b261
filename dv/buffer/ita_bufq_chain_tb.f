// Chained buffer and queue manager testbench, paths relative to the repository root.
rtl/pkg/ita_pkg.sv
-f rtl/common.f
-f rtl/buffer/buffer.f
-f rtl/queue/queue.f
+incdir+dv/buffer
dv/buffer/ita_bufq_if.sv
dv/buffer/ita_bufq_env_pkg.sv
dv/buffer/ita_buffer_own_pkg.sv
dv/buffer/ita_buffer_own_chk.sv
dv/buffer/ita_buffer_own_chk_bind.sv
dv/buffer/ita_bufq_chain_tb.sv
dv/env/ita_tb_exit.c
