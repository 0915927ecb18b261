rtl/egress/ita_egress_scheduler.sv
rtl/egress/ita_egress_reader.sv
rtl/egress/ita_egress_port_tx.sv
rtl/egress/ita_egress_dispatcher.sv
