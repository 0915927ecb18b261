// ita_rep_tables: the multicast replicator's group RAM (TBL_MCAST) and list RAM
// (TBL_MCAST_LIST), each an ita_ram_1p with registered pins, shared between the walk's reads
// and the table access. A clear sweep after reset writes both RAMs to zero, one entry of each
// per cycle. The table access has priority: in its slot o_grp_busy or o_node_busy tells the
// walk not to read that RAM. A TBL_MCAST write raises o_drain and takes its slot only when the
// walk reports i_walk_idle (every walk that read a group entry has read all its nodes).
// Latency: a read requested in cycle t (i_grp_rd, i_node_rd) has its data registered on
// o_grp_rdata / o_node_rdata in cycle t + 3. Table access: an error answered two cycles after
// the request; a well-formed access answered four cycles after its slot. TBL_OP_ABORT drops
// an access that waits for its slot (a group write waiting for the walks to drain included)
// and is answered like an error (TBL_OK, zero data); a granted access's answer answers it.
// Handshakes: the read strobes are requests without back-pressure (the walk keeps off a busy
// RAM); i_tbl_req / o_tbl_rsp pulses, tag echoed.
module ita_rep_tables
  import ita_pkg::*;
  import ita_rep_pkg::*;
#(
    parameter  ita_cfg_t    CFG  = ITA_CFG_EDGE_SWITCH,
    localparam int unsigned G    = ita_rep_groups(CFG),
    localparam int unsigned NL   = ita_rep_list_nodes(CFG),
    localparam int unsigned GAW  = $clog2(G > 1 ? G : 2),
    localparam int unsigned NLAW = $clog2(NL)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // group reads of the walk
    input  logic                      i_grp_rd,      // read request (never while busy)
    input  logic           [ GAW-1:0] i_grp_addr,
    output ita_rep_group_t            o_grp_rdata,   // three cycles after the request
    output logic                      o_grp_busy,    // the table access owns the RAM now
    // list-node reads of the walk
    input  logic                      i_node_rd,     // read request (never while busy)
    input  logic           [NLAW-1:0] i_node_addr,
    output ita_rep_node_t             o_node_rdata,  // three cycles after the request
    output logic                      o_node_busy,   // the table access owns the RAM now
    // group-write ordering with the walk
    output logic                      o_drain,       // a group write waits: start no walk
    input  logic                      i_walk_idle,   // no walk between group and node reads
    output logic                      o_ready,       // clear sweep done
    // table access
    input  ita_tbl_req_t              i_tbl_req,
    output ita_tbl_rsp_t              o_tbl_rsp
);

  localparam int unsigned NA = ita_num_all_ports(CFG);
  localparam int unsigned QPP = CFG.queues_per_port;
  localparam int unsigned SWEEP_W = NLAW + 1;

  if (!ita_is_pow2(G) || G > (1 << MCAST_GROUP_W)) begin : g_check_groups
    $error("%m: %0d groups: a power of two up to 2**MCAST_GROUP_W required", G);
  end
  if (NL > (1 << REP_NODE_IDX_W) || NL < G) begin : g_check_nodes
    $error("%m: %0d list nodes do not fit the node index or the group count", NL);
  end
  if (NA >= (1 << REP_COUNT_W)) begin : g_check_count
    $error("%m: %0d ports do not fit the group entry's count", NA);
  end

  // ------------------------------------------------------------------------------------------
  // Clear sweep after reset
  // ------------------------------------------------------------------------------------------

  logic [SWEEP_W-1:0] sweep_r;
  logic               sweeping;

  assign sweeping = (32'(sweep_r) < NL);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= '0;
    end else if (sweeping) begin
      sweep_r <= sweep_r + SWEEP_W'(1);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Table request: captured, checked, then waiting for its slot
  // ------------------------------------------------------------------------------------------

  logic req_pend_r;  // a well-formed access waits for its slot
  logic req_err_r;  // a malformed access or an abort is answered next cycle
  logic abort;  // TBL_OP_ABORT of the access that timed out
  logic abort_due;  // the access's own answer is under way: it answers the abort
  logic [2:0] acc_r;  // a granted access: [0] at the memory, [1] data out, [2] registered
  ita_tbl_req_t req_r;
  logic req_take;
  logic req_is_grp;  // request of this cycle: TBL_MCAST (else the list)
  logic req_op_ok;
  logic req_ok;
  ita_rep_group_t req_group;
  ita_rep_node_t req_node;
  logic req_group_ok;
  logic req_node_ok;
  logic grp_wr;  // the pending access is a TBL_MCAST write
  logic grant;
  logic [REP_NODE_IDX_W:0] group_end;  // base + count of a group write

  assign abort = i_tbl_req.valid && (i_tbl_req.table_id inside {TBL_MCAST, TBL_MCAST_LIST})
              && (i_tbl_req.op == TBL_OP_ABORT);
  assign abort_due = abort && (grant || (acc_r != '0) || req_err_r || o_tbl_rsp.valid);
  assign req_take = i_tbl_req.valid && (i_tbl_req.table_id inside {TBL_MCAST, TBL_MCAST_LIST})
                 && !abort_due;
  assign req_is_grp = (i_tbl_req.table_id == TBL_MCAST);
  assign req_group = ita_rep_group_t'(i_tbl_req.wdata[REP_GROUP_W-1:0]);
  assign req_node = ita_rep_node_t'(i_tbl_req.wdata[REP_NODE_W-1:0]);
  assign req_op_ok = (i_tbl_req.op inside {TBL_OP_READ, TBL_OP_WRITE});
  assign group_end = (REP_NODE_IDX_W + 1)'(req_group.base) + (REP_NODE_IDX_W + 1)'(req_group.count);

  // The range checks of a write's data (a group's nodes inside the list memory and at most
  // NA of them; a node's port and queue present), and of the index.
  always_comb begin
    req_group_ok = (32'(i_tbl_req.index) < G)
                && ((i_tbl_req.op != TBL_OP_WRITE)
                    || ((32'(req_group.count) <= NA) && (32'(group_end) <= NL)));
    req_node_ok = (32'(i_tbl_req.index) < NL)
               && ((i_tbl_req.op != TBL_OP_WRITE)
                   || ((32'(req_node.port) < NA) && (32'(req_node.queue_id) < QPP)));
    req_ok = req_op_ok && (req_is_grp ? req_group_ok : req_node_ok);
  end

  assign grp_wr      = (req_r.table_id == TBL_MCAST) && (req_r.op == TBL_OP_WRITE);
  assign grant       = req_pend_r && !sweeping && (!grp_wr || i_walk_idle);
  assign o_drain     = req_pend_r && grp_wr;
  assign o_grp_busy  = grant && (req_r.table_id == TBL_MCAST);
  assign o_node_busy = grant && (req_r.table_id == TBL_MCAST_LIST);
  assign o_ready     = !sweeping;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_pend_r <= 1'b0;
      req_err_r  <= 1'b0;
    end else begin
      req_pend_r <= req_take ? (req_ok && !abort) : (req_pend_r && !grant);
      req_err_r  <= req_take && (!req_ok || abort);
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_take) begin
      req_r <= i_tbl_req;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Memory ports: sweep, table access, walk reads (pins from registers)
  // ------------------------------------------------------------------------------------------

  logic                   grp_en_r;
  logic                   grp_we_r;
  logic [        GAW-1:0] grp_addr_r;
  logic [REP_GROUP_W-1:0] grp_wdata_r;
  logic [REP_GROUP_W-1:0] grp_rdata;
  logic                   node_en_r;
  logic                   node_we_r;
  logic [       NLAW-1:0] node_addr_r;
  logic [ REP_NODE_W-1:0] node_wdata_r;
  logic [ REP_NODE_W-1:0] node_rdata;
  logic                   acc_grp;
  logic                   acc_node;
  logic                   acc_wr;

  assign acc_grp  = grant && (req_r.table_id == TBL_MCAST);
  assign acc_node = grant && (req_r.table_id == TBL_MCAST_LIST);
  assign acc_wr   = (req_r.op == TBL_OP_WRITE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grp_en_r  <= 1'b0;
      grp_we_r  <= 1'b0;
      node_en_r <= 1'b0;
      node_we_r <= 1'b0;
    end else begin
      grp_en_r  <= (sweeping && (32'(sweep_r) < G)) || acc_grp || i_grp_rd;
      grp_we_r  <= sweeping || (acc_grp && acc_wr);
      node_en_r <= sweeping || acc_node || i_node_rd;
      node_we_r <= sweeping || (acc_node && acc_wr);
    end
  end

  always_ff @(posedge i_clk) begin
    if (sweeping) begin
      grp_addr_r  <= GAW'(sweep_r);
      grp_wdata_r <= '0;
    end else if (acc_grp) begin
      grp_addr_r  <= GAW'(req_r.index);
      grp_wdata_r <= req_r.wdata[REP_GROUP_W-1:0];
    end else if (i_grp_rd) begin
      grp_addr_r <= i_grp_addr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sweeping) begin
      node_addr_r  <= NLAW'(sweep_r);
      node_wdata_r <= '0;
    end else if (acc_node) begin
      node_addr_r  <= NLAW'(req_r.index);
      node_wdata_r <= req_r.wdata[REP_NODE_W-1:0];
    end else if (i_node_rd) begin
      node_addr_r <= i_node_addr;
    end
  end

  ita_ram_1p #(
      .DEPTH  (G),
      .WIDTH  (REP_GROUP_W),
      .LATENCY(1)
  ) u_groups (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (grp_en_r),
      .i_we   (grp_we_r),
      .i_addr (grp_addr_r),
      .i_wdata(grp_wdata_r),
      .o_rdata(grp_rdata)
  );

  ita_ram_1p #(
      .DEPTH  (NL),
      .WIDTH  (REP_NODE_W),
      .LATENCY(1)
  ) u_nodes (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (node_en_r),
      .i_we   (node_we_r),
      .i_addr (node_addr_r),
      .i_wdata(node_wdata_r),
      .o_rdata(node_rdata)
  );

  // Read data registered in the cycle after each read's access (walk or table access).
  logic grp_out_r;
  logic node_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grp_out_r  <= 1'b0;
      node_out_r <= 1'b0;
    end else begin
      grp_out_r  <= grp_en_r && !grp_we_r;
      node_out_r <= node_en_r && !node_we_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (grp_out_r) begin
      o_grp_rdata <= ita_rep_group_t'(grp_rdata);
    end
    if (node_out_r) begin
      o_node_rdata <= ita_rep_node_t'(node_rdata);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Table response: [0] at the memory, [1] data out, [2] data registered
  // ------------------------------------------------------------------------------------------

  logic acc_grp_r;  // the granted access is a group access

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
    end else begin
      acc_r <= {acc_r[1:0], grant};
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant) begin
      acc_grp_r <= (req_r.table_id == TBL_MCAST);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tbl_rsp <= '0;
    end else begin
      o_tbl_rsp.valid <= req_err_r || acc_r[2];
      if (req_err_r || acc_r[2]) begin
        o_tbl_rsp.tag    <= req_r.tag;
        o_tbl_rsp.index  <= req_r.index;
        o_tbl_rsp.status <= tbl_err_status(req_err_r, req_r.op);
        if (acc_r[2] && (req_r.op == TBL_OP_READ)) begin
          o_tbl_rsp.rdata <= acc_grp_r ? TBL_DATA_W'(o_grp_rdata) : TBL_DATA_W'(o_node_rdata);
        end else begin
          o_tbl_rsp.rdata <= '0;
        end
      end
    end
  end

  // The request's valid bit is decoded at its capture; the upper data bits are reserved.
  logic unused_req;
  assign unused_req = ^{req_r.valid, req_r.wdata[TBL_DATA_W-1:REP_GROUP_W],
                        i_tbl_req.wdata[TBL_DATA_W-1:REP_NODE_W], req_node.edit_idx,
                        req_group.prune_ingress};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The walk keeps off a RAM while the table access or the sweep owns it.
  property p_grp_rd_free;
    @(posedge i_clk) disable iff (!i_rst_n) i_grp_rd |-> (!o_grp_busy && !sweeping);
  endproperty
  a_grp_rd_free :
  assert property (p_grp_rd_free)
  else $error("%m: group read while the RAM is busy");

  property p_node_rd_free;
    @(posedge i_clk) disable iff (!i_rst_n) i_node_rd |-> (!o_node_busy && !sweeping);
  endproperty
  a_node_rd_free :
  assert property (p_node_rd_free)
  else $error("%m: list read while the RAM is busy");

  // A group write lands only while no walk is between its group read and its last node read.
  property p_drain;
    @(posedge i_clk) disable iff (!i_rst_n) (grant && grp_wr) |-> (i_walk_idle && !i_grp_rd);
  endproperty
  a_drain :
  assert property (p_drain)
  else $error("%m: group write while a walk uses the old list");

  // One access outstanding: no new request while one waits.
  property p_one_access;
    @(posedge i_clk) disable iff (!i_rst_n) req_take && !abort |-> !req_pend_r;
  endproperty
  a_one_access :
  assert property (p_one_access)
  else $error("%m: table request while another waits");
`endif

endmodule
