// ita_buffer_manager: packet buffer of Itasca-ESW: 64-byte cells in two one-port banks.
// Writes every core-bus packet realigned to cell boundaries (byte 0 of the frame at byte 0 of
// its head cell), a whole cell (one bank row) at a time into the bank that is not read in that
// cycle, links its cells, applies the per-port cell limit, and issues one ita_pkt_stored_t per
// bus packet in bus order. Keeps a reference count per stored packet (by head cell) and
// returns the cells of freed and aborted packets to the bank free lists by walking their
// chains. Answers cell reads and the table accesses TBL_BUFFER_CELL, TBL_CELL_LINK and
// TBL_FREE_LIST.
// Cell pointer: bit 0 is the bank, bits above it the row within the bank.
// Latency: cell read response RD_LATENCY = 2 cycles after the request, in request order, with
// the packet's next cell on every word (meaningful on a cell's last word, not for the packet's
// last cell); stored record 4 cycles after the packet's last bus word (5 when that word gives
// two cell words), without stalls.
// Handshakes: bus valid/ready (o_bus_ready registered); stored packets, refsets valid/ready
// (o_refset_ready registered); dones and cell-read responses are pulses; o_rd_ready is high out
// of reset (reads always win their bank). Aborted packets are freed here: no refset follows
// their record.
module ita_buffer_manager
  import ita_pkg::*;
  import ita_buffer_pkg::*;
