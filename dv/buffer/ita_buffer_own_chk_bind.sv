// ita_buffer_own_chk_bind: binds the cell-ownership, bank-choice and packet-life checker into
// every ita_buffer_manager of the simulation, on the observation points the buffer manager
// chapter names ("Assertions"): an allocation is ita_buffer_alloc's o_fl_pop[b] with the row
// i_fl_row[b], a return ita_buffer_walker's o_push_valid with o_push_cell or a table return
// pushed by a free list (its o_ret_push with o_ret_row, in the manager fl_ret_*), the free rows the
// manager's o_bank_free, and the packet events the manager's own ports; the bank choice also
// reads the allocator's i_blocked and i_fl_valid.
module ita_buffer_own_chk_bind;
endmodule

bind ita_buffer_manager ita_buffer_own_chk #(
    .NUM_CELLS (NUM_CELLS),
    .ROW_W     (ROW_W),
    .FREE_CNT_W(FREE_CNT_W)
) u_tb_own_chk (
    .clk        (i_clk),
    .rst_n      (i_rst_n),
    .pop        (u_alloc.o_fl_pop),
    .pop_row0   (u_alloc.i_fl_row[0]),
    .pop_row1   (u_alloc.i_fl_row[1]),
    .row_shown  (u_alloc.i_fl_valid),
    .blocked    (u_alloc.i_blocked),
    .push       (u_walker.o_push_valid),
    .push_cell  (u_walker.o_push_cell),
    .ret_push   (fl_ret_push),
    .ret_row0   (fl_ret_row[0]),
    .ret_row1   (fl_ret_row[1]),
    .free_count0(o_bank_free[0]),
    .free_count1(o_bank_free[1]),
    .stored     (o_pkt_valid && i_pkt_ready),
    .pkt        (o_pkt),
    .refset_take(i_refset_valid && o_refset_ready),
    .refset     (i_refset),
    .done       (i_done_valid),
    .done_pkt   (i_done),
    .rel        (i_rel_valid && o_rel_ready),
    .rel_pkt    (i_rel)
);
