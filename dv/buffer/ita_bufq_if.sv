// ita_bufq_if: the signals of the chained buffer and queue managers as the testbench sees
// them: the core bus into the buffer manager (the parser's pass-through), the decisions into
// the queue manager (the action resolver), the stored records, reference sets and releases
// between the two units (observed only), the replicator ports of the queue manager, the
// admission registers, the dequeue port and the cell-read and done ports (the egress
// dispatcher), occupancy and events. Widths are those of the largest configuration; the
// testbench connects the low bits of the configuration in use.
interface ita_bufq_if (
    input logic clk  // core clock
);
  import ita_pkg::*;

  logic                              rst_n;
  // Core bus (driven by the testbench).
  logic                              bus_valid;
  logic                              bus_ready;
  logic             [         511:0] bus_data;
  ita_bus_side_t                     bus_side;
  // Decisions (driven by the testbench).
  logic                              dec_valid;
  logic                              dec_ready;
  ita_decision_t                     dec;
  // Between the units (observed).
  logic                              pkt_valid;
  logic                              pkt_ready;
  ita_pkt_stored_t                   pkt;
  logic                              refset_valid;
  logic                              refset_ready;
  ita_refset_t                       refset;
  logic                              rel_valid;
  logic                              rel_ready;
  ita_tx_done_t                      rel;
  // Multicast replicator ports of the queue manager (the testbench plays the replicator).
  logic                              rep_valid;
  logic                              rep_ready;
  ita_rep_req_t                      rep;
  logic                              cpy_valid;
  logic                              cpy_ready;
  ita_copy_req_t                     cpy;
  // Admission registers (driven by the testbench) and occupancy.
  ita_adm_cfg_t                      adm_cfg;
  logic             [CELL_PTR_W+3:0] adm_used;
  // Queues and dequeue (request driven by the testbench).
  logic             [          71:0] q_nonempty;
  logic                              deq_req_valid;
  ita_qid_t                          deq_req_qid;
  logic                              deq_valid;
  ita_deq_desc_t                     deq;
  // Cell reads and dones (requests and dones driven by the testbench).
  logic                              rd_valid;
  logic                              rd_ready;
  ita_cell_rd_req_t                  rd_req;
  logic                              rd_rsp_valid;
  logic             [         511:0] rd_rsp_data;
  ita_cell_rd_rsp_t                  rd_rsp;
  logic                              done_valid;
  ita_tx_done_t                      done;
  // Status and events.
  logic             [  CELL_PTR_W:0] free_cells;
  logic             [          31:0] wr_stalls;
  ita_stat_evt_t                     evt_drop;
  ita_stat_evt_t                     evt_enq;
  ita_stat_evt_t                     evt_deq;

  // The testbench's classes sample at the clock edge and drive one time unit after it.
  clocking cb @(posedge clk);
    default input #1step output #1;
    input rst_n, bus_ready, dec_ready, pkt_valid, pkt_ready, pkt, refset_valid, refset_ready;
    input refset, q_nonempty, deq_valid, deq, rd_ready, rd_rsp_valid, rd_rsp_data, rd_rsp;
    input free_cells, evt_drop, evt_enq, evt_deq, rel_valid, rel, rep_valid, rep, cpy_ready;
    input adm_used, rel_ready, wr_stalls;
    output bus_valid, bus_data, bus_side, dec_valid, dec, deq_req_valid, deq_req_qid;
    output rd_valid, rd_req, done_valid, done, rep_ready, cpy_valid, cpy;
  endclocking
endinterface
