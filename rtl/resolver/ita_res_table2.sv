// ita_res_table2: a table of ENTRIES entries of WIDTH bits held in two one-port RAMs with the
// same contents: copy 0 for the forwarding read (and table reads), copy 1 for the packet
// editor's read. Table access (TABLE_ID: READ and WRITE by index) takes a cycle in which
// neither copy is read; a write updates both copies in that cycle under WRITE_MASK (bits
// outside it are stored as zero), a read returns copy 0.
// A clear sweep after reset writes every entry of both copies to zero; until it has finished
// every read returns the zero entry and table requests wait (o_ready).
// Latency: i_rd_valid (i_ed_rd_valid) in cycle X loads the copy's address register at that
// edge; o_rdata (o_ed_rdata) holds the entry in cycle X + 3 (the macro output registered). A
// table access is answered three cycles after it is granted; a malformed one (index out of
// range, unsupported operation) two cycles after its request. TBL_OP_ABORT drops an access
// that waits for its slot and is answered like a malformed one (TBL_OK, zero data); a granted
// access's own answer is the answer to it.
// Handshakes: reads valid only, never stalled; table request and response pulses.
module ita_res_table2
  import ita_pkg::*;
#(
    parameter  ita_table_e              TABLE_ID   = TBL_NEXTHOP,
    parameter  int unsigned             ENTRIES    = 4096,
    parameter  int unsigned             WIDTH      = 128,
    parameter  logic        [WIDTH-1:0] WRITE_MASK = '1,
    localparam int unsigned             ADDR_W     = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // forwarding reads (copy 0)
    input  logic                      i_rd_valid,
    input  logic         [ADDR_W-1:0] i_rd_index,
    output logic         [ WIDTH-1:0] o_rdata,        // in cycle X + 3
    // packet editor reads (copy 1)
    input  logic                      i_ed_rd_valid,
    input  logic         [ADDR_W-1:0] i_ed_rd_index,
    output logic         [ WIDTH-1:0] o_ed_rdata,     // in cycle X + 3
    // table access
    input  ita_tbl_req_t              i_tbl_req,
    output ita_tbl_rsp_t              o_tbl_rsp,
    // clear sweep finished
    output logic                      o_ready
);

  if (ENTRIES < 2 || !ita_is_pow2(ENTRIES)) begin : g_check_entries
    $error("%m: %0d entries: a power of two of at least 2 required", ENTRIES);
  end
  if (WIDTH > TBL_DATA_W) begin : g_check_width
    $error("%m: %0d-bit entry wider than the table data", WIDTH);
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
  // Table request: captured, checked, then waiting for a cycle without a read
  // ------------------------------------------------------------------------------------------

  logic               req_pend_r;  // a well-formed access waits for its slot
  logic               req_err_r;  // a malformed access or an abort is answered next cycle
  ita_tbl_req_t       req_r;
  logic               req_take;
  logic               req_ok;
  logic               grant;
  logic               abort;  // TBL_OP_ABORT of the access that timed out
  logic               abort_due;  // the access's own answer is under way: it answers the abort
  logic         [1:0] acc_r;  // a granted table access: memory, data out

  assign abort     = i_tbl_req.valid && (i_tbl_req.table_id == TABLE_ID)
                  && (i_tbl_req.op == TBL_OP_ABORT);
  assign req_take = i_tbl_req.valid && (i_tbl_req.table_id == TABLE_ID) && !abort_due;
  assign req_ok    = (i_tbl_req.op inside {TBL_OP_READ, TBL_OP_WRITE})
                  && (32'(i_tbl_req.index) < ENTRIES);
  assign grant = req_pend_r && !sweeping && !i_rd_valid && !i_ed_rd_valid;
  assign abort_due = abort && (grant || (acc_r != '0) || req_err_r || o_tbl_rsp.valid);

  // An abort is taken like a malformed request: it replaces a waiting access and is answered
  // through the error path.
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
  // Memory ports: sweep, reads, table access
  // ------------------------------------------------------------------------------------------

  // Copy 0 is read by the forwarding path and by table reads, copy 1 by the packet editor; the
  // sweep and every table write go to both in one cycle.
  localparam int unsigned COPIES = 2;

  logic                          mem_we_r;
  logic [ WIDTH-1:0]             mem_wdata_r;
  logic                          ready_r;
  logic [COPIES-1:0]             rd_valid;  // a read of each copy this cycle
  logic [COPIES-1:0][ADDR_W-1:0] rd_index;
  logic [COPIES-1:0][ WIDTH-1:0] mem_rdata;
  logic [COPIES-1:0][ WIDTH-1:0] entry_r;

  assign rd_valid = {i_ed_rd_valid, i_rd_valid};
  assign rd_index = {i_ed_rd_index, i_rd_index};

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
      mem_wdata_r <= req_r.wdata[WIDTH-1:0] & WRITE_MASK;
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
        .WIDTH  (WIDTH),
        .LATENCY(1)
    ) u_entries (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (en_r),
        .i_we   (mem_we_r),
        .i_addr (addr_r),
        .i_wdata(mem_wdata_r),
        .o_rdata(mem_rdata[c])
    );

    // A read during the sweep returns the zero entry.
    always_ff @(posedge i_clk) begin
      if (rd_r[1] || !ready_r) begin
        entry_r[c] <= ready_r ? mem_rdata[c] : '0;
      end
    end
  end

  assign o_rdata    = entry_r[0];
  assign o_ed_rdata = entry_r[1];

  // ------------------------------------------------------------------------------------------
  // Table response
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tbl_rsp <= '0;
    end else begin
      o_tbl_rsp.valid <= req_err_r || acc_r[1];
      if (req_err_r || acc_r[1]) begin
        o_tbl_rsp.tag    <= req_r.tag;
        o_tbl_rsp.index  <= req_r.index;
        o_tbl_rsp.status <= tbl_err_status(req_err_r, req_r.op);
        o_tbl_rsp.rdata  <= (acc_r[1] && req_r.op == TBL_OP_READ) ? TBL_DATA_W'(mem_rdata[0]) : '0;
      end
    end
  end

  // The request's valid and table are decoded at its capture.
  logic unused_req;
  assign unused_req = ^{req_r.valid, req_r.table_id, req_r.index[TBL_INDEX_W-1:ADDR_W]};

  if (WIDTH < TBL_DATA_W) begin : g_unused_wdata
    logic unused_wdata;
    assign unused_wdata = ^req_r.wdata[TBL_DATA_W-1:WIDTH];
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // One access outstanding: no new request while one waits.
  property p_one_access;
    @(posedge i_clk) disable iff (!i_rst_n) req_take && !abort |-> !req_pend_r;
  endproperty
  a_one_access :
  assert property (p_one_access)
  else $error("%m: table request while another waits");

  // A granted access never meets a read of either copy.
  property p_grant_alone;
    @(posedge i_clk) disable iff (!i_rst_n) grant |-> !(|rd_valid);
  endproperty
  a_grant_alone :
  assert property (p_grant_alone)
  else $error("%m: table access granted in a read cycle");
`endif

endmodule
