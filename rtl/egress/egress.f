rtl/egress/ita_sched_pkg.sv
rtl/egress/ita_sched_bucket.sv
rtl/egress/ita_sched_port.sv
rtl/egress/ita_sched_tbl.sv
rtl/egress/ita_egress_scheduler.sv
rtl/egress/ita_egress_credit.sv
rtl/egress/ita_egress_reader.sv
rtl/egress/ita_edit_pkg.sv
rtl/egress/ita_edit_rec.sv
rtl/egress/ita_edit_inplace.sv
rtl/egress/ita_edit_shift.sv
rtl/egress/ita_edit_overlay.sv
rtl/egress/ita_edit_out.sv
rtl/egress/ita_editor.sv
rtl/egress/ita_egress_port_tx.sv
rtl/egress/ita_egress_dispatcher.sv
