rtl/ingress/ita_ingress_pkg.sv
rtl/ingress/ita_ingress_port.sv
rtl/ingress/ita_ingress_sched.sv
rtl/ingress/ita_ingress_pack.sv
rtl/ingress/ita_ingress_drop_count.sv
rtl/ingress/ita_ingress_drop_merge.sv
rtl/ingress/ita_ingress_aggregator.sv
