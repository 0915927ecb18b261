// Control unit testbench, paths relative to the repository root.
rtl/pkg/ita_pkg.sv
-f rtl/common.f
-f rtl/control/control.f
dv/control/ita_ctrl_tb.sv
dv/env/ita_tb_exit.c
