// ita_switch_top: Itasca-ESW, an N-port shared-buffer Ethernet switch pipeline.
// CONFIG selects a shipped configuration (Edge-switch: 8 x 25G ports, 512-bit core;
// Lab-min: 4 ports, 128-bit core). MAC-client and CPU streams are 64-bit AXI4-Stream in their
// own clocks; the core runs in i_core_clk; the AXI4-Lite slave and o_irq are in i_ctrl_clk.
// Every reset input may assert asynchronously and is synchronized here, once per domain.
// Handshakes: MAC ingress is never stalled (o_rx_tready is high out of reset; overflow drops
// and counts); CPU inject is back-pressured; egress streams honour tready and, at frame
// boundaries, pause. Latency and throughput budgets: doc/architecture.rst.
module ita_switch_top #(
    parameter  ita_pkg::ita_config_e CONFIG = ita_pkg::ITA_CONFIG_EDGE_SWITCH,
    localparam ita_pkg::ita_cfg_t    CFG    = ita_pkg::ita_cfg_get(CONFIG),
    localparam int unsigned          NP     = CFG.num_ports
) (
    // Clocks and resets
    input logic          i_core_clk,    // core clock, 625 MHz
    input logic          i_core_rst_n,  // core reset, active low
    input logic          i_ctrl_clk,    // control clock, 200 MHz
    input logic          i_ctrl_rst_n,  // control reset, active low
    input logic [NP-1:0] i_port_clk,    // MAC port clocks, 390.625 MHz
    input logic [NP-1:0] i_port_rst_n,  // MAC port resets, active low
    input logic          i_cpu_clk,     // CPU stream clock
    input logic          i_cpu_rst_n,   // CPU stream reset, active low

    // MAC ingress streams (port clock each)
    input  logic [NP-1:0][63:0] i_rx_tdata,   // frame data, byte 0 in bits 7:0
    input  logic [NP-1:0][ 7:0] i_rx_tkeep,   // byte enables, contiguous from byte 0
    input  logic [NP-1:0]       i_rx_tlast,   // last beat of a frame
    input  logic [NP-1:0]       i_rx_tuser,   // frame error, sampled on the last beat
    input  logic [NP-1:0]       i_rx_tvalid,  // beat valid
    output logic [NP-1:0]       o_rx_tready,  // high out of reset

    // MAC egress streams (port clock each)
    output logic [NP-1:0][63:0] o_tx_tdata,   // frame data
    output logic [NP-1:0][ 7:0] o_tx_tkeep,   // byte enables
    output logic [NP-1:0]       o_tx_tlast,   // last beat of a frame
    output logic [NP-1:0]       o_tx_tvalid,  // beat valid
    input  logic [NP-1:0]       i_tx_tready,  // MAC accepts the beat
    input  logic [NP-1:0]       i_tx_pause,   // pause, effective at a frame boundary

    // CPU inject stream (CPU clock); every frame starts with an ita_inject_hdr_t beat
    input  logic [63:0] i_cpu_rx_tdata,   // frame data
    input  logic [ 7:0] i_cpu_rx_tkeep,   // byte enables
    input  logic        i_cpu_rx_tlast,   // last beat of a frame
    input  logic        i_cpu_rx_tvalid,  // beat valid
    output logic        o_cpu_rx_tready,  // back-pressure to the CPU

    // CPU trap stream (CPU clock); every frame starts with an ita_trap_hdr_t beat
    output logic [63:0] o_cpu_tx_tdata,   // frame data
    output logic [ 7:0] o_cpu_tx_tkeep,   // byte enables
    output logic        o_cpu_tx_tlast,   // last beat of a frame
    output logic        o_cpu_tx_tvalid,  // beat valid
    input  logic        i_cpu_tx_tready,  // CPU accepts the beat

    // AXI4-Lite control slave (control clock)
    input  logic [15:0] i_axil_awaddr,   // write address
    input  logic [ 2:0] i_axil_awprot,   // write protection (ignored)
    input  logic        i_axil_awvalid,  // write address valid
    output logic        o_axil_awready,  // write address ready
    input  logic [31:0] i_axil_wdata,    // write data
    input  logic [ 3:0] i_axil_wstrb,    // write byte strobes
    input  logic        i_axil_wvalid,   // write data valid
    output logic        o_axil_wready,   // write data ready
    output logic [ 1:0] o_axil_bresp,    // write response
    output logic        o_axil_bvalid,   // write response valid
    input  logic        i_axil_bready,   // write response ready
    input  logic [15:0] i_axil_araddr,   // read address
    input  logic [ 2:0] i_axil_arprot,   // read protection (ignored)
    input  logic        i_axil_arvalid,  // read address valid
    output logic        o_axil_arready,  // read address ready
    output logic [31:0] o_axil_rdata,    // read data
    output logic [ 1:0] o_axil_rresp,    // read response
    output logic        o_axil_rvalid,   // read data valid
    input  logic        i_axil_rready,   // read data ready

    // Interrupt (control clock)
    output logic o_irq  // level, any enabled status bit set
);

  import ita_pkg::*;
  import ita_ctrl_pkg::ita_tbl_rsp_own_t;
  import ita_lpm_pkg::ita_lpm_req_t;
  import ita_lpm_pkg::ita_lpm_rsp_t;
  import ita_acl_pkg::ita_acl_cfg_t;
  import ita_acl_pkg::ita_acl_status_t;
  import ita_acl_pkg::ita_acl_result_t;

  localparam int unsigned NA = ita_num_all_ports(CFG);
  localparam int unsigned CW = ita_core_bits(CFG);
  localparam int unsigned NQ = ita_num_queues(CFG);
  localparam int unsigned QM_PKTS_W = $clog2(ita_num_cells(CFG) + ita_num_copy_descs(CFG) + 1);
  localparam int unsigned QM_BYTES_W = $clog2(CFG.buffer_bytes + 1);

  // ------------------------------------------------------------------------------------------
  // Resets: one synchronized reset per domain
  // ------------------------------------------------------------------------------------------

  logic          core_rst_n;
  logic          ctrl_rst_n;
  logic [NA-1:0] all_port_clk;
  logic [NA-1:0] all_port_rst_in_n;
  logic [NA-1:0] all_port_rst_n;

  assign all_port_clk      = {i_cpu_clk, i_port_clk};
  assign all_port_rst_in_n = {i_cpu_rst_n, i_port_rst_n};

  ita_reset_sync u_core_reset_sync (
      .i_clk  (i_core_clk),
      .i_rst_n(i_core_rst_n),
      .o_rst_n(core_rst_n)
  );

  ita_reset_sync u_ctrl_reset_sync (
      .i_clk  (i_ctrl_clk),
      .i_rst_n(i_ctrl_rst_n),
      .o_rst_n(ctrl_rst_n)
  );

  for (genvar port = 0; port < NA; port++) begin : g_port_reset
    ita_reset_sync u_port_reset_sync (
        .i_clk  (all_port_clk[port]),
        .i_rst_n(all_port_rst_in_n[port]),
        .o_rst_n(all_port_rst_n[port])
    );
  end

  // ------------------------------------------------------------------------------------------
  // Port arrays: MAC ports 0..NP-1 and the CPU port NP
  // ------------------------------------------------------------------------------------------

  logic [NA-1:0][63:0] rx_tdata;
  logic [NA-1:0][ 7:0] rx_tkeep;
  logic [NA-1:0]       rx_tlast;
  logic [NA-1:0]       rx_tuser;
  logic [NA-1:0]       rx_tvalid;
  logic [NA-1:0]       rx_tready;
  logic [NA-1:0][63:0] tx_tdata;
  logic [NA-1:0][ 7:0] tx_tkeep;
  logic [NA-1:0]       tx_tlast;
  logic [NA-1:0]       tx_tvalid;
  logic [NA-1:0]       tx_tready;
  logic [NA-1:0]       tx_pause;

  assign rx_tdata        = {i_cpu_rx_tdata, i_rx_tdata};
  assign rx_tkeep        = {i_cpu_rx_tkeep, i_rx_tkeep};
  assign rx_tlast        = {i_cpu_rx_tlast, i_rx_tlast};
  // The CPU stream has no error bit: a frame from software is never marked bad.
  assign rx_tuser        = {1'b0, i_rx_tuser};
  assign rx_tvalid       = {i_cpu_rx_tvalid, i_rx_tvalid};
  assign o_rx_tready     = rx_tready[NP-1:0];
  assign o_cpu_rx_tready = rx_tready[NP];

  assign o_tx_tdata      = tx_tdata[NP-1:0];
  assign o_tx_tkeep      = tx_tkeep[NP-1:0];
  assign o_tx_tlast      = tx_tlast[NP-1:0];
  assign o_tx_tvalid     = tx_tvalid[NP-1:0];
  assign o_cpu_tx_tdata  = tx_tdata[NP];
  assign o_cpu_tx_tkeep  = tx_tkeep[NP];
  assign o_cpu_tx_tlast  = tx_tlast[NP];
  assign o_cpu_tx_tvalid = tx_tvalid[NP];
  assign tx_tready       = {i_cpu_tx_tready, i_tx_tready};
  // The CPU trap stream has no pause input: software back-pressures with tready.
  assign tx_pause        = {1'b0, i_tx_pause};

  // ------------------------------------------------------------------------------------------
  // Core-clock interconnect
  // ------------------------------------------------------------------------------------------

  // Core packet bus: aggregator to parser, parser pass-through to the buffer manager
  logic agg_bus_valid;
  logic agg_bus_ready;
  logic [CW-1:0] agg_bus_data;
  ita_bus_side_t agg_bus_side;
  logic prs_bus_valid;
  logic prs_bus_ready;
  logic [CW-1:0] prs_bus_data;
  ita_bus_side_t prs_bus_side;

  // Parse results, lookups, decisions
  logic parse_valid;
  logic parse_ready;
  ita_parse_result_t parse_result;
  logic [1:0] parse_evt;  // counted flags of a parse result
  logic em_req_valid;
  ita_em_req_t em_req;
  logic em_rsp_valid;
  ita_em_rsp_t em_rsp;
  logic learn_valid;
  ita_learn_req_t learn_req;
  logic hit_set_valid;  // source hit-bit commit
  logic [MAC_INDEX_W-1:0] hit_set_index;
  ita_age_cfg_t age_cfg;
  ita_learn_stats_t learn_stats;
  logic learn_lost;
  logic dec_valid;
  logic dec_ready;
  ita_decision_t decision;

  // Buffer and queues
  logic pkt_valid;
  logic pkt_ready;
  ita_pkt_stored_t pkt_stored;
  logic refset_valid;
  logic refset_ready;
  ita_refset_t refset;
  logic done_valid;
  ita_tx_done_t tx_done;
  logic rd_valid;
  logic rd_ready;
  ita_cell_rd_req_t rd_req;
  logic rd_rsp_valid;
  logic [CW-1:0] rd_rsp_data;
  ita_cell_rd_rsp_t rd_rsp;
  logic [NQ-1:0] q_nonempty;
  logic deq_req_valid;
  ita_qid_t deq_req_qid;
  logic deq_valid;
  ita_deq_desc_t deq_desc;
  logic [CELL_PTR_W:0] free_cells;

  // Configuration, table access, events
  ita_port_cfg_t [NA-1:0] port_cfg;
  ita_miss_policy_e miss_policy;
  ita_adm_cfg_t adm_cfg;
  logic [CELL_PTR_W+3:0] adm_used;
  logic [CELL_PTR_W+3:0] adm_cpu_used;
  ita_tbl_req_t tbl_req;
  ita_tbl_rsp_own_t tbl_rsp_own;  // by owner (ita_tbl_owner_e)
  ita_tbl_rsp_t tbl_rsp_em;
  ita_tbl_rsp_t tbl_rsp_bm;
  ita_tbl_rsp_t tbl_rsp_qm;
  ita_tbl_rsp_t tbl_rsp_stats;  // observability unit
  ita_tbl_rsp_t tbl_rsp_egress;
  ita_tbl_rsp_t tbl_rsp_lpm;
  ita_tbl_rsp_t tbl_rsp_nh;
  ita_tbl_rsp_t tbl_rsp_rep;
  ita_tbl_rsp_t tbl_rsp_acl;
  ita_acl_cfg_t acl_cfg;
  ita_acl_status_t acl_status;
  logic acl_res_valid;
  ita_acl_result_t acl_res;
  logic acl_hit_valid;  // rule hit commit
  logic [ita_acl_pkg::ACL_RULE_W-1:0] acl_hit_rule;
  ita_len_t acl_hit_bytes;
  ita_mcast_cfg_t mcast_cfg;
  logic mcast_ready;
  ita_mac_t [NA-1:0] router_mac;
  ita_l3_cfg_t l3_cfg;
  logic [2:0] l3_ready;
  logic lpm_req_valid;
  ita_lpm_req_t lpm_req;
  logic lpm_rsp_valid;
  ita_lpm_rsp_t lpm_rsp;
  ita_sched_cfg_t sched_cfg;
  ita_edit_cfg_t edit_cfg;
  ita_vlan_cfg_t vlan_cfg;
  logic ed_vlan_rd;
  ita_vid_t ed_vlan_vid;
  ita_vlan_entry_t ed_vlan_entry;
  ita_tbl_rsp_t tbl_rsp_vlan;
  ita_lb_pkg::ita_hash_cfg_t hash_cfg;  // flow-hash registers
  ita_tbl_rsp_t tbl_rsp_ecmp;  // ECMP group and bucket tables
  logic ed_rd_valid;  // next-hop reads of the packet editor
  logic [NEXTHOP_W-1:0] ed_rd_index;
  ita_res_pkg::ita_nexthop_t ed_entry;
  logic insert_fail;
  logic snap_go;
  logic snap_clear;
  logic snap_done;
  ita_stat_evt_t evt_rx;
  ita_stat_evt_t evt_idrop;
  ita_stat_evt_t evt_drop;
  ita_stat_evt_t evt_enq;
  ita_stat_evt_t evt_deq;
  ita_stat_evt_t evt_tx;
  // Trace taps of the units to the packet tracer
  ita_trace_em_t trace_em;
  ita_trace_lpm_t trace_lpm;
  ita_trace_lb_t trace_lb;
  ita_trace_adm_t trace_adm;
  ita_trace_edit_t trace_edit;

  // ------------------------------------------------------------------------------------------
  // Ingress aggregator
  // ------------------------------------------------------------------------------------------

  ita_ingress_aggregator #(
      .CFG(CFG)
  ) u_ingress_aggregator (
      .i_core_clk  (i_core_clk),
      .i_core_rst_n(core_rst_n),
      .i_port_clk  (all_port_clk),
      .i_port_rst_n(all_port_rst_n),
      .i_rx_tdata  (rx_tdata),
      .i_rx_tkeep  (rx_tkeep),
      .i_rx_tlast  (rx_tlast),
      .i_rx_tuser  (rx_tuser),
      .i_rx_tvalid (rx_tvalid),
      .o_rx_tready (rx_tready),
      .o_bus_valid (agg_bus_valid),
      .i_bus_ready (agg_bus_ready),
      .o_bus_data  (agg_bus_data),
      .o_bus_side  (agg_bus_side),
      .o_evt_rx    (evt_rx),
      .o_evt_idrop (evt_idrop)
  );

  // ------------------------------------------------------------------------------------------
  // Header parser
  // ------------------------------------------------------------------------------------------

  ita_parser #(
      .CFG(CFG)
  ) u_parser (
      .i_clk         (i_core_clk),
      .i_rst_n       (core_rst_n),
      .i_bus_valid   (agg_bus_valid),
      .o_bus_ready   (agg_bus_ready),
      .i_bus_data    (agg_bus_data),
      .i_bus_side    (agg_bus_side),
      .o_bus_valid   (prs_bus_valid),
      .i_bus_ready   (prs_bus_ready),
      .o_bus_data    (prs_bus_data),
      .o_bus_side    (prs_bus_side),
      .o_result_valid(parse_valid),
      .i_result_ready(parse_ready),
      .o_result      (parse_result)
  );

  // Parse results past the parse depth and with a bad IPv4 checksum, counted by the control
  // unit (PARSE_DEPTH_COUNT, PARSE_CKSUM_COUNT).
  assign parse_evt = {2{parse_valid && parse_ready}}
                   & {parse_result.ipv4_cksum_bad, parse_result.depth_exceeded};

  // ------------------------------------------------------------------------------------------
  // Action resolver and exact-match engine
  // ------------------------------------------------------------------------------------------

  ita_action_resolver #(
      .CFG(CFG)
  ) u_action_resolver (
      .i_clk          (i_core_clk),
      .i_rst_n        (core_rst_n),
      .i_bus_take     (agg_bus_valid && agg_bus_ready),
      .i_bus_side     (agg_bus_side),
      .i_parse_valid  (parse_valid),
      .o_parse_ready  (parse_ready),
      .i_parse        (parse_result),
      .o_em_req_valid (em_req_valid),
      .o_em_req       (em_req),
      .i_em_rsp_valid (em_rsp_valid),
      .i_em_rsp       (em_rsp),
      .o_learn_valid  (learn_valid),
      .o_learn        (learn_req),
      .o_hit_set_valid(hit_set_valid),
      .o_hit_set_index(hit_set_index),
      .o_lpm_req_valid(lpm_req_valid),
      .o_lpm_req      (lpm_req),
      .i_lpm_rsp_valid(lpm_rsp_valid),
      .i_lpm_rsp      (lpm_rsp),
      .i_acl_valid    (acl_res_valid),
      .i_acl          (acl_res),
      .o_acl_hit_valid(acl_hit_valid),
      .o_acl_hit_rule (acl_hit_rule),
      .o_acl_hit_bytes(acl_hit_bytes),
      .i_port_cfg     (port_cfg),
      .i_miss_policy  (miss_policy),
      .i_mcast_cfg    (mcast_cfg),
      .i_router_mac   (router_mac),
      .i_l3_cfg       (l3_cfg),
      .i_vlan_cfg     (vlan_cfg),
      .i_hash_cfg     (hash_cfg),
      .i_tbl_req      (tbl_req),
      .o_tbl_rsp      (tbl_rsp_nh),
      .o_vlan_tbl_rsp (tbl_rsp_vlan),
      .o_ecmp_tbl_rsp (tbl_rsp_ecmp),
      .o_nh_ready     (l3_ready[2]),
      .i_ed_rd_valid  (ed_rd_valid),
      .i_ed_rd_index  (ed_rd_index),
      .o_ed_entry     (ed_entry),
      .i_ed_vlan_rd   (ed_vlan_rd),
      .i_ed_vlan_vid  (ed_vlan_vid),
      .o_ed_vlan_entry(ed_vlan_entry),
      .o_dec_valid    (dec_valid),
      .i_dec_ready    (dec_ready),
      .o_dec          (decision),
      .o_trace_em     (trace_em),
      .o_trace_lpm    (trace_lpm),
      .o_trace_lb     (trace_lb)
  );

  // Ternary ACL: looks up every parse result the resolver accepts, beside the exact-match and
  // prefix lookups; its result meets the resolver's bridged merge.
  ita_acl #(
      .CFG(CFG)
  ) u_acl (
      .i_clk      (i_core_clk),
      .i_rst_n    (core_rst_n),
      .i_valid    (parse_valid && parse_ready),
      .i_parse    (parse_result),
      .i_cfg      (acl_cfg),
      .i_port_cfg (port_cfg),
      .i_mcast_cfg(mcast_cfg),
      .o_status   (acl_status),
      .o_res_valid(acl_res_valid),
      .o_res      (acl_res),
      .i_hit_valid(acl_hit_valid),
      .i_hit_rule (acl_hit_rule),
      .i_hit_bytes(acl_hit_bytes),
      .i_tbl_req  (tbl_req),
      .o_tbl_rsp  (tbl_rsp_acl)
  );

  ita_exact_match #(
      .CFG(CFG)
  ) u_exact_match (
      .i_clk          (i_core_clk),
      .i_rst_n        (core_rst_n),
      .i_req_valid    (em_req_valid),
      .i_req          (em_req),
      .o_rsp_valid    (em_rsp_valid),
      .o_rsp          (em_rsp),
      .i_learn_valid  (learn_valid),
      .i_learn        (learn_req),
      .i_hit_set_valid(hit_set_valid),
      .i_hit_set_index(hit_set_index),
      .i_port_cfg     (port_cfg),
      .i_age_cfg      (age_cfg),
      .o_learn_stats  (learn_stats),
      .o_learn_lost   (learn_lost),
      .i_tbl_req      (tbl_req),
      .o_tbl_rsp      (tbl_rsp_em),
      .o_insert_fail  (insert_fail)
  );

  ita_lpm #(
      .CFG(CFG)
  ) u_lpm (
      .i_clk      (i_core_clk),
      .i_rst_n    (core_rst_n),
      .i_lkp_valid(lpm_req_valid),
      .i_lkp      (lpm_req),
      .o_rsp_valid(lpm_rsp_valid),
      .o_rsp      (lpm_rsp),
      .i_tbl_req  (tbl_req),
      .o_tbl_rsp  (tbl_rsp_lpm),
      .o_ready    (l3_ready[1:0])
  );

  // ------------------------------------------------------------------------------------------
  // Buffer manager and queue manager
  // ------------------------------------------------------------------------------------------

  // Releases without transmission: the queue manager's release port (copies refused at
  // admission) into the buffer manager, valid/ready. The write-stall and per-bank figures are
  // read through TBL_FREE_LIST.
  logic                                              rel_valid;
  logic                                              rel_ready;
  ita_tx_done_t                                      rel;
  logic         [                              31:0] bm_wr_stalls;
  logic         [$clog2(ita_num_cells(CFG)/2+1)-1:0] bm_bank_free     [2];
  logic                                              unused_bm_status;

  assign unused_bm_status = ^{bm_wr_stalls, bm_bank_free[0], bm_bank_free[1]};

  ita_buffer_manager #(
      .CFG(CFG)
  ) u_buffer_manager (
      .i_clk         (i_core_clk),
      .i_rst_n       (core_rst_n),
      .i_bus_valid   (prs_bus_valid),
      .o_bus_ready   (prs_bus_ready),
      .i_bus_data    (prs_bus_data),
      .i_bus_side    (prs_bus_side),
      .o_pkt_valid   (pkt_valid),
      .i_pkt_ready   (pkt_ready),
      .o_pkt         (pkt_stored),
      .i_refset_valid(refset_valid),
      .o_refset_ready(refset_ready),
      .i_refset      (refset),
      .i_done_valid  (done_valid),
      .i_done        (tx_done),
      .i_rel_valid   (rel_valid),
      .o_rel_ready   (rel_ready),
      .i_rel         (rel),
      .i_rd_valid    (rd_valid),
      .o_rd_ready    (rd_ready),
      .i_rd_req      (rd_req),
      .o_rd_rsp_valid(rd_rsp_valid),
      .o_rd_rsp_data (rd_rsp_data),
      .o_rd_rsp      (rd_rsp),
      .o_free_cells  (free_cells),
      .o_wr_stalls   (bm_wr_stalls),
      .o_bank_free   (bm_bank_free),
      .i_tbl_req     (tbl_req),
      .o_tbl_rsp     (tbl_rsp_bm)
  );

  // Queue manager, and the multicast replicator on its hand-off and copy ports.
  logic                           cpy_valid;
  logic                           cpy_ready;
  ita_copy_req_t                  cpy;
  logic                           rep_valid;
  logic                           rep_ready;
  ita_rep_req_t                   rep;
  logic          [        NA-1:0] port_enable;
  // The packet counts are the egress scheduler's input; until it takes them they are read
  // only through TBL_QUEUE. Cells and bytes feed the watermarks.
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [ QM_PKTS_W-1:0] q_pkts      [NQ];
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [QM_BYTES_W-1:0] q_bytes     [NQ];
  logic          [CELL_PTR_W+3:0] q_cells     [NQ];

  for (genvar p = 0; p < NA; p++) begin : g_port_enable
    assign port_enable[p] = port_cfg[p].enable;
  end

  // Queue stop and flush: the control unit's queue registers (0x0D00 - 0x0DFF).
  logic     [NQ-1:0] q_stop;
  logic              flush_go;
  ita_qid_t          flush_qid;
  logic              flush_busy;
  logic              flush_done;
  logic              flush_reject;
  logic     [  15:0] flush_pkts;

  ita_queue_manager #(
      .CFG(CFG)
  ) u_queue_manager (
      .i_clk         (i_core_clk),
      .i_rst_n       (core_rst_n),
      .i_dec_valid   (dec_valid),
      .o_dec_ready   (dec_ready),
      .i_dec         (decision),
      .i_pkt_valid   (pkt_valid),
      .o_pkt_ready   (pkt_ready),
      .i_pkt         (pkt_stored),
      .o_refset_valid(refset_valid),
      .i_refset_ready(refset_ready),
      .o_refset      (refset),
      .o_rel_valid   (rel_valid),
      .i_rel_ready   (rel_ready),
      .o_rel         (rel),
      .o_rep_valid   (rep_valid),
      .i_rep_ready   (rep_ready),
      .o_rep         (rep),
      .i_cpy_valid   (cpy_valid),
      .o_cpy_ready   (cpy_ready),
      .i_cpy         (cpy),
      .i_free_cells  (free_cells),
      .i_adm_cfg     (adm_cfg),
      .o_adm_used    (adm_used),
      .o_adm_cpu_used(adm_cpu_used),
      .o_q_nonempty  (q_nonempty),
      .o_q_pkts      (q_pkts),
      .o_q_bytes     (q_bytes),
      .o_q_cells     (q_cells),
      .i_deq_valid   (deq_req_valid),
      .i_deq_qid     (deq_req_qid),
      .o_deq_valid   (deq_valid),
      .o_deq         (deq_desc),
      .i_q_stop      (q_stop),
      .i_flush_go    (flush_go),
      .i_flush_qid   (flush_qid),
      .o_flush_busy  (flush_busy),
      .o_flush_done  (flush_done),
      .o_flush_reject(flush_reject),
      .o_flush_pkts  (flush_pkts),
      .o_evt_drop    (evt_drop),
      .o_evt_enq     (evt_enq),
      .o_evt_deq     (evt_deq),
      .i_tbl_req     (tbl_req),
      .o_tbl_rsp     (tbl_rsp_qm),
      .o_trace_adm   (trace_adm)
  );

  // ------------------------------------------------------------------------------------------
  // Egress dispatcher
  // ------------------------------------------------------------------------------------------

  ita_egress_dispatcher #(
      .CFG(CFG)
  ) u_egress_dispatcher (
      .i_core_clk    (i_core_clk),
      .i_core_rst_n  (core_rst_n),
      .i_port_clk    (all_port_clk),
      .i_port_rst_n  (all_port_rst_n),
      .i_q_nonempty  (q_nonempty),
      .o_deq_valid   (deq_req_valid),
      .o_deq_qid     (deq_req_qid),
      .i_deq_valid   (deq_valid),
      .i_deq         (deq_desc),
      .o_rd_valid    (rd_valid),
      .i_rd_ready    (rd_ready),
      .o_rd_req      (rd_req),
      .i_rd_rsp_valid(rd_rsp_valid),
      .i_rd_rsp_data (rd_rsp_data),
      .i_rd_rsp      (rd_rsp),
      .o_done_valid  (done_valid),
      .o_done        (tx_done),
      .o_tx_tdata    (tx_tdata),
      .o_tx_tkeep    (tx_tkeep),
      .o_tx_tlast    (tx_tlast),
      .o_tx_tvalid   (tx_tvalid),
      .i_tx_tready   (tx_tready),
      .i_tx_pause    (tx_pause),
      .o_ed_rd_valid (ed_rd_valid),
      .o_ed_rd_index (ed_rd_index),
      .i_ed_entry    (ed_entry),
      .o_ed_vlan_rd  (ed_vlan_rd),
      .o_ed_vlan_vid (ed_vlan_vid),
      .i_ed_vlan     (ed_vlan_entry),
      .i_port_cfg    (port_cfg),
      .i_router_mac  (router_mac),
      .i_edit_cfg    (edit_cfg),
      .i_vlan_cfg    (vlan_cfg),
      .i_sched_cfg   (sched_cfg),
      .i_tbl_req     (tbl_req),
      .o_tbl_rsp     (tbl_rsp_egress),
      .o_evt_tx      (evt_tx),
      .o_trace_edit  (trace_edit)
  );

  ita_replicator #(
      .CFG(CFG)
  ) u_replicator (
      .i_clk         (i_core_clk),
      .i_rst_n       (core_rst_n),
      .i_rep_valid   (rep_valid),
      .o_rep_ready   (rep_ready),
      .i_rep         (rep),
      .o_cpy_valid   (cpy_valid),
      .i_cpy_ready   (cpy_ready),
      .o_cpy         (cpy),
      .i_port_enable (port_enable),
      .i_mirror_queue(mcast_cfg.mirror_queue),
      .o_ready       (mcast_ready),
      .i_tbl_req     (tbl_req),
      .o_tbl_rsp     (tbl_rsp_rep)
  );

  // ------------------------------------------------------------------------------------------
  // Control unit and statistics counters
  // ------------------------------------------------------------------------------------------

  // Observability registers (0x0B00 - 0x0CFF) and interrupt sources.
  localparam int unsigned OBS_AW = ita_ctrl_pkg::OBS_ADDR_W;
  localparam int unsigned OBS_IRQS = ita_ctrl_pkg::OBS_IRQ_W;

  logic [  OBS_AW-1:0] obs_reg_addr;
  logic                obs_reg_wr;
  logic [        31:0] obs_reg_wdata;
  logic [         3:0] obs_reg_wstrb;
  logic [        31:0] obs_reg_rdata;
  logic                obs_reg_mapped;
  logic [OBS_IRQS-1:0] obs_irq;

  // Each owner's response on its own input of the control unit (ita_tbl_owner_e), so that a
  // late answer of one owner and the answer of another in the same cycle are both seen.
  always_comb begin : p_tbl_rsp_owners
    tbl_rsp_own                                = '0;
    tbl_rsp_own[ita_ctrl_pkg::OWN_EXACT_MATCH] = tbl_rsp_em;
    tbl_rsp_own[ita_ctrl_pkg::OWN_BUFFER]      = tbl_rsp_bm;
    tbl_rsp_own[ita_ctrl_pkg::OWN_QUEUE]       = tbl_rsp_qm;
    tbl_rsp_own[ita_ctrl_pkg::OWN_OBSERVE]     = tbl_rsp_stats;
    tbl_rsp_own[ita_ctrl_pkg::OWN_PREFIX]      = tbl_rsp_lpm;
    tbl_rsp_own[ita_ctrl_pkg::OWN_NEXTHOP]     = tbl_rsp_nh;
    tbl_rsp_own[ita_ctrl_pkg::OWN_MCAST]       = tbl_rsp_rep;
    tbl_rsp_own[ita_ctrl_pkg::OWN_SCHED]       = tbl_rsp_egress;
    tbl_rsp_own[ita_ctrl_pkg::OWN_VLAN]        = tbl_rsp_vlan;
    tbl_rsp_own[ita_ctrl_pkg::OWN_ACL]         = tbl_rsp_acl;
    tbl_rsp_own[ita_ctrl_pkg::OWN_MULTIPATH]   = tbl_rsp_ecmp;
  end

  // Tables with an owner in this design; the control unit answers the others with TBL_ERR_OP.
  localparam logic [31:0] TBL_OWNED = (32'd1 << TBL_PORT_CFG) | (32'd1 << TBL_MAC)
      | (32'd1 << TBL_MAC_HIT) | (32'd1 << TBL_BUFFER_CELL) | (32'd1 << TBL_CELL_LINK)
      | (32'd1 << TBL_FREE_LIST) | (32'd1 << TBL_QUEUE) | (32'd1 << TBL_DESC)
      | (32'd1 << TBL_COUNTER) | (32'd1 << TBL_SNAPSHOT) | (32'd1 << TBL_ROUTE_V4)
      | (32'd1 << TBL_ROUTE_V6) | (32'd1 << TBL_NEXTHOP) | (32'd1 << TBL_SCHED)
      | (32'd1 << TBL_MCAST) | (32'd1 << TBL_MCAST_LIST)
      | (32'd1 << TBL_CAPTURE) | (32'd1 << TBL_TRACE) | (32'd1 << TBL_WATERMARK)
      | (32'd1 << TBL_HIST) | (32'd1 << TBL_VLAN) | (32'd1 << TBL_ACL_RULE)
      | (32'd1 << TBL_ACL_COUNTER)
      | (32'd1 << TBL_ECMP_GROUP) | (32'd1 << TBL_ECMP_BUCKET)
      | (32'd1 << TBL_LAG_GROUP) | (32'd1 << TBL_LAG_BUCKET);
  // Tables whose owner drops a timed-out access on TBL_OP_ABORT: every owned table but the
  // control unit's own.
  localparam logic [31:0] TBL_ABORTABLE = TBL_OWNED & ~(32'd1 << TBL_PORT_CFG);

  ita_ctrl #(
      .CFG          (CFG),
      .TBL_OWNED    (TBL_OWNED),
      .TBL_ABORTABLE(TBL_ABORTABLE)
  ) u_ctrl (
      .i_ctrl_clk    (i_ctrl_clk),
      .i_ctrl_rst_n  (ctrl_rst_n),
      // Unsynchronized on purpose: the slave's assertions only, no logic.
      .i_axil_rst_n  (i_ctrl_rst_n),
      .i_core_clk    (i_core_clk),
      .i_core_rst_n  (core_rst_n),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_awprot (i_axil_awprot),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .o_axil_bresp  (o_axil_bresp),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .i_axil_araddr (i_axil_araddr),
      .i_axil_arprot (i_axil_arprot),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_irq         (o_irq),
      .o_tbl_req     (tbl_req),
      .i_tbl_rsp     (tbl_rsp_own),
      .o_port_cfg    (port_cfg),
      .o_miss_policy (miss_policy),
      .o_sched_cfg   (sched_cfg),
      .o_adm_cfg     (adm_cfg),
      .i_adm_used    (adm_used),
      .i_adm_cpu_used(adm_cpu_used),
      .o_age_cfg     (age_cfg),
      .i_learn_stats (learn_stats),
      .i_learn_lost  (learn_lost),
      .o_router_mac  (router_mac),
      .o_edit_cfg    (edit_cfg),
      .o_vlan_cfg    (vlan_cfg),
      .o_acl_cfg     (acl_cfg),
      .o_hash_cfg    (hash_cfg),
      .i_acl_status  (acl_status),
      .o_l3_cfg      (l3_cfg),
      .i_l3_ready    (l3_ready),
      .i_parse_evt   (parse_evt),
      .o_mcast_cfg   (mcast_cfg),
      .i_mcast_ready (mcast_ready),
      .i_free_cells  (free_cells),
      .o_q_stop      (q_stop),
      .o_flush_go    (flush_go),
      .o_flush_qid   (flush_qid),
      .i_flush_busy  (flush_busy),
      .i_flush_done  (flush_done),
      .i_flush_reject(flush_reject),
      .i_flush_pkts  (flush_pkts),
      .i_insert_fail (insert_fail),
      .i_evt_idrop   (evt_idrop),
      .i_evt_drop    (evt_drop),
      .i_obs_irq     (obs_irq),
      .o_snap_go     (snap_go),
      .o_snap_clear  (snap_clear),
      .i_snap_done   (snap_done),
      .o_obs_addr    (obs_reg_addr),
      .o_obs_wr      (obs_reg_wr),
      .o_obs_wdata   (obs_reg_wdata),
      .o_obs_wstrb   (obs_reg_wstrb),
      .i_obs_rdata   (obs_reg_rdata),
      .i_obs_mapped  (obs_reg_mapped)
  );

  // Observability unit: counters, snapshot, histograms, watermarks, capture and tracer. It
  // observes the interfaces between the other units and their registered trace taps.
  ita_observe #(
      .CFG(CFG)
  ) u_observe (
      .i_clk        (i_core_clk),
      .i_rst_n      (core_rst_n),
      .i_evt_rx     (evt_rx),
      .i_evt_idrop  (evt_idrop),
      .i_evt_drop   (evt_drop),
      .i_evt_enq    (evt_enq),
      .i_evt_deq    (evt_deq),
      .i_evt_tx     (evt_tx),
      .i_snap_go    (snap_go),
      .i_snap_clear (snap_clear),
      .o_snap_done  (snap_done),
      .i_bus_valid  (agg_bus_valid),
      .i_bus_ready  (agg_bus_ready),
      .i_bus_data   (agg_bus_data),
      .i_bus_side   (agg_bus_side),
      .i_parse_valid(parse_valid),
      .i_parse_ready(parse_ready),
      .i_parse      (parse_result),
      .i_acl_valid  (acl_res_valid),
      .i_acl        (acl_res),
      .i_dec_valid  (dec_valid),
      .i_dec_ready  (dec_ready),
      .i_dec        (decision),
      .i_pkt_valid  (pkt_valid),
      .i_pkt_ready  (pkt_ready),
      .i_pkt        (pkt_stored),
      .i_q_cells    (q_cells),
      .i_q_bytes    (q_bytes),
      .i_deq_valid  (deq_valid),
      .i_deq        (deq_desc),
      .i_cpy_valid  (cpy_valid),
      .i_cpy_ready  (cpy_ready),
      .i_cpy        (cpy),
      .i_tx_valid   (done_valid),
      .i_tx         (tx_done),
      .i_trace_em   (trace_em),
      .i_trace_lpm  (trace_lpm),
      .i_trace_lb   (trace_lb),
      .i_trace_adm  (trace_adm),
      .i_trace_edit (trace_edit),
      .i_reg_addr   (obs_reg_addr),
      .i_reg_wr     (obs_reg_wr),
      .i_reg_wdata  (obs_reg_wdata),
      .i_reg_wstrb  (obs_reg_wstrb),
      .o_reg_rdata  (obs_reg_rdata),
      .o_reg_mapped (obs_reg_mapped),
      .o_irq        (obs_irq),
      .i_tbl_req    (tbl_req),
      .o_tbl_rsp    (tbl_rsp_stats)
  );

  // ------------------------------------------------------------------------------------------
  // Elaboration checks and assertions
  // ------------------------------------------------------------------------------------------

  if (!ita_cfg_legal(CFG)) begin : g_illegal_config
    $error("%m: illegal configuration record for CONFIG %0d", CONFIG);
  end
  // The CPU streams carry one 64-bit metadata beat ahead of each frame.
  if ($bits(ita_inject_hdr_t) != 8 * INJECT_HDR_BYTES) begin : g_bad_inject_hdr
    $error("%m: the inject header is not %0d bytes", INJECT_HDR_BYTES);
  end
  if ($bits(ita_trap_hdr_t) != 8 * TRAP_HDR_BYTES) begin : g_bad_trap_hdr
    $error("%m: the trap header is not %0d bytes", TRAP_HDR_BYTES);
  end

endmodule
