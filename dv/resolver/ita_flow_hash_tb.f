// Flow-hash unit testbench, paths relative to the repository root.
rtl/pkg/ita_pkg.sv
rtl/resolver/ita_lb_pkg.sv
rtl/resolver/ita_flow_hash.sv
+incdir+dv/model
dv/resolver/ita_flow_hash_tb.sv
dv/env/ita_tb_exit.c
