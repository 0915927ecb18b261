// ita_buffer_own_chk_bind: binds the cell-ownership and bank-choice checker into every
// ita_buffer_manager of the simulation, on the manager's free-list pop and push signals, its
// blocked banks and its per-bank free counts (buffer manager chapter, "Free lists" and "Bank
// choice rule"), and on its record, reference-set and done ports for packet life. The
// manager of this release has no release port: that input is tied off here.
module ita_buffer_own_chk_bind;
endmodule

bind ita_buffer_manager ita_buffer_own_chk #(
    .NUM_CELLS (NUM_CELLS),
    .ROW_W     (ROW_W),
    .FREE_CNT_W(FREE_CNT_W)
) u_tb_own_chk (
    .clk        (i_clk),
    .rst_n      (i_rst_n),
    .pop        (fl_pop),
    .pop_row0   (fl_row[0]),
    .pop_row1   (fl_row[1]),
    .row_shown  (fl_valid),
    .blocked    (blocked),
    .push       (push_valid),
    .push_cell  (push_cell),
    .free_count0(fl_count[0]),
    .free_count1(fl_count[1]),
    .stored     (o_pkt_valid && i_pkt_ready),
    .pkt        (o_pkt),
    .refset_take(i_refset_valid && o_refset_ready),
    .refset     (i_refset),
    .done       (i_done_valid),
    .done_pkt   (i_done),
    .rel        (1'b0),
    .rel_pkt    ('0)
);
