// ita_nexthop_table: the next-hop table (CFG.next_hops entries of ita_nexthop_t), held in two
// one-port RAMs with the same contents: the routed copy, read once per routed frame that hit a
// route, and the editor copy, read once per dequeued frame copy for the packet editor. Table
// access (TBL_NEXTHOP: READ and WRITE by index) takes a cycle in which neither copy is read;
// a write updates both copies in that cycle, a read returns the routed copy.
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

  // ------------------------------------------------------------------------------------------
  // Clear sweep
  // ------------------------------------------------------------------------------------------

  logic [ADDR_W:0] sweep_r;
  logic            sweeping;

  assign sweeping = (32'(sweep_r) < ENTRIES);
  assign o_ready  = !sweeping;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= '0;
    end else if (sweeping) begin
      sweep_r <= sweep_r + 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Table request: captured, checked, then waiting for a cycle without a routed read
  // ------------------------------------------------------------------------------------------

  logic         req_pend_r;  // a well-formed access waits for its slot
  logic         req_err_r;  // a malformed access is answered next cycle
  ita_tbl_req_t req_r;
  logic         req_take;
  logic         req_ok;
  logic         grant;

  assign req_take = i_tbl_req.valid && (i_tbl_req.table_id == TBL_NEXTHOP);
  assign req_ok   = (i_tbl_req.op inside {TBL_OP_READ, TBL_OP_WRITE})
                 && (32'(i_tbl_req.index) < ENTRIES);
  assign grant = req_pend_r && !sweeping && !i_rd_valid && !i_ed_rd_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_pend_r <= 1'b0;
      req_err_r  <= 1'b0;
    end else begin
      req_pend_r <= req_take ? req_ok : (req_pend_r && !grant);
      req_err_r  <= req_take && !req_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_take) begin
      req_r <= i_tbl_req;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Memory port: sweep, routed read, table access
  // ------------------------------------------------------------------------------------------

  // Copy 0 is read by routed frames and by table reads, copy 1 by the packet editor; the sweep
  // and every table write go to both in one cycle.
  localparam int unsigned COPIES = 2;

  logic                                    mem_we_r;
  logic         [ENTRY_W-1:0]              mem_wdata_r;
  logic         [        1:0]              acc_r;  // a granted table access: memory, data out
  logic                                    ready_r;
  logic         [ COPIES-1:0]              rd_valid;  // a read of each copy this cycle
  logic         [ COPIES-1:0][ ADDR_W-1:0] rd_index;
  logic         [ COPIES-1:0][ENTRY_W-1:0] mem_rdata;
  ita_nexthop_t [ COPIES-1:0]              entry_r;

  assign rd_valid = {i_ed_rd_valid, i_rd_valid};
  assign rd_index = {ADDR_W'(i_ed_rd_index), ADDR_W'(i_rd_index)};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_we_r <= 1'b0;
      acc_r    <= '0;
      ready_r  <= 1'b0;
    end else begin
      mem_we_r <= sweeping || (grant && (req_r.op == TBL_OP_WRITE));
      acc_r    <= {acc_r[0], grant};
      ready_r  <= !sweeping;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sweeping) begin
      mem_wdata_r <= '0;
    end else if (grant) begin
      mem_wdata_r <= req_r.wdata[ENTRY_W-1:0];
    end
  end

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    logic              en_r;
    logic [ADDR_W-1:0] addr_r;
    logic [       1:0] rd_r;  // a read of this copy: [0] at the memory, [1] data out
    logic              acc_en;  // this copy takes the granted table access

    // Copy 0 takes every granted access (a read returns it), copy 1 only the writes.
    assign acc_en = grant && ((c == 0) || (req_r.op == TBL_OP_WRITE));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        en_r <= 1'b0;
        rd_r <= '0;
      end else begin
        en_r <= sweeping || rd_valid[c] || acc_en;
        rd_r <= {rd_r[0], rd_valid[c] && !sweeping};
      end
    end

    always_ff @(posedge i_clk) begin
      if (sweeping) begin
        addr_r <= sweep_r[ADDR_W-1:0];
      end else if (rd_valid[c]) begin
        addr_r <= rd_index[c];
      end else if (grant) begin
        addr_r <= ADDR_W'(req_r.index);
      end
    end

    ita_ram_1p #(
        .DEPTH  (ENTRIES),
        .WIDTH  (ENTRY_W),
        .LATENCY(1)
    ) u_entries (
        .i_clk  (i_clk),
        .i_en   (en_r),
        .i_we   (mem_we_r),
        .i_addr (addr_r),
        .i_wdata(mem_wdata_r),
        .o_rdata(mem_rdata[c])
    );

    // A read during the sweep returns the zero entry (NH_DROP).
    always_ff @(posedge i_clk) begin
      if (rd_r[1] || !ready_r) begin
        entry_r[c] <= ready_r ? ita_nexthop_t'(mem_rdata[c]) : '0;
      end
    end
  end

  assign o_entry    = entry_r[0];
  assign o_ed_entry = entry_r[1];

  // ------------------------------------------------------------------------------------------
  // Table response
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tbl_rsp <= '0;
    end else begin
      o_tbl_rsp.valid <= req_err_r || acc_r[1];
      if (req_err_r || acc_r[1]) begin
        o_tbl_rsp.tag <= req_r.tag;
        o_tbl_rsp.index <= req_r.index;
        o_tbl_rsp.status <= !req_err_r ? TBL_OK :
            ((req_r.op inside {TBL_OP_READ, TBL_OP_WRITE}) ? TBL_ERR_RANGE : TBL_ERR_OP);
        o_tbl_rsp.rdata <= (acc_r[1] && req_r.op == TBL_OP_READ) ? TBL_DATA_W'(mem_rdata[0]) : '0;
      end
    end
  end

  // The request's valid and table are decoded at its capture; the entry fills the table data.
  logic unused_req;
  assign unused_req = ^{req_r.valid, req_r.table_id, req_r.index[TBL_INDEX_W-1:ADDR_W],
                        i_rd_index, i_ed_rd_index};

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

  // One access outstanding: no new request while one waits.
  property p_one_access;
    @(posedge i_clk) disable iff (!i_rst_n) req_take |-> !req_pend_r;
  endproperty
  a_one_access :
  assert property (p_one_access)
  else $error("%m: table request while another waits");
`endif

endmodule
