// Control unit testbench, paths relative to the repository root.
rtl/pkg/ita_pkg.sv
-f rtl/common.f
-f rtl/control/control.f
dv/env/ita_tb_exit.c
rtl/queue/ita_queue_adm_regs.sv
dv/control/ita_ctrl_tb.sv
