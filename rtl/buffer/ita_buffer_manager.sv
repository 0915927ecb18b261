// ita_buffer_manager: packet buffer of Itasca-ESW: 64-byte cells in two one-port banks.
// Writes every core-bus packet realigned to cell boundaries (byte 0 of the frame at byte 0 of
// its head cell), a whole cell (one bank row) at a time into the bank that is not read in that
// cycle, links its cells and issues one ita_pkt_stored_t per bus packet in bus order. Keeps a
// reference count per stored packet (by head cell), decremented by dones and releases, and
// returns the cells of freed and aborted packets to the bank free lists by walking their
// chains. Answers cell reads and the table accesses TBL_BUFFER_CELL, TBL_CELL_LINK and
// TBL_FREE_LIST. Every bank access is decided one cycle ahead, from the egress read request
// presented in the cycle, and registered at the macro pins.
// Cell pointer: bit 0 is the bank, bits above it the row within the bank.
// Latency: cell read response RD_LATENCY = 3 cycles after the request, in request order (its
// data from the read bank's output register through a 2:1 select), with the packet's next
// cell on every word (meaningful on a cell's last word, not for the packet's last cell); stored
// record 4 cycles after the packet's last bus word (5 when that word gives two cell words),
// without stalls.
// Handshakes: bus valid/ready (o_bus_ready registered); stored packets, refsets and releases
// valid/ready (o_refset_ready, o_rel_ready registered); dones and cell-read responses are
// pulses; o_rd_ready is high out of reset (reads always win their bank). Aborted packets are
// freed here: no refset follows their record.
module ita_buffer_manager
  import ita_pkg::*;
  import ita_buffer_pkg::*;
