// ita_tb_binds: binds the passive probes into the units whose interfaces the specification
// names (interfaces chapter): the parser's bus input and result output, the exact-match
// request, the resolver's decision output, the queue manager's non-empty flags, cell counts,
// enqueue events and dequeue interface, the replicator's hand-off and copy ports, the egress
// dispatcher's pause inputs and dequeue requests. Port names as given there; the probes drive
// nothing.
`timescale 1ps / 1ps
module ita_tb_binds;
endmodule

bind ita_parser ita_parser_probe #(
    .CW(CW)
) u_tb_parser_probe (
    .clk         (i_clk),
    .rst_n       (i_rst_n),
    .bus_valid   (i_bus_valid),
    .bus_ready   (o_bus_ready),
    .bus_data    (i_bus_data),
    .bus_side    (i_bus_side),
    .result_valid(o_result_valid),
    .result_ready(i_result_ready),
    .result      (o_result)
);

// Data FIFO writes of every ingress port against its stream, and its overflow drops against
// the FIFOs' readiness (ingress aggregator chapter).
bind ita_ingress_port ita_ingress_words_check #(
    .HAS_HDR(IS_CPU),
    .BEATS  (BEATS_PER_WORD)
) u_tb_words_check (
    .clk          (i_clk),
    .rst_n        (i_rst_n),
    .tvalid       (i_tvalid),
    .tready       (o_tready),
    .tlast        (i_tlast),
    .wr_valid     (o_wr_valid),
    .wr_ready     (i_wr_ready),
    .desc_ready   (i_desc_ready),
    .fifo_in_reset(fifo_in_reset),
    .wr_drop      (o_wr_drop),
    .reason       (reason)
);

bind ita_exact_match ita_em_probe u_tb_em_probe (
    .clk      (i_clk),
    .rst_n    (i_rst_n),
    .req_valid(i_req_valid),
    .req      (i_req),
    .rsp_valid(o_rsp_valid),
    .rsp      (o_rsp)
);

// The exact-match table writes (row deposits and CAM writes) for the read-after-write check.
bind ita_exact_match ita_em_write_probe #(
    .SUBS($bits(dep_valid))
) u_tb_em_write_probe (
    .clk      (i_clk),
    .rst_n    (i_rst_n),
    .dep_valid(dep_valid),
    .cam_write(cam_wr_valid)
);

bind ita_action_resolver ita_resolver_probe u_tb_resolver_probe (
    .clk      (i_clk),
    .rst_n    (i_rst_n),
    .dec_valid(o_dec_valid),
    .dec_ready(i_dec_ready),
    .dec      (o_dec)
);

// Ternary ACL result at the resolver (ACL chapter).
bind ita_action_resolver ita_acl_probe u_tb_acl_probe (
    .clk        (i_clk),
    .rst_n      (i_rst_n),
    .parse_valid(i_parse_valid),
    .parse_ready(o_parse_ready),
    .acl_valid  (i_acl_valid),
    .acl        (i_acl)
);

bind ita_queue_manager ita_queue_probe #(
    .NQ   (ita_pkg::ita_num_queues(CFG)),
    .QPP  (CFG.queues_per_port),
    .OCC_W(OCC_W)
) u_tb_queue_probe (
    .clk       (i_clk),
    .rst_n     (i_rst_n),
    .q_nonempty(o_q_nonempty),
    .q_cells   (o_q_cells),
    .cd_free   (32'(u_copy_free.free_total)),
    .free_cells(32'(i_free_cells))
);

// Queue manager: every copy's enqueue timestamp against the cycle of its enqueue event.
bind ita_queue_manager ita_copy_ts_check #(
    .NQ(ita_pkg::ita_num_queues(CFG))
) u_tb_copy_ts_check (
    .clk      (i_clk),
    .rst_n    (i_rst_n),
    .evt_enq  (o_evt_enq),
    .evt_drop (o_evt_drop),
    .deq_valid(o_deq_valid),
    .deq      (o_deq)
);

// Every admission outcome against the admission rule (admission chapter): the tap of J's
// outcomes, the A-stage loads, the D1 discharges, the stored records (cells of a head cell),
// the registers and the buffer manager's free-cell count.
bind ita_queue_manager ita_adm_check #(
    .CFG(CFG)
) u_tb_adm_check (
    .clk       (i_clk),
    .rst_n     (i_rst_n),
    .cfg       (i_adm_cfg),
    .free_cells(32'(i_free_cells)),
    .pkt_valid (i_pkt_valid),
    .pkt_ready (o_pkt_ready),
    .pkt       (i_pkt),
    .a_load    (a_load),
    .dis_valid (dis_valid),
    .dis_qid   (32'(dis_qid)),
    .dis_cells (32'(dis_cells)),
    .dis_copy  (dis_copy),
    .trace     (o_trace_adm),
    .cw_apply  (u_admit.cw_apply),
    .cw_qid    (32'(u_admit.cw_qid_r)),
    .cw_cells  (32'(u_admit.cw_cells_r))
);

// Copy descriptors in use (the end-of-test leak check of ita_env).
bind ita_queue_desc_free ita_desc_probe u_tb_desc_probe (
    .clk      (i_clk),
    .rst_n    (i_rst_n),
    .alloc    (i_alloc),
    .free_desc(i_free)
);

// Multicast replicator: hand-offs and copies (multicast replicator chapter, "Ports").
bind ita_replicator ita_rep_probe u_tb_rep_probe (
    .clk      (i_clk),
    .rst_n    (i_rst_n),
    .rep_valid(i_rep_valid),
    .rep_ready(o_rep_ready),
    .rep      (i_rep),
    .cpy_valid(o_cpy_valid),
    .cpy_ready(i_cpy_ready),
    .cpy      (o_cpy)
);

// Observability unit inputs (observability chapter): the queue manager's decision, stored-packet,
// occupancy and dequeue ports, and the start words on the core bus.
bind ita_queue_manager ita_obs_qm_probe #(
    .NQ     (NQ),
    .OCC_W  (OCC_W),
    .BYTES_W(BYTES_W)
) u_tb_obs_qm_probe (
    .clk      (i_clk),
    .rst_n    (i_rst_n),
    .q_cells  (o_q_cells),
    .q_bytes  (o_q_bytes),
    .deq_valid(o_deq_valid),
    .deq      (o_deq),
    .dec_valid(i_dec_valid),
    .dec_ready(o_dec_ready),
    .dec      (i_dec),
    .pkt_valid(i_pkt_valid),
    .pkt_ready(o_pkt_ready),
    .pkt      (i_pkt)
);

bind ita_parser ita_obs_bus_probe u_tb_obs_bus_probe (
    .clk      (i_clk),
    .rst_n    (i_rst_n),
    .bus_valid(i_bus_valid),
    .bus_ready(o_bus_ready),
    .bus_side (i_bus_side)
);

bind ita_observe ita_obs_evt_probe u_tb_obs_evt_probe (
    .clk      (i_clk),
    .rst_n    (i_rst_n),
    .evt_rx   (i_evt_rx),
    .evt_idrop(i_evt_idrop),
    .evt_drop (i_evt_drop),
    .evt_enq  (i_evt_enq),
    .evt_deq  (i_evt_deq),
    .evt_tx   (i_evt_tx),
    .snap_go  (i_snap_go)
);

bind ita_queue_manager ita_sched_probe #(
    .NQ    (ita_pkg::ita_num_queues(CFG)),
    .PKTS_W(PKTS_W)
) u_tb_sched_probe (
    .clk         (i_clk),
    .rst_n       (i_rst_n),
    .q_nonempty  (o_q_nonempty),
    .q_pkts      (o_q_pkts),
    .q_head      (u_lists.head_r),
    .deq_req     (i_deq_valid),
    .deq_req_qid (i_deq_qid),
    .deq_rsp     (o_deq_valid),
    .deq_rsp_desc(o_deq),
    .evt_enq     (o_evt_enq)
);

// Pause at the dequeue: no dequeue request for a port paused longer than the crossing's lag.
bind ita_egress_dispatcher ita_pause_probe #(
    .NA (NA),
    .QPP(CFG.queues_per_port)
) u_tb_pause_probe (
    .clk      (i_core_clk),
    .rst_n    (i_core_rst_n),
    .pause    (i_tx_pause),
    .deq_valid(o_deq_valid),
    .deq_qid  (o_deq_qid)
);

// Packet editor slots: every slot and the extra slots among them (vlan_bridging's slot count).
bind ita_editor ita_edit_slot_probe u_tb_edit_slot_probe (
    .clk       (i_clk),
    .rst_n     (i_rst_n),
    .slot_valid(i_slot_valid),
    .slot      (i_slot)
);
bind ita_egress_dispatcher ita_egress_deq_probe #(
    .QPP(CFG.queues_per_port)
) u_tb_egress_deq_probe (
    .clk      (i_core_clk),
    .rst_n    (i_core_rst_n),
    .deq_valid(i_deq_valid),
    .deq_qid  (i_deq.qid)
);
bind ita_edit_out ita_edit_tail_probe #(
    .NA(NA)
) u_tb_edit_tail_probe (
    .clk        (i_clk),
    .rst_n      (i_rst_n),
    .tail_here  (tout_here),
    .discarding (disc_r),
    .fifo_in_rst(i_fifo_in_reset),
    .fifo_write (o_fifo_write)
);
