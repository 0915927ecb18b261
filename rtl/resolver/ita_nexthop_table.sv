// ita_nexthop_table: the next-hop table (CFG.next_hops entries of ita_nexthop_t), held in two
// one-port RAMs with the same contents (ita_res_table2): the routed copy, read once per routed
// frame that hit a route, and the editor copy, read once per dequeued frame copy for the
// packet editor. Table access (TBL_NEXTHOP: READ and WRITE by index) takes a cycle in which
// neither copy is read; a write updates both copies in that cycle, a read returns the routed
// copy.
// A clear sweep after reset writes every entry of both copies to zero (NH_DROP); until it has
// finished every read returns the zero entry and table requests wait (o_ready).
// Latency: i_rd_valid (i_ed_rd_valid) in cycle X loads the copy's address register at that
// edge; o_entry (o_ed_entry) holds the entry in cycle X + 3 (the macro output registered). A
// table access is answered three cycles after it is granted; a malformed one (index out of
// range, unsupported operation) two cycles after its request.
// Handshakes: reads valid only, never stalled; table request and response pulses.
module ita_nexthop_table
  import ita_pkg::*;
  import ita_res_pkg::*;
#(
    parameter  ita_cfg_t    CFG     = ITA_CFG_EDGE_SWITCH,
    localparam int unsigned ENTRIES = CFG.next_hops,
    localparam int unsigned ADDR_W  = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // routed reads
    input  logic                         i_rd_valid,
    input  logic         [NEXTHOP_W-1:0] i_rd_index,     // below ENTRIES (the route table's check)
    output ita_nexthop_t                 o_entry,        // in cycle X + 3
    // packet editor reads (index below 2 ** NEXTHOP_W; the upper bits past ADDR_W are ignored)
    input  logic                         i_ed_rd_valid,
    input  logic         [NEXTHOP_W-1:0] i_ed_rd_index,
    output ita_nexthop_t                 o_ed_entry,     // in cycle X + 3
    // table access
    input  ita_tbl_req_t                 i_tbl_req,
    output ita_tbl_rsp_t                 o_tbl_rsp,
    // clear sweep finished
    output logic                         o_ready
);

  localparam int unsigned ENTRY_W = $bits(ita_nexthop_t);

  if (ENTRIES < 2 || ENTRIES > (1 << NEXTHOP_W)) begin : g_check_entries
    $error("%m: %0d next hops outside 2..%0d", ENTRIES, 1 << NEXTHOP_W);
  end
  if (ENTRY_W != TBL_DATA_W) begin : g_check_width
    $error("%m: next-hop entry does not fill the table data");
  end

  logic [ENTRY_W-1:0] rdata;
  logic [ENTRY_W-1:0] ed_rdata;

  ita_res_table2 #(
      .TABLE_ID(TBL_NEXTHOP),
      .ENTRIES (ENTRIES),
      .WIDTH   (ENTRY_W)
  ) u_table (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rd_valid   (i_rd_valid),
      .i_rd_index   (ADDR_W'(i_rd_index)),
      .o_rdata      (rdata),
      .i_ed_rd_valid(i_ed_rd_valid),
      .i_ed_rd_index(ADDR_W'(i_ed_rd_index)),
      .o_ed_rdata   (ed_rdata),
      .i_tbl_req    (i_tbl_req),
      .o_tbl_rsp    (o_tbl_rsp),
      .o_ready      (o_ready)
  );

  assign o_entry    = ita_nexthop_t'(rdata);
  assign o_ed_entry = ita_nexthop_t'(ed_rdata);

  // The index bits past the table are ignored.
  logic unused_index;
  assign unused_index = ^{i_rd_index, i_ed_rd_index};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A routed read addresses an existing entry.
  property p_index_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> (32'(i_rd_index) < ENTRIES);
  endproperty
  a_index_range :
  assert property (p_index_range)
  else $error("%m: next-hop read at index %0d beyond the table", i_rd_index);
`endif

endmodule
