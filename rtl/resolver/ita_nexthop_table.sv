// ita_nexthop_table: the next-hop table of routed frames (CFG.next_hops entries of
// ita_nexthop_t in one one-port RAM), read once per routed frame that hit a route, and its
// table access (TBL_NEXTHOP: READ and WRITE by index) in the cycles without a routed read.
// A clear sweep after reset writes every entry to zero (NH_DROP); until it has finished every
// routed read returns the zero entry and table requests wait (o_ready).
// Latency: i_rd_valid in cycle X (its index from a register) loads the address register at
// that edge; o_entry holds the entry in cycle X + 3 (the macro output registered). A table
// access is answered three cycles after it is granted; a malformed one (index out of range,
// unsupported operation) two cycles after its request.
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
    input  logic         [NEXTHOP_W-1:0] i_rd_index,  // below ENTRIES (the route table's check)
    output ita_nexthop_t                 o_entry,     // in cycle X + 3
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
  if (ENTRY_W > TBL_DATA_W) begin : g_check_width
    $error("%m: next-hop entry wider than the table data");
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
  assign grant = req_pend_r && !sweeping && !i_rd_valid;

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

  logic                       mem_en_r;
  logic                       mem_we_r;
  logic         [ ADDR_W-1:0] mem_addr_r;
  logic         [ENTRY_W-1:0] mem_wdata_r;
  logic         [ENTRY_W-1:0] mem_rdata;
  logic         [        1:0] rd_r;  // a routed read: [0] at the memory, [1] data out
  logic         [        1:0] acc_r;  // a granted table access, same steps
  logic                       ready_r;
  ita_nexthop_t               entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_en_r <= 1'b0;
      mem_we_r <= 1'b0;
      rd_r     <= '0;
      acc_r    <= '0;
      ready_r  <= 1'b0;
    end else begin
      mem_en_r <= sweeping || i_rd_valid || grant;
      mem_we_r <= sweeping || (grant && (req_r.op == TBL_OP_WRITE));
      rd_r     <= {rd_r[0], i_rd_valid && !sweeping};
      acc_r    <= {acc_r[0], grant};
      ready_r  <= !sweeping;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sweeping) begin
      mem_addr_r  <= sweep_r[ADDR_W-1:0];
      mem_wdata_r <= '0;
    end else if (i_rd_valid) begin
      mem_addr_r <= ADDR_W'(i_rd_index);
    end else if (grant) begin
      mem_addr_r  <= ADDR_W'(req_r.index);
      mem_wdata_r <= req_r.wdata[ENTRY_W-1:0];
    end
  end

  ita_ram_1p #(
      .DEPTH  (ENTRIES),
      .WIDTH  (ENTRY_W),
      .LATENCY(1)
  ) u_entries (
      .i_clk  (i_clk),
      .i_en   (mem_en_r),
      .i_we   (mem_we_r),
      .i_addr (mem_addr_r),
      .i_wdata(mem_wdata_r),
      .o_rdata(mem_rdata)
  );

  // A routed read during the sweep returns the zero entry (NH_DROP).
  always_ff @(posedge i_clk) begin
    if (rd_r[1] || !ready_r) begin
      entry_r <= ready_r ? ita_nexthop_t'(mem_rdata) : '0;
    end
  end

  assign o_entry = entry_r;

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
        o_tbl_rsp.rdata <= (acc_r[1] && req_r.op == TBL_OP_READ) ? TBL_DATA_W'(mem_rdata) : '0;
      end
    end
  end

  // The request's valid and table are decoded at its capture; the upper data bits are reserved.
  logic unused_req;
  assign unused_req = ^{req_r.valid, req_r.table_id, req_r.wdata[TBL_DATA_W-1:ENTRY_W],
                        req_r.index[TBL_INDEX_W-1:ADDR_W], i_rd_index};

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