#(
    parameter  ita_pkg::ita_cfg_t CFG        = ita_pkg::ITA_CFG_EDGE_SWITCH,
    localparam int unsigned       CW         = ita_pkg::ita_core_bits(CFG),
    localparam int unsigned       FREE_CNT_W = $clog2(ita_pkg::ita_num_cells(CFG) / 2 + 1)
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
    // releases without transmission from the queue manager (valid/ready)
    input  logic                                              i_rel_valid,
    output logic                                              o_rel_ready,
    input  ita_pkg::ita_tx_done_t                             i_rel,
    // cell reads from the egress dispatcher
    input  logic                                              i_rd_valid,
    output logic                                              o_rd_ready,
    input  ita_pkg::ita_cell_rd_req_t                         i_rd_req,
    output logic                                              o_rd_rsp_valid,
    output logic                      [               CW-1:0] o_rd_rsp_data,
    output ita_pkg::ita_cell_rd_rsp_t                         o_rd_rsp,
    // status: free cells, write stalls, free rows per bank
    output logic                      [ita_pkg::CELL_PTR_W:0] o_free_cells,
    output logic                      [                 31:0] o_wr_stalls,
    output logic                      [       FREE_CNT_W-1:0] o_bank_free   [2],
    // table access: TBL_BUFFER_CELL, TBL_CELL_LINK, TBL_FREE_LIST
    input  ita_pkg::ita_tbl_req_t                             i_tbl_req,
    output ita_pkg::ita_tbl_rsp_t                             o_tbl_rsp
);

  localparam int unsigned RD_LATENCY = 3;
  localparam int unsigned NUM_CELLS = ita_num_cells(CFG);
  localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS);
  localparam int unsigned ROWS = NUM_CELLS / 2;
  localparam int unsigned ROW_W = CELL_IDX_W - 1;
  localparam int unsigned CWD = ita_cell_words(CFG);
  localparam int unsigned WORD_W = (CWD > 1) ? $clog2(CWD) : 0;
  localparam int unsigned CELL_BITS = CELL_BYTES * 8;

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

  logic                      wq_valid;
  logic             [CW-1:0] wq_data0;
  logic             [CW-1:0] wq_data1;
  ita_buf_wq_info_t          wq_info;
  logic                      wq_pop;

  ita_buffer_realign #(
      .CFG(CFG)
  ) u_realign (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_bus_valid(i_bus_valid),
      .o_bus_ready(o_bus_ready),
      .i_bus_data (i_bus_data),
      .i_bus_side (i_bus_side),
      .o_wq_valid (wq_valid),
      .o_wq_data0 (wq_data0),
      .o_wq_data1 (wq_data1),
      .o_wq_info  (wq_info),
      .i_wq_pop   (wq_pop)
  );

  // ------------------------------------------------------------------------------------------
  // Cell read requests
  // ------------------------------------------------------------------------------------------

  // A request presented in cycle t decides the bank accesses of t+1 (registered at the bank's
  // and link copy A's pins); t+1 reads the row and the link; t+2 registers the requested core
  // word and the link word; t+3 shows the response.
  logic                       rd_ready_r;
  logic                       rd_take;
  logic                       rd_bank;
  logic      [           1:0] rd_on_nxt;  // bank read in the next cycle
  logic                       rd1_valid_r;
  logic                       rd1_bank_r;
  logic      [           1:0] rd1_word_r;
  ita_port_t                  rd1_tag_r;
  logic                       rd2_valid_r;
  logic                       rd2_bank_r;
  logic      [           1:0] rd2_word_r;
  ita_port_t                  rd2_tag_r;
  logic                       rsp_valid_r;
  ita_port_t                  rsp_tag_r;
  logic      [CELL_IDX_W-1:0] rsp_next_r;
  logic      [     ROW_W-1:0] rd_row;

  assign o_rd_ready   = rd_ready_r;
  assign rd_take      = i_rd_valid && rd_ready_r;
  assign rd_bank      = i_rd_req.cell_ptr[0];
  assign rd_row       = i_rd_req.cell_ptr[CELL_IDX_W-1:1];
  assign rd_on_nxt[0] = rd_take && !rd_bank;
  assign rd_on_nxt[1] = rd_take && rd_bank;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ready_r  <= 1'b0;
      rd1_valid_r <= 1'b0;
      rd2_valid_r <= 1'b0;
      rsp_valid_r <= 1'b0;
    end else begin
      rd_ready_r  <= 1'b1;
      rd1_valid_r <= rd_take;
      rd2_valid_r <= rd1_valid_r;
      rsp_valid_r <= rd2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_take) begin
      rd1_bank_r <= rd_bank;
      rd1_word_r <= i_rd_req.word;
      rd1_tag_r  <= i_rd_req.tag;
    end
    if (rd1_valid_r) begin
      rd2_bank_r <= rd1_bank_r;
      rd2_word_r <= rd1_word_r;
      rd2_tag_r  <= rd1_tag_r;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Table access
  // ------------------------------------------------------------------------------------------

  logic                  tbl_bank_req;
  logic                  tbl_bank_sel;
  logic                  tbl_bank_we;
  logic [     ROW_W-1:0] tbl_bank_addr;
  logic [ CELL_BITS-1:0] tbl_bank_wdata;
  logic [           1:0] tbl_bank_grant;
  logic [ CELL_BITS-1:0] bank_rdata         [2];
  logic [           1:0] tbl_hold;
  logic                  tbl_link_req;
  logic [CELL_IDX_W-1:0] tbl_link_addr;
  logic [           1:0] tbl_link_grant;
  logic [CELL_IDX_W-1:0] link_rdata         [2];
  logic                  tbl_link_wr_req;
  logic [CELL_IDX_W-1:0] tbl_link_wr_data;
  logic                  tbl_link_wr_grant;
  logic [FREE_CNT_W-1:0] fl_count           [2];
  logic [           1:0] tbl_fl_req;
  logic [     ROW_W-1:0] tbl_fl_pos;
  logic [           1:0] tbl_fl_rsp_valid;
  logic [           1:0] tbl_fl_rsp_live;
  logic [     ROW_W-1:0] tbl_fl_rsp_row     [2];
  logic [           1:0] tbl_fl_ret;
  logic [     ROW_W-1:0] tbl_fl_ret_row;
  logic [           1:0] tbl_fl_ret_done;
  logic [           1:0] tbl_fl_ret_refused;
  // A table return pushed into a bank's free list (observed by the testbench's checker).
  logic [           1:0] fl_ret_push;
  logic [     ROW_W-1:0] fl_ret_row         [2];
  logic                  unused_fl_ret;

  assign unused_fl_ret = ^{fl_ret_push, fl_ret_row[0], fl_ret_row[1]};

  ita_buffer_tbl #(
      .CFG(CFG)
  ) u_tbl (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_tbl_req       (i_tbl_req),
      .o_tbl_rsp       (o_tbl_rsp),
      .o_bank_req      (tbl_bank_req),
      .o_bank_sel      (tbl_bank_sel),
      .o_bank_we       (tbl_bank_we),
      .o_bank_addr     (tbl_bank_addr),
      .o_bank_wdata    (tbl_bank_wdata),
      .i_bank_grant    (|tbl_bank_grant),
      .i_bank_rdata    (bank_rdata),
      .o_hold          (tbl_hold),
      .o_link_req      (tbl_link_req),
      .o_link_addr     (tbl_link_addr),
      .i_link_grant    (tbl_link_grant),
      .i_link_rdata    (link_rdata),
      .o_link_wr_req   (tbl_link_wr_req),
      .o_link_wr_data  (tbl_link_wr_data),
      .i_link_wr_grant (tbl_link_wr_grant),
      .o_fl_req        (tbl_fl_req),
      .o_fl_pos        (tbl_fl_pos),
      .i_fl_rsp_valid  (tbl_fl_rsp_valid),
      .i_fl_rsp_live   (tbl_fl_rsp_live),
      .i_fl_rsp_row    (tbl_fl_rsp_row),
      .o_fl_ret        (tbl_fl_ret),
      .o_fl_ret_row    (tbl_fl_ret_row),
      .i_fl_ret_done   (tbl_fl_ret_done),
      .i_fl_ret_refused(tbl_fl_ret_refused),
      .i_free_cnt      (fl_count),
      .i_wr_stalls     (o_wr_stalls)
  );

  // ------------------------------------------------------------------------------------------
  // Allocator
  // ------------------------------------------------------------------------------------------

  logic              [           1:0] blocked;
  logic              [           1:0] fl_valid;
  logic              [     ROW_W-1:0] fl_row        [2];
  logic              [           1:0] fl_pop;
  logic              [           1:0] fl_zero;
  logic                               fl_pref_r;
  logic                               frees_pending;
  logic                               wr_valid;
  logic                               wr_bank;
  logic              [     ROW_W-1:0] wr_addr;
  logic              [ CELL_BITS-1:0] wr_data;
  logic                               link_wr_valid;
  logic              [CELL_IDX_W-1:0] link_wr_addr;
  logic              [CELL_IDX_W-1:0] link_wr_data;
  logic                               abort_valid;
  logic                               abort_ready;
  ita_buf_free_job_t                  abort_job;

  // A bank read by the egress side in the next cycle or reserved by a table access takes no
  // cell write then.
  assign blocked = rd_on_nxt | tbl_hold;

  ita_buffer_alloc #(
      .CFG(CFG)
  ) u_alloc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wq_valid     (wq_valid),
      .i_wq_data0     (wq_data0),
      .i_wq_data1     (wq_data1),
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
      .o_pkt_valid    (o_pkt_valid),
      .i_pkt_ready    (i_pkt_ready),
      .o_pkt          (o_pkt),
      .o_abort_valid  (abort_valid),
      .i_abort_ready  (abort_ready),
      .o_abort        (abort_job),
      .o_wr_stalls    (o_wr_stalls)
  );

  // ------------------------------------------------------------------------------------------
  // Banks
  // ------------------------------------------------------------------------------------------

  // Per bank, for the next cycle: the egress read, else a table access, else the allocator's
  // write. The allocator never picks a blocked bank, so a granted table access or a read
  // never meets a cell write. The request is registered inside the wrapper, one copy per
  // macro row.
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic                 wr_on;
    logic                 en;
    logic                 we;
    logic [    ROW_W-1:0] addr;
    logic [CELL_BITS-1:0] wdata;

    assign tbl_bank_grant[b] = tbl_bank_req && (tbl_bank_sel == 1'(b)) && !rd_on_nxt[b];
    assign wr_on = wr_valid && (wr_bank == 1'(b));
    assign en = rd_on_nxt[b] || tbl_bank_grant[b] || wr_on;
    assign we = !rd_on_nxt[b] && (tbl_bank_grant[b] ? tbl_bank_we : wr_on);
    assign addr = rd_on_nxt[b] ? rd_row : (tbl_bank_grant[b] ? tbl_bank_addr : wr_addr);
    assign wdata = tbl_bank_grant[b] ? tbl_bank_wdata : wr_data;

    ita_ram_1p #(
        .DEPTH   (ROWS),
        .WIDTH   (CELL_BITS),
        .LATENCY (2),
        .REQ_PIPE(1'b1)
    ) u_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (en),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata(wdata),
        .o_rdata(bank_rdata[b])
    );
  end

  // Response: the banks' output registers (the wrapper's LATENCY = 2, behind its macro-row
  // multiplexer) hold the row read; the response takes the read bank's row and the requested
  // core word of it (a 2:1 and, in Lab-min, a 4:1 select after a register), with the tag and
  // the link word registered beside them. Word bits beyond the cell's words are zero (checked).
  logic [CELL_BITS-1:0] rsp_row;
  logic [       CW-1:0] rsp_word;
  logic                 rsp_bank_r;
  logic [          1:0] rsp_word_r;

  always_ff @(posedge i_clk) begin
    if (rd2_valid_r) begin
      rsp_bank_r <= rd2_bank_r;
      rsp_word_r <= rd2_word_r;
      rsp_tag_r  <= rd2_tag_r;
      rsp_next_r <= link_rdata[0];
    end
  end

  assign rsp_row = bank_rdata[rsp_bank_r];

  if (CWD > 1) begin : g_rsp_word
    if (WORD_W < 2) begin : g_unused_word_bits
      logic unused_word_bits;
      assign unused_word_bits = ^rsp_word_r[1:WORD_W];
    end
    assign rsp_word = rsp_row[rsp_word_r[WORD_W-1:0]*CW+:CW];
  end else begin : g_rsp_cell
    logic unused_word_bits;
    assign unused_word_bits = ^rsp_word_r;
    assign rsp_word         = rsp_row;
  end

  assign o_rd_rsp_valid = rsp_valid_r;
  assign o_rd_rsp_data  = rsp_word;
  assign o_rd_rsp       = '{next_cell: CELL_PTR_W'(rsp_next_r), tag: rsp_tag_r};

  // ------------------------------------------------------------------------------------------
  // Link memories
  // ------------------------------------------------------------------------------------------

  // Both copies take every link write (the allocator's, else a table write in a cycle without
  // one), through their registered write stage. Copy A serves egress reads (and table reads in
  // cycles without one), copy B the free walker (and table reads in cycles it leaves free);
  // both read addresses are registers loaded one cycle ahead.
  logic                  walk_link_en;
  logic [CELL_IDX_W-1:0] walk_link_addr;
  logic                  walk_tbl_grant;
  logic                  link_a_en_r;
  logic [CELL_IDX_W-1:0] link_a_addr_r;
  logic                  lw_en;
  logic [CELL_IDX_W-1:0] lw_addr;
  logic [CELL_IDX_W-1:0] lw_data;

  assign tbl_link_grant[0] = tbl_link_req && !rd_take;
  assign tbl_link_grant[1] = walk_tbl_grant;
  assign tbl_link_wr_grant = tbl_link_wr_req && !link_wr_valid;
  assign lw_en             = link_wr_valid || tbl_link_wr_grant;
  assign lw_addr           = link_wr_valid ? link_wr_addr : tbl_link_addr;
  assign lw_data           = link_wr_valid ? link_wr_data : tbl_link_wr_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_a_en_r <= 1'b0;
    end else begin
      link_a_en_r <= rd_take || tbl_link_grant[0];
    end
  end

  always_ff @(posedge i_clk) begin
    link_a_addr_r <= rd_take ? i_rd_req.cell_ptr[CELL_IDX_W-1:0] : tbl_link_addr;
  end

  ita_ram_1r1w #(
      .DEPTH     (NUM_CELLS),
      .WIDTH     (CELL_IDX_W),
      .DUAL_CLOCK(1'b0),
      .WR_PIPE   (1'b1)
  ) u_link_a (
      .i_clk     (i_clk),
      .i_rd_clk  (1'b0),
      .i_rst_n   (i_rst_n),
      .i_rd_rst_n(i_rst_n),
      .i_wr_en   (lw_en),
      .i_wr_addr (lw_addr),
      .i_wr_data (lw_data),
      .i_rd_en   (link_a_en_r),
      .i_rd_addr (link_a_addr_r),
      .o_rd_data (link_rdata[0])
  );

  ita_ram_1r1w #(
      .DEPTH     (NUM_CELLS),
      .WIDTH     (CELL_IDX_W),
      .DUAL_CLOCK(1'b0),
      .WR_PIPE   (1'b1)
  ) u_link_b (
      .i_clk     (i_clk),
      .i_rd_clk  (1'b0),
      .i_rst_n   (i_rst_n),
      .i_rd_rst_n(i_rst_n),
      .i_wr_en   (lw_en),
      .i_wr_addr (lw_addr),
      .i_wr_data (lw_data),
      .i_rd_en   (walk_link_en),
      .i_rd_addr (walk_link_addr),
      .o_rd_data (link_rdata[1])
  );

  // ------------------------------------------------------------------------------------------
  // Reference counts and free walker
  // ------------------------------------------------------------------------------------------

  logic                               xq_room;
  logic                               zero_valid;
  ita_buf_free_job_t                  zero_job;
  logic                               free_valid;
  ita_buf_free_job_t                  free_job;
  logic                               rel_credit;
  logic                               rel_reserve;
  logic                               rel_settle;
  logic                               rel_free_valid;
  ita_buf_free_job_t                  rel_free_job;
  logic                               refcount_busy;
  logic                               walker_busy;
  logic                               push_valid;
  logic              [CELL_IDX_W-1:0] push_cell;

  ita_buffer_refcount #(
      .CFG(CFG)
  ) u_refcount (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_refset_valid  (i_refset_valid),
      .o_refset_ready  (o_refset_ready),
      .i_refset        (i_refset),
      .i_done_valid    (i_done_valid),
      .i_done          (i_done),
      .i_rel_valid     (i_rel_valid),
      .o_rel_ready     (o_rel_ready),
      .i_rel           (i_rel),
      .i_xq_room       (xq_room),
      .o_zero_valid    (zero_valid),
      .o_zero_job      (zero_job),
      .o_free_valid    (free_valid),
      .o_free_job      (free_job),
      .i_rel_credit    (rel_credit),
      .o_rel_reserve   (rel_reserve),
      .o_rel_settle    (rel_settle),
      .o_rel_free_valid(rel_free_valid),
      .o_rel_free_job  (rel_free_job),
      .o_busy          (refcount_busy)
  );

  ita_buffer_walker #(
      .CFG(CFG)
  ) u_walker (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_free_valid    (free_valid),
      .i_free_job      (free_job),
      .o_rel_credit    (rel_credit),
      .i_rel_reserve   (rel_reserve),
      .i_rel_settle    (rel_settle),
      .i_rel_free_valid(rel_free_valid),
      .i_rel_free_job  (rel_free_job),
      .i_zero_valid    (zero_valid),
      .i_zero_job      (zero_job),
      .i_abort_valid   (abort_valid),
      .o_abort_ready   (abort_ready),
      .i_abort_job     (abort_job),
      .o_xq_room       (xq_room),
      .i_tbl_req       (tbl_link_req && !tbl_link_grant[0]),
      .i_tbl_addr      (tbl_link_addr),
      .o_tbl_grant     (walk_tbl_grant),
      .o_link_rd_en    (walk_link_en),
      .o_link_rd_addr  (walk_link_addr),
      .i_link_rd_data  (link_rdata[1]),
      .o_push_valid    (push_valid),
      .o_push_cell     (push_cell),
      .o_busy          (walker_busy)
  );

  assign frees_pending = walker_busy || refcount_busy || abort_valid;

  // ------------------------------------------------------------------------------------------
  // Free lists
  // ------------------------------------------------------------------------------------------

  for (genvar b = 0; b < 2; b++) begin : g_free_list
    ita_buffer_free_list #(
        .ROWS(ROWS)
    ) u_free_list (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_push         (push_valid && (push_cell[0] == 1'(b))),
        .i_push_row     (push_cell[CELL_IDX_W-1:1]),
        .o_valid        (fl_valid[b]),
        .o_row          (fl_row[b]),
        .i_pop          (fl_pop[b]),
        .o_count        (fl_count[b]),
        .o_zero         (fl_zero[b]),
        .i_tbl_req      (tbl_fl_req[b]),
        .i_tbl_pos      (tbl_fl_pos),
        .o_tbl_rsp_valid(tbl_fl_rsp_valid[b]),
        .o_tbl_rsp_live (tbl_fl_rsp_live[b]),
        .o_tbl_rsp_row  (tbl_fl_rsp_row[b]),
        .i_ret_req      (tbl_fl_ret[b]),
        .i_ret_row      (tbl_fl_ret_row),
        .o_ret_push     (fl_ret_push[b]),
        .o_ret_row      (fl_ret_row[b]),
        .o_ret_done     (tbl_fl_ret_done[b]),
        .o_ret_refused  (tbl_fl_ret_refused[b])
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

  assign o_free_cells   = free_cells_r;
  assign o_bank_free[0] = fl_count[0];
  assign o_bank_free[1] = fl_count[1];

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Bank rule: a cell write never goes to the bank read in the same cycle, nor meets a table
  // access; at most one read and one write per cycle, never in one bank.
  for (genvar b = 0; b < 2; b++) begin : g_bank_check
    property p_bank_conflict;
      @(posedge i_clk) disable iff (!i_rst_n)
      g_bank[b].wr_on |-> !rd_on_nxt[b] && !tbl_bank_grant[b];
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

  // Table reads of copy B, one cycle after their grant.
  logic walk_tbl_grant_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_tbl_grant_r <= 1'b0;
    end else begin
      walk_tbl_grant_r <= walk_tbl_grant;
    end
  end

  // A link word is never read in the cycle its write is presented (the read would return the
  // old one).
  property p_link_read_after_write;
    @(posedge i_clk) disable iff (!i_rst_n)
    link_wr_valid |-> !(link_a_en_r && link_a_addr_r == link_wr_addr)
                      && !(walk_link_en && !walk_tbl_grant_r && walk_link_addr == link_wr_addr);
  endproperty
  a_link_read_after_write :
  assert property (p_link_read_after_write)
  else $error("%m: link word %0d read while being written", link_wr_addr);

  property p_free_cells_range;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(o_free_cells) <= NUM_CELLS;
  endproperty
  a_free_cells_range :
  assert property (p_free_cells_range)
  else $error("%m: free cell count above the buffer size");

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

  // The stored-packet handshake is checked where the record is formed (ita_buffer_alloc);
  // cell ownership and packet life by the checker bound from dv/.
`endif

endmodule
