// ita_rep_pkg: sizes and records of the multicast replicator: the group table entry, the
// replication-list node, the copy slot of a gather buffer, and the functions that size the
// tables from a configuration. Layouts are the TBL_MCAST and TBL_MCAST_LIST data bits.
// No logic, no latency, no handshake.
package ita_rep_pkg;

  localparam int unsigned REP_NODE_IDX_W = 14;  // list node index (9,216 nodes in Edge-switch)
  localparam int unsigned REP_COUNT_W = 4;  // nodes of one group, 0 to NA

  // Group table entry (TBL_MCAST data bits 18:0).
  typedef struct packed {
    logic                      prune_ingress;  // 18: no copy for a node on the ingress port
    logic [REP_COUNT_W-1:0]    count;          // 17:14 nodes of the group (0: empty)
    logic [REP_NODE_IDX_W-1:0] base;           // 13:0 first node
  } ita_rep_group_t;

  // Replication-list node (TBL_MCAST_LIST data bits 18:0).
  typedef struct packed {
    logic [ita_pkg::EDIT_IDX_W-1:0] edit_idx;  // 18:7 the copy's edit index
    ita_pkg::ita_queue_t            queue_id;  // 6:4 queue within the port
    ita_pkg::ita_port_t             port;      // 3:0 egress port, CPU port included
  } ita_rep_node_t;

  localparam int unsigned REP_GROUP_W = $bits(ita_rep_group_t);
  localparam int unsigned REP_NODE_W = $bits(ita_rep_node_t);

  // One copy of a gather buffer, before it becomes an ita_copy_req_t.
  typedef struct packed {
    logic                           valid;
    ita_pkg::ita_qid_t              qid;
    logic [ita_pkg::EDIT_IDX_W-1:0] edit_idx;
    logic                           mirror;
  } ita_rep_slot_t;

  // The stored packet's fields that every copy carries.
  typedef struct packed {
    ita_pkg::ita_cell_ptr_t         head_cell;
    logic [ita_pkg::CELL_CNT_W-1:0] cell_count;
    ita_pkg::ita_len_t              frame_len;
    ita_pkg::ita_port_t             src_port;
  } ita_rep_pkt_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned ita_rep_groups(ita_pkg::ita_cfg_t cfg);
    return cfg.mcast_groups;
  endfunction

  // List nodes: one per port and group (every group can hold every MAC port and the CPU port
  // at once), at least 64.
  function automatic int unsigned ita_rep_list_nodes(ita_pkg::ita_cfg_t cfg);
    int unsigned nodes;
    nodes = cfg.mcast_groups * ita_pkg::ita_num_all_ports(cfg);
    return (nodes > 64) ? nodes : 64;
  endfunction

  // Most nodes of one group: one per port (the buffer manager's reference limit is one more,
  // for the mirror copy).
  function automatic int unsigned ita_rep_max_nodes(ita_pkg::ita_cfg_t cfg);
    return ita_pkg::ita_num_all_ports(cfg);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