#(
    parameter  ita_pkg::ita_cfg_t CFG = ita_pkg::ITA_CFG_EDGE_SWITCH,
    localparam int unsigned       CW  = ita_pkg::ita_core_bits(CFG)
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    // core packet bus from the parser's pass-through (valid/ready)
    input  logic                                              i_bus_valid,
    output logic                                              o_bus_ready,
    input  logic                      [               CW-1:0] i_bus_data,
    input  ita_pkg::ita_bus_side_t                            i_bus_side,
    // stored packets to the queue manager (valid/ready), one per bus packet in bus order
    output logic                                              o_pkt_valid,
    input  logic                                              i_pkt_ready,
    output ita_pkg::ita_pkt_stored_t                          o_pkt,
    // reference counts: from the queue manager (valid/ready) and the egress dispatcher (pulse)
    input  logic                                              i_refset_valid,
    output logic                                              o_refset_ready,
    input  ita_pkg::ita_refset_t                              i_refset,
    input  logic                                              i_done_valid,
    input  ita_pkg::ita_tx_done_t                             i_done,
    // cell reads from the egress dispatcher
    input  logic                                              i_rd_valid,
    output logic                                              o_rd_ready,
    input  ita_pkg::ita_cell_rd_req_t                         i_rd_req,
    output logic                                              o_rd_rsp_valid,
    output logic                      [               CW-1:0] o_rd_rsp_data,
    output ita_pkg::ita_cell_rd_rsp_t                         o_rd_rsp,
    // configuration and status
    input  logic                      [ita_pkg::CELL_PTR_W:0] i_port_cell_limit,  // cells per port
    output logic                      [ita_pkg::CELL_PTR_W:0] o_free_cells,
    // table access: TBL_BUFFER_CELL, TBL_CELL_LINK, TBL_FREE_LIST
    input  ita_pkg::ita_tbl_req_t                             i_tbl_req,
    output ita_pkg::ita_tbl_rsp_t                             o_tbl_rsp
);

  localparam int unsigned RD_LATENCY = 2;
  localparam int unsigned NUM_CELLS = ita_num_cells(CFG);
  localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS);
  localparam int unsigned ROWS = NUM_CELLS / 2;
  localparam int unsigned ROW_W = CELL_IDX_W - 1;
  localparam int unsigned CWD = ita_cell_words(CFG);
  localparam int unsigned WORD_W = (CWD > 1) ? $clog2(CWD) : 0;
  localparam int unsigned CELL_BITS = CELL_BYTES * 8;
  localparam int unsigned FREE_CNT_W = $clog2(ROWS + 1);

  // ------------------------------------------------------------------------------------------
  // Parameter checks
  // ------------------------------------------------------------------------------------------

  if (!ita_cfg_legal(CFG)) begin : g_check_cfg
    $error("%m: illegal configuration record");
  end
  if (NUM_CELLS < 4 || NUM_CELLS > (1 << CELL_PTR_W)) begin : g_check_cells
    $error("%m: %0d cells do not fit the cell pointer", NUM_CELLS);
  end
  if (CWD < 1 || CWD > 4) begin : g_check_cell_words
    $error("%m: a cell must be one to four core words (%0d)", CWD);
  end

  // ------------------------------------------------------------------------------------------
  // Writer front end: realignment and admission
  // ------------------------------------------------------------------------------------------

  logic                              wq_valid;
  logic             [        CW-1:0] wq_data;
  ita_buf_wq_info_t                  wq_info;
  logic                              wq_pop;
  logic                              rel_valid;
  ita_port_t                         rel_port;
  logic             [CELL_CNT_W-1:0] rel_amount;

  ita_buffer_realign #(
      .CFG(CFG)
  ) u_realign (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_bus_valid      (i_bus_valid),
      .o_bus_ready      (o_bus_ready),
      .i_bus_data       (i_bus_data),
      .i_bus_side       (i_bus_side),
      .i_port_cell_limit(i_port_cell_limit),
      .i_rel_valid      (rel_valid),
      .i_rel_port       (rel_port),
      .i_rel_amount     (rel_amount),
      .o_wq_valid       (wq_valid),
      .o_wq_data        (wq_data),
      .o_wq_info        (wq_info),
      .i_wq_pop         (wq_pop)
  );

  // ------------------------------------------------------------------------------------------
  // Cell read requests
  // ------------------------------------------------------------------------------------------

  // Request registered in cycle t, bank and link read in t+1, response from the RAM outputs
  // in t+2. The registered request also tells the allocator which bank is taken in t+1.
  // A bank row is a whole cell: the core word is selected from the row at the output.
  logic                       rd_ready_r;
  logic                       rd_take;
  logic                       rd_valid_r;
  logic      [CELL_IDX_W-1:0] rd_cell_r;
  logic      [           1:0] rd_word_r;
  ita_port_t                  rd_tag_r;
  logic                       rd2_valid_r;
  logic                       rd2_bank_r;
  logic      [           1:0] rd2_word_r;
  ita_port_t                  rd2_tag_r;
  logic      [     ROW_W-1:0] rd_row;
  logic      [           1:0] rd_on;

  assign o_rd_ready = rd_ready_r;
  assign rd_take    = i_rd_valid && rd_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ready_r  <= 1'b0;
      rd_valid_r  <= 1'b0;
      rd2_valid_r <= 1'b0;
    end else begin
      rd_ready_r  <= 1'b1;
      rd_valid_r  <= rd_take;
      rd2_valid_r <= rd_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_take) begin
      rd_cell_r <= i_rd_req.cell_ptr[CELL_IDX_W-1:0];
      rd_word_r <= i_rd_req.word;
      rd_tag_r  <= i_rd_req.tag;
    end
    if (rd_valid_r) begin
      rd2_bank_r <= rd_cell_r[0];
      rd2_word_r <= rd_word_r;
      rd2_tag_r  <= rd_tag_r;
    end
  end

  assign rd_row   = rd_cell_r[CELL_IDX_W-1:1];
  assign rd_on[0] = rd_valid_r && !rd_cell_r[0];
  assign rd_on[1] = rd_valid_r && rd_cell_r[0];

  // ------------------------------------------------------------------------------------------
  // Table access
  // ------------------------------------------------------------------------------------------

  logic                  tbl_bank_req;
  logic                  tbl_bank_sel;
  logic                  tbl_bank_we;
  logic [     ROW_W-1:0] tbl_bank_addr;
  logic [ CELL_BITS-1:0] tbl_bank_wdata;
  logic [           1:0] tbl_bank_grant;
  logic [ CELL_BITS-1:0] bank_rdata     [2];
  logic [           1:0] tbl_hold;
  logic                  tbl_link_req;
  logic [CELL_IDX_W-1:0] tbl_link_addr;
  logic [           1:0] tbl_link_grant;
  logic [CELL_IDX_W-1:0] link_rdata     [2];
  logic [FREE_CNT_W-1:0] fl_count       [2];

  ita_buffer_tbl #(
      .CFG(CFG)
  ) u_tbl (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_tbl_req   (i_tbl_req),
      .o_tbl_rsp   (o_tbl_rsp),
      .o_bank_req  (tbl_bank_req),
      .o_bank_sel  (tbl_bank_sel),
      .o_bank_we   (tbl_bank_we),
      .o_bank_addr (tbl_bank_addr),
      .o_bank_wdata(tbl_bank_wdata),
      .i_bank_grant(|tbl_bank_grant),
      .i_bank_rdata(bank_rdata),
      .o_hold      (tbl_hold),
      .o_link_req  (tbl_link_req),
      .o_link_addr (tbl_link_addr),
      .i_link_grant(tbl_link_grant),
      .i_link_rdata(link_rdata),
      .i_free_cnt  (fl_count)
  );

  // ------------------------------------------------------------------------------------------
  // Allocator
  // ------------------------------------------------------------------------------------------

  logic         [           1:0] blocked;
  logic         [           1:0] fl_valid;
  logic         [     ROW_W-1:0] fl_row        [2];
  logic         [           1:0] fl_pop;
  logic         [           1:0] fl_zero;
  logic                          fl_pref_r;
  logic                          frees_pending;
  logic                          wr_valid;
  logic                          wr_bank;
  logic         [     ROW_W-1:0] wr_addr;
  logic         [ CELL_BITS-1:0] wr_data;
  logic                          link_wr_valid;
  logic         [CELL_IDX_W-1:0] link_wr_addr;
  logic         [CELL_IDX_W-1:0] link_wr_data;
  logic                          port_wr_valid;
  logic         [CELL_IDX_W-1:0] port_wr_addr;
  ita_port_t                     port_wr_data;
  logic                          abort_valid;
  logic                          abort_ready;
  ita_buf_job_t                  abort_job;

  // A bank read by the egress side or reserved by a table access takes no cell write.
  assign blocked = rd_on | tbl_hold;

  ita_buffer_alloc #(
      .CFG(CFG)
  ) u_alloc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wq_valid     (wq_valid),
      .i_wq_data      (wq_data),
      .i_wq_info      (wq_info),
      .o_wq_pop       (wq_pop),
      .i_blocked      (blocked),
      .i_fl_valid     (fl_valid),
      .i_fl_row       (fl_row),
      .o_fl_pop       (fl_pop),
      .i_fl_zero      (&fl_zero),
      .i_fl_pref      (fl_pref_r),
      .i_frees_pending(frees_pending),
      .o_wr_valid     (wr_valid),
      .o_wr_bank      (wr_bank),
      .o_wr_addr      (wr_addr),
      .o_wr_data      (wr_data),
      .o_link_wr_valid(link_wr_valid),
      .o_link_wr_addr (link_wr_addr),
      .o_link_wr_data (link_wr_data),
      .o_port_wr_valid(port_wr_valid),
      .o_port_wr_addr (port_wr_addr),
      .o_port_wr_data (port_wr_data),
      .o_pkt_valid    (o_pkt_valid),
      .i_pkt_ready    (i_pkt_ready),
      .o_pkt          (o_pkt),
      .o_abort_valid  (abort_valid),
      .i_abort_ready  (abort_ready),
      .o_abort        (abort_job)
  );

  // ------------------------------------------------------------------------------------------
  // Banks
  // ------------------------------------------------------------------------------------------

  // Per bank and cycle: the egress read, else a table access, else the allocator's write.
  // The allocator never picks a blocked bank, so a granted table access or a read never
  // meets a cell write.
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic                 wr_on;
    logic                 en;
    logic                 we;
    logic [    ROW_W-1:0] addr;
    logic [CELL_BITS-1:0] wdata;

    assign tbl_bank_grant[b] = tbl_bank_req && (tbl_bank_sel == 1'(b)) && !rd_on[b];
    assign wr_on             = wr_valid && (wr_bank == 1'(b));
    assign en                = rd_on[b] || tbl_bank_grant[b] || wr_on;
    assign we                = !rd_on[b] && (tbl_bank_grant[b] ? tbl_bank_we : wr_on);
    assign addr              = rd_on[b] ? rd_row : (tbl_bank_grant[b] ? tbl_bank_addr : wr_addr);
    assign wdata             = tbl_bank_grant[b] ? tbl_bank_wdata : wr_data;

    ita_ram_1p #(
        .DEPTH  (ROWS),
        .WIDTH  (CELL_BITS),
        .LATENCY(1)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (en),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata(wdata),
        .o_rdata(bank_rdata[b])
    );
  end

  // Response straight from the RAM outputs (RD_LATENCY = 2): the row of the bank read, then
  // the requested core word of it. Word bits beyond the cell's words are zero (checked).
  logic [CELL_BITS-1:0] rsp_row;

  assign rsp_row = bank_rdata[rd2_bank_r];

  if (CWD > 1) begin : g_rsp_word
    if (WORD_W < 2) begin : g_unused_word_bits
      logic unused_word_bits;
      assign unused_word_bits = ^rd2_word_r[1:WORD_W];
    end
    assign o_rd_rsp_data = rsp_row[rd2_word_r[WORD_W-1:0]*CW+:CW];
  end else begin : g_rsp_cell
    logic unused_word_bits;
    assign unused_word_bits = ^rd2_word_r;
    assign o_rd_rsp_data    = rsp_row;
  end

  assign o_rd_rsp_valid = rd2_valid_r;
  assign o_rd_rsp       = '{next_cell: CELL_PTR_W'(link_rdata[0]), tag: rd2_tag_r};

  // ------------------------------------------------------------------------------------------
  // Link memories and head-port memory
  // ------------------------------------------------------------------------------------------

  // Both copies take every link write. Copy A serves egress reads (and table reads in cycles
  // without one), copy B the free walker (and table reads in cycles without a walker read).
  logic                       walk_link_en;
  logic      [CELL_IDX_W-1:0] walk_link_addr;
  logic                       link_a_en;
  logic      [CELL_IDX_W-1:0] link_a_addr;
  logic                       link_b_en;
  logic      [CELL_IDX_W-1:0] link_b_addr;
  logic                       port_rd_en;
  logic      [CELL_IDX_W-1:0] port_rd_addr;
  ita_port_t                  port_rd_data;

  assign tbl_link_grant[0] = tbl_link_req && !rd_valid_r;
  assign tbl_link_grant[1] = tbl_link_req && rd_valid_r && !walk_link_en;
  assign link_a_en         = rd_valid_r || tbl_link_grant[0];
  assign link_a_addr       = rd_valid_r ? rd_cell_r : tbl_link_addr;
  assign link_b_en         = walk_link_en || tbl_link_grant[1];
  assign link_b_addr       = walk_link_en ? walk_link_addr : tbl_link_addr;

  ita_ram_1r1w #(
      .DEPTH     (NUM_CELLS),
      .WIDTH     (CELL_IDX_W),
      .DUAL_CLOCK(1'b0)
  ) u_link_a (
      .i_clk    (i_clk),
      .i_rd_clk (1'b0),
      .i_wr_en  (link_wr_valid),
      .i_wr_addr(link_wr_addr),
      .i_wr_data(link_wr_data),
      .i_rd_en  (link_a_en),
      .i_rd_addr(link_a_addr),
      .o_rd_data(link_rdata[0])
  );

  ita_ram_1r1w #(
      .DEPTH     (NUM_CELLS),
      .WIDTH     (CELL_IDX_W),
      .DUAL_CLOCK(1'b0)
  ) u_link_b (
      .i_clk    (i_clk),
      .i_rd_clk (1'b0),
      .i_wr_en  (link_wr_valid),
      .i_wr_addr(link_wr_addr),
      .i_wr_data(link_wr_data),
      .i_rd_en  (link_b_en),
      .i_rd_addr(link_b_addr),
      .o_rd_data(link_rdata[1])
  );

  // Ingress port of every stored packet, by head cell, for the charge release.
  ita_ram_1r1w #(
      .DEPTH     (NUM_CELLS),
      .WIDTH     (PORT_W),
      .DUAL_CLOCK(1'b0)
  ) u_head_port (
      .i_clk    (i_clk),
      .i_rd_clk (1'b0),
      .i_wr_en  (port_wr_valid),
      .i_wr_addr(port_wr_addr),
      .i_wr_data(port_wr_data),
      .i_rd_en  (port_rd_en),
      .i_rd_addr(port_rd_addr),
      .o_rd_data(port_rd_data)
  );

  // ------------------------------------------------------------------------------------------
  // Reference counts and free walker
  // ------------------------------------------------------------------------------------------

  logic                               xq_room;
  logic                               zero_valid;
  ita_buf_free_job_t                  zero_job;
  logic                               free_valid;
  ita_buf_free_job_t                  free_job;
  logic                               refcount_busy;
  logic                               walker_busy;
  logic                               push_valid;
  logic              [CELL_IDX_W-1:0] push_cell;

  ita_buffer_refcount #(
      .CFG(CFG)
  ) u_refcount (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_refset_valid(i_refset_valid),
      .o_refset_ready(o_refset_ready),
      .i_refset      (i_refset),
      .i_done_valid  (i_done_valid),
      .i_done        (i_done),
      .i_xq_room     (xq_room),
      .o_zero_valid  (zero_valid),
      .o_zero_job    (zero_job),
      .o_free_valid  (free_valid),
      .o_free_job    (free_job),
      .o_busy        (refcount_busy)
  );

  ita_buffer_walker #(
      .CFG(CFG)
  ) u_walker (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_free_valid  (free_valid),
      .i_free_job    (free_job),
      .i_zero_valid  (zero_valid),
      .i_zero_job    (zero_job),
      .i_abort_valid (abort_valid),
      .o_abort_ready (abort_ready),
      .i_abort_job   (abort_job),
      .o_xq_room     (xq_room),
      .o_link_rd_en  (walk_link_en),
      .o_link_rd_addr(walk_link_addr),
      .i_link_rd_data(link_rdata[1]),
      .o_port_rd_en  (port_rd_en),
      .o_port_rd_addr(port_rd_addr),
      .i_port_rd_data(port_rd_data),
      .o_push_valid  (push_valid),
      .o_push_cell   (push_cell),
      .o_rel_valid   (rel_valid),
      .o_rel_port    (rel_port),
      .o_rel_amount  (rel_amount),
      .o_busy        (walker_busy)
  );

  assign frees_pending = walker_busy || refcount_busy || abort_valid;

  // ------------------------------------------------------------------------------------------
  // Free lists
  // ------------------------------------------------------------------------------------------

  for (genvar b = 0; b < 2; b++) begin : g_free_list
    ita_buffer_free_list #(
        .ROWS(ROWS)
    ) u_free_list (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_push    (push_valid && (push_cell[0] == 1'(b))),
        .i_push_row(push_cell[CELL_IDX_W-1:1]),
        .o_valid   (fl_valid[b]),
        .o_row     (fl_row[b]),
        .i_pop     (fl_pop[b]),
        .o_count   (fl_count[b]),
        .o_zero    (fl_zero[b])
    );
  end

  logic [CELL_PTR_W:0] free_cells_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fl_pref_r    <= 1'b0;
      free_cells_r <= (CELL_PTR_W + 1)'(NUM_CELLS);
    end else begin
      fl_pref_r    <= (fl_count[1] > fl_count[0]);
      free_cells_r <= (CELL_PTR_W + 1)'(fl_count[0]) + (CELL_PTR_W + 1)'(fl_count[1]);
    end
  end

  assign o_free_cells = free_cells_r;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Bank rule: a cell write never goes to the bank read in the same cycle, nor meets a table
  // access; at most one read and one write per cycle, never in one bank.
  for (genvar b = 0; b < 2; b++) begin : g_bank_check
    property p_bank_conflict;
      @(posedge i_clk) disable iff (!i_rst_n) g_bank[b].wr_on |-> !rd_on[b] && !tbl_bank_grant[b];
    endproperty
    a_bank_conflict :
    assert property (p_bank_conflict)
    else $error("%m: cell write and another access in bank %0d", b);
  end

  // Fixed read latency: a response for every request, RD_LATENCY cycles later.
  property p_rd_latency;
    @(posedge i_clk) disable iff (!i_rst_n) rd_take |-> ##RD_LATENCY o_rd_rsp_valid;
  endproperty
  a_rd_latency :
  assert property (p_rd_latency)
  else $error("%m: cell read response not RD_LATENCY cycles after its request");

  property p_rd_rsp_requested;
    @(posedge i_clk) disable iff (!i_rst_n) o_rd_rsp_valid |-> $past(
        rd_take, RD_LATENCY
    );
  endproperty
  a_rd_rsp_requested :
  assert property (p_rd_rsp_requested)
  else $error("%m: cell read response without a request");

  property p_rd_req_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    rd_take |-> (32'(i_rd_req.cell_ptr) < NUM_CELLS) && (32'(i_rd_req.word) < CWD);
  endproperty
  a_rd_req_range :
  assert property (p_rd_req_range)
  else
    $error(
        "%m: cell read of cell %0d word %0d beyond the buffer", i_rd_req.cell_ptr, i_rd_req.word
    );

  // A link word is never read in the cycle it is written (the read would return the old one).
  property p_link_read_after_write;
    @(posedge i_clk) disable iff (!i_rst_n)
    link_wr_valid |-> !(rd_valid_r && rd_cell_r == link_wr_addr)
                      && !(walk_link_en && walk_link_addr == link_wr_addr);
  endproperty
  a_link_read_after_write :
  assert property (p_link_read_after_write)
  else $error("%m: link word %0d read while being written", link_wr_addr);

  // Cell ownership: a simulation-only bitmap of allocated cells. A cell is allocated only
  // when free and returned only when allocated, so none is lost or returned twice; the free
  // counts and the bitmap always add up to the whole buffer.
  logic                         own_q           [NUM_CELLS];
  int unsigned                  own_count_q;
  logic                         chk_alloc;
  logic        [CELL_IDX_W-1:0] chk_alloc_cell;
  logic                         chk_alloc_owned;
  logic                         chk_free_owned;

  assign chk_alloc       = |fl_pop;
  assign chk_alloc_cell  = fl_pop[1] ? {fl_row[1], 1'b1} : {fl_row[0], 1'b0};
  assign chk_alloc_owned = own_q[chk_alloc_cell];
  assign chk_free_owned  = own_q[push_cell];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned c = 0; c < NUM_CELLS; c++) begin
        own_q[c] <= 1'b0;
      end
      own_count_q <= 0;
    end else begin
      if (chk_alloc) begin
        own_q[chk_alloc_cell] <= 1'b1;
      end
      if (push_valid) begin
        own_q[push_cell] <= 1'b0;
      end
      own_count_q <= own_count_q + 32'(chk_alloc) - 32'(push_valid);
    end
  end

  property p_alloc_free_cell;
    @(posedge i_clk) disable iff (!i_rst_n) chk_alloc |-> !chk_alloc_owned;
  endproperty
  a_alloc_free_cell :
  assert property (p_alloc_free_cell)
  else $error("%m: cell %0d allocated twice", chk_alloc_cell);

  property p_free_owned_cell;
    @(posedge i_clk) disable iff (!i_rst_n) push_valid |-> chk_free_owned;
  endproperty
  a_free_owned_cell :
  assert property (p_free_owned_cell)
  else $error("%m: cell %0d returned while free", push_cell);

  property p_free_count_consistent;
    @(posedge i_clk) disable iff (!i_rst_n)
    own_count_q + 32'(fl_count[0]) + 32'(fl_count[1]) == NUM_CELLS;
  endproperty
  a_free_count_consistent :
  assert property (p_free_count_consistent)
  else
    $error(
        "%m: %0d allocated + %0d + %0d free cells != %0d",
        own_count_q,
        fl_count[0],
        fl_count[1],
        NUM_CELLS
    );

  property p_free_cells_range;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(o_free_cells) <= NUM_CELLS;
  endproperty
  a_free_cells_range :
  assert property (p_free_cells_range)
  else $error("%m: free cell count above the buffer size");

  // Packet state by head cell (simulation only): a refset names a stored, not aborted packet
  // that has had none yet, with its cell count; a done names a packet with copies left.
  ita_buf_chk_pkt_e                  pst_q        [NUM_CELLS];
  logic             [CELL_CNT_W-1:0] pcnt_q       [NUM_CELLS];
  logic             [  REFCNT_W-1:0] pleft_q      [NUM_CELLS];
  logic                              chk_stored;
  logic                              chk_refset;
  logic             [CELL_IDX_W-1:0] chk_rs_head;
  logic             [CELL_IDX_W-1:0] chk_dn_head;
  logic             [CELL_IDX_W-1:0] chk_pk_head;
  ita_buf_chk_pkt_e                  chk_rs_state;
  ita_buf_chk_pkt_e                  chk_dn_state;
  ita_buf_chk_pkt_e                  chk_pk_state;
  logic             [CELL_CNT_W-1:0] chk_rs_count;
  logic             [CELL_CNT_W-1:0] chk_dn_count;
  logic             [  REFCNT_W-1:0] chk_dn_left;

  assign chk_stored = o_pkt_valid && i_pkt_ready && !o_pkt.aborted;
  assign chk_refset = i_refset_valid && o_refset_ready;
  assign chk_pk_head = o_pkt.head_cell[CELL_IDX_W-1:0];
  assign chk_rs_head = i_refset.head_cell[CELL_IDX_W-1:0];
  assign chk_dn_head = i_done.head_cell[CELL_IDX_W-1:0];
  assign chk_pk_state = pst_q[chk_pk_head];
  // A refset may come in the cycle its packet's record is taken.
  assign chk_rs_state = (chk_stored && chk_pk_head == chk_rs_head) ? PKT_STORED
                                                                    : pst_q[chk_rs_head];
  assign chk_rs_count = (chk_stored && chk_pk_head == chk_rs_head) ? o_pkt.cell_count
                                                                    : pcnt_q[chk_rs_head];
  // A done may come in the cycle its packet's refset is taken.
  assign chk_dn_state = (chk_refset && chk_rs_head == chk_dn_head)
                      ? ((i_refset.copies != '0) ? PKT_REFD : PKT_NONE) : pst_q[chk_dn_head];
  assign chk_dn_left  = (chk_refset && chk_rs_head == chk_dn_head)
                      ? REFCNT_W'(i_refset.copies) : pleft_q[chk_dn_head];
  assign chk_dn_count = pcnt_q[chk_dn_head];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned c = 0; c < NUM_CELLS; c++) begin
        pst_q[c] <= PKT_NONE;
      end
    end else begin
      if (chk_stored) begin
        pst_q[chk_pk_head]  <= PKT_STORED;
        pcnt_q[chk_pk_head] <= o_pkt.cell_count;
      end
      if (chk_refset) begin
        pst_q[chk_rs_head]   <= (i_refset.copies != '0) ? PKT_REFD : PKT_NONE;
        pleft_q[chk_rs_head] <= REFCNT_W'(i_refset.copies);
      end
      if (i_done_valid) begin
        pleft_q[chk_dn_head] <= chk_dn_left - 1'b1;
        if (chk_dn_left == REFCNT_W'(1)) begin
          pst_q[chk_dn_head] <= PKT_NONE;
        end
      end
    end
  end

  property p_stored_head_free;
    @(posedge i_clk) disable iff (!i_rst_n) chk_stored |-> chk_pk_state == PKT_NONE;
  endproperty
  a_stored_head_free :
  assert property (p_stored_head_free)
  else $error("%m: stored packet at head cell %0d that is still referenced", chk_pk_head);

  property p_refset_known;
    @(posedge i_clk) disable iff (!i_rst_n)
    chk_refset |-> (chk_rs_state == PKT_STORED) && (chk_rs_count == i_refset.cell_count);
  endproperty
  a_refset_known :
  assert property (p_refset_known)
  else $error("%m: refset for head cell %0d, not a stored packet waiting for one", chk_rs_head);

  property p_done_known;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_done_valid |-> (chk_dn_state == PKT_REFD) && (chk_dn_count == i_done.cell_count);
  endproperty
  a_done_known :
  assert property (p_done_known)
  else $error("%m: done for head cell %0d, not a packet with copies left", chk_dn_head);

  // Table responses: only for this unit's tables, exactly one per request.
  logic tbl_pend_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tbl_pend_q <= 1'b0;
    end else if (o_tbl_rsp.valid) begin
      tbl_pend_q <= 1'b0;
    end else if (i_tbl_req.valid && (i_tbl_req.table_id inside {TBL_BUFFER_CELL, TBL_CELL_LINK,
                                                                 TBL_FREE_LIST})) begin
      tbl_pend_q <= 1'b1;
    end
  end

  property p_tbl_rsp_once;
    @(posedge i_clk) disable iff (!i_rst_n) o_tbl_rsp.valid |-> tbl_pend_q;
  endproperty
  a_tbl_rsp_once :
  assert property (p_tbl_rsp_once)
  else $error("%m: table response without a request for this unit");

  // The stored-packet handshake is checked where the record is formed (ita_buffer_alloc).
`endif

endmodule
