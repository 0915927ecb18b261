// Load-balancing group unit testbench, paths relative to the repository root.
rtl/pkg/ita_pkg.sv
-f rtl/common.f
rtl/resolver/ita_lb_pkg.sv
rtl/resolver/ita_lb_choice.sv
rtl/resolver/ita_lb_select.sv
+incdir+dv/model
dv/resolver/ita_lb_select_tb.sv
dv/env/ita_tb_exit.c
