// ita_queue_pkg: records passed between the queue manager's stages (ita_queue_join,
// ita_queue_manager, ita_queue_refset). Widths are those of ita_pkg (sized for Edge-switch);
// Lab-min leaves the upper bits constant.
package ita_queue_pkg;
  import ita_pkg::*;

  // The J record: one joined pair or one copy from the replicator, with what J needs of it.
  typedef struct packed {
    logic copy;  // a copy from the replicator (else a pair)
    ita_pkt_tag_t tag;  // pair: the bus packet tag
    logic aborted;  // pair: the stored packet was aborted
    logic dec_drop;  // pair: the decision drops it
    logic mcast;  // pair: hand it to the replicator
    logic rep_group;  // pair: the hand-off names a group
    logic rep_flood;  // pair: the hand-off floods
    logic [MAX_PORTS:0] rep_flood_ports;  // pair: the flood domain
    logic rep_mirror;  // pair: the hand-off adds a mirror copy
    ita_port_t rep_mirror_port;
    logic free_pkt;  // copy: first request with no copy, frees the packet
    logic first;  // copy: carries the packet's reference set
    logic [PORT_W:0] copies;
    logic has_qid;  // a queue was chosen (counted in drop events)
    ita_qid_t qid;
    ita_cell_ptr_t head_cell;
    logic [CELL_CNT_W-1:0] cells;
    ita_len_t frame_len;
    ita_port_t src_port;
    ita_drop_reason_e reason;  // abort or decision drop reason
    ita_pkt_info_t info;
    ita_copy_info_t copy_info;
    logic [MCAST_GROUP_W-1:0] group;
  } ita_qm_jrec_t;

  // An entry of the reference-set FIFO: a reference set to send and the enqueue or release
  // that waits for it (either may be absent).
  typedef struct packed {
    logic                  has_refset;
    ita_refset_t           refset;
    logic                  enq;
    logic                  rel;
    ita_qid_t              qid;
    ita_entry_t            entry;
    ita_cell_ptr_t         head_cell;
    logic [CELL_CNT_W-1:0] cells;
    ita_copy_info_t        copy_info;
    ita_len_t              frame_len;
  } ita_qm_rs_entry_t;

  // TBL_QUEUE pointer view (index QPTR_INDEX_BASE + queue), read and written: the first and
  // second positions and the tail (queue manager chapter, "Table access").
  localparam int unsigned QPTR_INDEX_BASE = 256;
  typedef struct packed {
    ita_entry_t tail;
    logic       nxt_ok;
    ita_qlink_t nxt;
    ita_qlink_t head;
  } ita_qm_qptr_t;
endpackage
