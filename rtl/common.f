rtl/common/ita_ram_pkg.sv
rtl/common/ita_sync_2ff.sv
rtl/common/ita_cdc_bus.sv
rtl/common/ita_reset_sync.sv
rtl/common/ita_pipe_reg.sv
rtl/common/ita_skid_buffer.sv
rtl/common/ita_ram_1p_macro.sv
rtl/common/ita_ram_1r1w_macro.sv
rtl/common/ita_ram_1p.sv
rtl/common/ita_ram_1r1w.sv
rtl/common/ita_fifo_sync.sv
rtl/common/ita_async_fifo.sv
rtl/common/ita_onehot_to_idx.sv
rtl/common/ita_rr_pick.sv
rtl/common/ita_rr_arbiter.sv
rtl/common/ita_credit_counter.sv
rtl/common/ita_clock_gate.sv
