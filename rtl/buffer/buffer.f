rtl/buffer/ita_buffer_pkg.sv
rtl/buffer/ita_buffer_free_list.sv
rtl/buffer/ita_buffer_realign.sv
rtl/buffer/ita_buffer_alloc.sv
rtl/buffer/ita_buffer_refcount.sv
rtl/buffer/ita_buffer_rel_jobs.sv
rtl/buffer/ita_buffer_walker.sv
rtl/buffer/ita_buffer_tbl.sv
rtl/buffer/ita_buffer_manager.sv
