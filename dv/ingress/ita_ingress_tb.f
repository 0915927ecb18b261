// Ingress-aggregator unit testbench, paths relative to the repository root.
rtl/pkg/ita_pkg.sv
-f rtl/common.f
-f rtl/ingress/ingress.f
dv/ingress/ita_ingress_tb.sv
dv/env/ita_tb_exit.c
