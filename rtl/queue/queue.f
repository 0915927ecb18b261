rtl/queue/ita_queue_pkg.sv
rtl/queue/ita_queue_desc_free.sv
rtl/queue/ita_queue_bytes.sv
rtl/queue/ita_queue_admit.sv
rtl/queue/ita_queue_adm_regs.sv
rtl/queue/ita_queue_lists.sv
rtl/queue/ita_queue_tbl.sv
rtl/queue/ita_queue_join.sv
rtl/queue/ita_queue_refset.sv
rtl/queue/ita_queue_flush.sv
rtl/queue/ita_queue_manager.sv
