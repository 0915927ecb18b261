// ita_queue_lists: per-queue linked lists of entries (queue manager core).
// An entry is a unicast packet (named by its head cell) or a replicated copy (named by its copy
// descriptor). Each queue keeps its first two entries (head, nxt) with their head cells and cell
// counts, its tail and its entry count in registers; the link RAMs hold, per entry, the next
// entry with its head cell and cell count. One enqueue and one dequeue per cycle:
// L: next states of every queue (the dequeue goes first, so an enqueue into a queue emptied in
//   the same cycle writes the head itself), the link write and prefetch requests.
// C/D1: link write at the old tail, copy RAM write; info and copy RAM reads of the dequeued
//   entry; prefetch F1: link RAM read at the new head.
// D2: RAM outputs into the output register; F2: link word registered. D3: o_deq; F3: the
//   fetched link word becomes nxt. Needs DEQ_MIN_GAP between two dequeues of one queue.
// A table read or write of the info, copy or link RAMs takes a cycle without a dequeue request,
// an enqueue or an info write (the caller's slot); a queue-pointer write takes such a cycle too.
// Latency: o_deq_valid DEQ_LATENCY = 3 cycles after the request; o_dis one cycle after it;
// table read data three cycles after the slot. Handshakes: none (valid only); a dequeue must
// name a non-empty queue (checked).
module ita_queue_lists #(
    parameter  ita_pkg::ita_cfg_t CFG   = ita_pkg::ITA_CFG_EDGE_SWITCH,
    localparam int unsigned       NQ    = ita_pkg::ita_num_queues(CFG),
    localparam int unsigned       NQW   = $clog2(NQ),
    localparam int unsigned       NC    = ita_pkg::ita_num_cells(CFG),
    localparam int unsigned       NCD   = ita_pkg::ita_num_copy_descs(CFG),
    localparam int unsigned       CNT_W = $clog2(NC + NCD + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    // enqueue, L stage
    input logic i_enq_valid,
    input logic [NQW-1:0] i_enq_qid,
    input ita_pkg::ita_entry_t i_enq_entry,
    input ita_pkg::ita_cell_ptr_t i_enq_cell,  // head cell of the entry
    input logic [ita_pkg::CELL_CNT_W-1:0] i_enq_cells,
    input ita_pkg::ita_copy_desc_t i_enq_copy,  // written for a copy entry
    // per-packet information write (registered by the caller)
    input logic i_info_wr,
    input ita_pkg::ita_cell_ptr_t i_info_cell,
    input ita_pkg::ita_pkt_info_t i_info,
    // dequeue request, L stage
    input logic i_deq_valid,  // o_q_nonempty[i_deq_qid]
    input logic [NQW-1:0] i_deq_qid,
    // table read of a RAM in a slot without a dequeue request
    input logic i_tbl_valid,
    input logic i_tbl_copy,  // copy RAMs, else cell RAMs
    input ita_pkg::ita_cell_ptr_t i_tbl_index,
    output ita_pkg::ita_pkt_info_t o_tbl_info,  // three cycles after slot
    output ita_pkg::ita_copy_desc_t o_tbl_copy,
    output ita_pkg::ita_qlink_t o_tbl_link,
    // table write of a RAM entry (info and link word, or copy descriptor and link word)
    input logic i_tbl_wr,
    input ita_pkg::ita_pkt_info_t i_tbl_wr_info,
    input ita_pkg::ita_copy_desc_t i_tbl_wr_copy_info,
    input ita_pkg::ita_qlink_t i_tbl_wr_link,
    // table write of a queue's pointers (a stopped queue, in the slot above)
    input logic i_qptr_wr,
    input ita_queue_pkg::ita_qm_qptr_t i_qptr,
    // table write of a queue's packet count (a stopped queue, in the slot above)
    input logic i_cnt_wr,
    input logic [CNT_W-1:0] i_cnt_pkts,
    // table read of a queue's state (combinational select)
    input logic [NQW-1:0] i_tbl_qid,
    output ita_pkg::ita_entry_t o_tbl_head,
    output ita_pkg::ita_entry_t o_tbl_nxt,
    output logic o_tbl_nxt_ok,
    output ita_pkg::ita_entry_t o_tbl_tail,
    output ita_pkg::ita_qlink_t o_tbl_head_pos,
    output ita_pkg::ita_qlink_t o_tbl_nxt_pos,
    // queue state
    output logic [NQ-1:0] o_q_nonempty,  // registered
    output logic [CNT_W-1:0] o_q_pkts[NQ],  // registered
    // dequeued entry, D1 stage: cells to discharge, copy descriptor to release
    output logic o_dis_valid,
    output logic [NQW-1:0] o_dis_qid,
    output logic [ita_pkg::CELL_CNT_W-1:0] o_dis_cells,
    output logic o_dis_copy,
    output ita_pkg::ita_cell_ptr_t o_dis_index,
    // dequeued entry, D3 stage
    output logic o_deq_valid,
    output ita_pkg::ita_deq_desc_t o_deq
);

  import ita_pkg::*;

  localparam int unsigned CPW = $clog2(NC);  // cell index bits in use
  localparam int unsigned KPW = $clog2(NCD);  // copy index bits in use
  localparam int unsigned LINK_W = $bits(ita_qlink_t);
  localparam int unsigned INFO_W = $bits(ita_pkt_info_t);
  localparam int unsigned COPY_W = $bits(ita_copy_desc_t);

  // ------------------------------------------------------------------------------------------
  // Parameter checks
  // ------------------------------------------------------------------------------------------

  if (NQ < 2 || NQW > QID_W) begin : g_check_queues
    $error("%m: %0d queues do not fit the queue index", NQ);
  end
  if (CPW > CELL_PTR_W || KPW > CELL_PTR_W || NCD < 4) begin : g_check_entries
    $error("%m: %0d cells or %0d copy descriptors do not fit an entry", NC, NCD);
  end
  if (DEQ_MIN_GAP < 4 || DEQ_LATENCY != 3) begin : g_check_gap
    $error("%m: the head prefetch needs DEQ_MIN_GAP >= 4 and DEQ_LATENCY = 3");
  end

  // ------------------------------------------------------------------------------------------
  // Queue state
  // ------------------------------------------------------------------------------------------

  // A queue position: the entry with its head cell and cell count (the link word's layout).
  // Packed arrays: the queue state is flops read at any index and written per queue, never a
  // RAM (at 72 queues of 34 bits it would exceed the 4,096-bit limit on inferred memories).
  // Reset counters are packed too: an unpacked array that is reset becomes a memory in
  // synthesis, whose flops keep the reset only inside their data logic, which a gate-level run
  // from X does not resolve.
  typedef logic [CNT_W-1:0] pkt_cnt_t;
  ita_qlink_t [ NQ-1:0] head_r;  // meaningful while the queue holds an entry
  ita_qlink_t [ NQ-1:0] nxt_r;  // the second entry, meaningful while nxt_ok_r
  logic       [ NQ-1:0] nxt_ok_r;
  ita_entry_t [ NQ-1:0] tail_r;
  pkt_cnt_t   [ NQ-1:0] cnt_r;
  logic       [ NQ-1:0] nonempty_r;
  logic       [ NQ-1:0] enq_hit;
  logic       [ NQ-1:0] deq_hit;
  logic       [ NQ-1:0] fetch_hit;  // the F3 link word lands in this queue
  logic       [ NQ-1:0] left0;  // no entry left after this cycle's dequeue
  logic       [ NQ-1:0] left1;  // one entry left
  ita_qlink_t           enq_pos;  // the enqueued entry as a queue position
  // F3 stage of the prefetch
  logic                 f3_valid_r;
  logic       [NQW-1:0] f3_qid_r;
  ita_qlink_t           f3_link_r;

  assign enq_pos = '{next: i_enq_entry, next_cell: i_enq_cell, next_cells: i_enq_cells};

  // A pointer write names the queue of the table access (i_tbl_qid).
  logic [NQ-1:0] qptr_hit;
  logic [NQ-1:0] cnt_wr_hit;

  for (genvar q = 0; q < NQ; q++) begin : g_queue
    logic is0;
    logic is1;
    logic is2;

    assign is0           = (cnt_r[q] == CNT_W'(0));
    assign is1           = (cnt_r[q] == CNT_W'(1));
    assign is2           = (cnt_r[q] == CNT_W'(2));
    assign enq_hit[q]    = i_enq_valid && (i_enq_qid == NQW'(q));
    assign deq_hit[q]    = i_deq_valid && (i_deq_qid == NQW'(q));
    assign fetch_hit[q]  = f3_valid_r && (f3_qid_r == NQW'(q));
    assign qptr_hit[q]   = i_qptr_wr && (i_tbl_qid == NQW'(q));
    assign cnt_wr_hit[q] = i_cnt_wr && (i_tbl_qid == NQW'(q));
    // Entries left after the dequeue of this cycle, before the enqueue of this cycle.
    assign left0[q]      = is0 || (is1 && deq_hit[q]);
    assign left1[q]      = (is1 && !deq_hit[q]) || (is2 && deq_hit[q]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cnt_r[q]      <= '0;
        nonempty_r[q] <= 1'b0;
        nxt_ok_r[q]   <= 1'b0;
      end else begin
        // A count write comes in a slot: no enqueue or dequeue in its cycle.
        if (cnt_wr_hit[q]) begin
          cnt_r[q] <= i_cnt_pkts;
        end else if (enq_hit[q] && !deq_hit[q]) begin
          cnt_r[q] <= cnt_r[q] + 1'b1;
        end else if (deq_hit[q] && !enq_hit[q]) begin
          cnt_r[q] <= cnt_r[q] - 1'b1;
        end
        if (cnt_wr_hit[q]) begin
          nonempty_r[q] <= (i_cnt_pkts != '0);
        end else begin
          nonempty_r[q] <= enq_hit[q] || !left0[q];
        end
        // nxt is consumed by a dequeue; it is set again directly by an enqueue behind a single
        // entry, or by the prefetch three cycles after a dequeue that left two or more.
        if (qptr_hit[q]) begin
          nxt_ok_r[q] <= i_qptr.nxt_ok;
        end else if ((enq_hit[q] && left1[q]) || fetch_hit[q]) begin
          nxt_ok_r[q] <= 1'b1;
        end else if (deq_hit[q]) begin
          nxt_ok_r[q] <= 1'b0;
        end
      end
    end

    // Head: the enqueued entry into a queue left empty, else the second entry on a dequeue.
    always_ff @(posedge i_clk) begin
      if (qptr_hit[q]) begin
        head_r[q] <= i_qptr.head;
      end else if (enq_hit[q] && left0[q]) begin
        head_r[q] <= enq_pos;
      end else if (deq_hit[q]) begin
        head_r[q] <= nxt_r[q];
      end
    end

    always_ff @(posedge i_clk) begin
      if (qptr_hit[q]) begin
        nxt_r[q] <= i_qptr.nxt;
      end else if (enq_hit[q] && left1[q]) begin
        nxt_r[q] <= enq_pos;
      end else if (fetch_hit[q]) begin
        nxt_r[q] <= f3_link_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (qptr_hit[q]) begin
        tail_r[q] <= i_qptr.tail;
      end else if (enq_hit[q]) begin
        tail_r[q] <= i_enq_entry;
      end
    end

    assign o_q_pkts[q] = cnt_r[q];
  end

  assign o_q_nonempty = nonempty_r;

  // ------------------------------------------------------------------------------------------
  // L stage: requests of the link, info and copy RAMs (all registered)
  // ------------------------------------------------------------------------------------------

  logic                            enq_link;  // the enqueue writes the link word at the old tail
  logic                            deq_fetch;  // the dequeue prefetches the new head's link word
  // C stage: link and copy RAM writes
  logic                            c_link_wr_r;
  ita_entry_t                      c_link_addr_r;
  ita_qlink_t                      c_link_data_r;
  logic                            c_copy_wr_r;
  logic           [       KPW-1:0] c_copy_addr_r;
  ita_copy_desc_t                  c_copy_data_r;
  // D1 / F1 stage: RAM reads
  logic                            d1_deq_r;
  logic                            d1_tbl_r;
  logic           [       NQW-1:0] d1_qid_r;
  ita_qlink_t                      d1_pos_r;  // the dequeued entry
  logic                            d1_info_rd_r;
  logic           [       CPW-1:0] d1_info_addr_r;
  logic                            d1_copy_rd_r;
  logic           [       KPW-1:0] d1_copy_addr_r;
  logic                            f1_valid_r;
  logic           [       NQW-1:0] f1_qid_r;
  logic                            f1_cell_rd_r;  // cell link RAM read
  logic                            f1_copy_rd_r;  // copy link RAM read
  logic           [CELL_PTR_W-1:0] f1_addr_r;
  logic                            f1_copy_sel_r;

  assign enq_link  = |(enq_hit & ~left0 & ~left1);
  assign deq_fetch = |(deq_hit & ~left0 & ~left1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_link_wr_r  <= 1'b0;
      c_copy_wr_r  <= 1'b0;
      d1_deq_r     <= 1'b0;
      d1_tbl_r     <= 1'b0;
      d1_info_rd_r <= 1'b0;
      d1_copy_rd_r <= 1'b0;
      f1_valid_r   <= 1'b0;
      f1_cell_rd_r <= 1'b0;
      f1_copy_rd_r <= 1'b0;
    end else begin
      c_link_wr_r <= enq_link || i_tbl_wr;
      c_copy_wr_r <= (i_enq_valid && i_enq_entry.copy) || (i_tbl_wr && i_tbl_copy);
      d1_deq_r <= i_deq_valid;
      d1_tbl_r <= i_tbl_valid && !i_deq_valid;
      d1_info_rd_r <= i_deq_valid || (i_tbl_valid && !i_tbl_copy);
      d1_copy_rd_r <= (i_deq_valid && head_r[i_deq_qid].next.copy) || (i_tbl_valid && i_tbl_copy);
      f1_valid_r <= deq_fetch;
      f1_cell_rd_r <= i_deq_valid ? (deq_fetch && !nxt_r[i_deq_qid].next.copy)
                                  : (i_tbl_valid && !i_tbl_copy);
      f1_copy_rd_r <= i_deq_valid ? (deq_fetch && nxt_r[i_deq_qid].next.copy)
                                  : (i_tbl_valid && i_tbl_copy);
    end
  end

  // Enqueue: the link word at the old tail, the copy descriptor's data.
  // A table write takes a slot without an enqueue, so it never meets an enqueue's write here.
  always_ff @(posedge i_clk) begin
    if (enq_link) begin
      c_link_addr_r <= tail_r[i_enq_qid];
      c_link_data_r <= enq_pos;
    end else if (i_tbl_wr) begin
      c_link_addr_r <= '{copy: i_tbl_copy, index: i_tbl_index};
      c_link_data_r <= i_tbl_wr_link;
    end
    if (i_enq_valid && i_enq_entry.copy) begin
      c_copy_addr_r <= KPW'(i_enq_entry.index);
      c_copy_data_r <= i_enq_copy;
    end else if (i_tbl_wr) begin
      c_copy_addr_r <= KPW'(i_tbl_index);
      c_copy_data_r <= i_tbl_wr_copy_info;
    end
  end

  // The info RAM's write port: the caller's write, or a table write in its slot.
  logic                    info_wr_en;
  logic          [CPW-1:0] info_wr_addr;
  ita_pkt_info_t           info_wr_data;

  assign info_wr_en   = i_info_wr || (i_tbl_wr && !i_tbl_copy);
  assign info_wr_addr = i_info_wr ? CPW'(i_info_cell) : CPW'(i_tbl_index);
  assign info_wr_data = i_info_wr ? i_info : i_tbl_wr_info;

  // Dequeue or table read: the RAM addresses of D1 and F1.
  always_ff @(posedge i_clk) begin
    if (i_deq_valid) begin
      d1_qid_r       <= i_deq_qid;
      d1_pos_r       <= head_r[i_deq_qid];
      d1_copy_addr_r <= KPW'(head_r[i_deq_qid].next.index);
      f1_qid_r       <= i_deq_qid;
      f1_addr_r      <= nxt_r[i_deq_qid].next.index;
      f1_copy_sel_r  <= nxt_r[i_deq_qid].next.copy;
    end else if (i_tbl_valid) begin
      d1_copy_addr_r <= KPW'(i_tbl_index);
      f1_addr_r      <= i_tbl_index;
      f1_copy_sel_r  <= i_tbl_copy;
    end
  end

  // The info RAM's read address is loaded in every cycle, without a hold: it drives every macro
  // of the array (144 in Edge-switch), and a hold would feed that loaded net back into its own
  // input select. It matters only with d1_info_rd_r, which is set exactly in the cycles after
  // a dequeue request or a table read of the cell RAMs, whose address it then holds.
  always_ff @(posedge i_clk) begin
    d1_info_addr_r <= i_deq_valid ? CPW'(head_r[i_deq_qid].next_cell) : CPW'(i_tbl_index);
  end

  // ------------------------------------------------------------------------------------------
  // C / D1 / F1 stage: RAMs
  // ------------------------------------------------------------------------------------------

  logic [INFO_W-1:0] info_rd_data;
  logic [COPY_W-1:0] copy_rd_data;
  logic [LINK_W-1:0] cell_link_rd_data;
  logic [LINK_W-1:0] copy_link_rd_data;

  // Every RAM takes the wrapper's registered write stage (one copy of the write request per
  // macro row): the packed-row write mask of a register-file tiling otherwise fans out from one
  // flop to every macro of the array. Its bypass keeps the port behaviour of a plain 1R1W.
  // The info RAM is written once per kept or replicated packet at the join (i_info_wr in J + 1)
  // and read at its copies' dequeues, at the earliest in J + 3 (the enqueue's L in J + 1, the
  // flag in J + 2, D1 one cycle after the request), so no read meets its pending write and the
  // RAM has no bypass: its read address (D1, fan-out to every macro) feeds no compare. The
  // caller gives a table read a slot without an info write in the cycle before (i_info_wr).
  ita_ram_1r1w #(
      .DEPTH     (NC),
      .WIDTH     (INFO_W),
      .DUAL_CLOCK(1'b0),
      .WR_PIPE   (1'b1),
      .RD_BYPASS (1'b0)
  ) u_info_ram (
      .i_clk     (i_clk),
      .i_rd_clk  (1'b0),
      .i_rst_n   (i_rst_n),
      .i_rd_rst_n(i_rst_n),
      .i_wr_en   (info_wr_en),
      .i_wr_addr (info_wr_addr),
      .i_wr_data (info_wr_data),
      .i_rd_en   (d1_info_rd_r),
      .i_rd_addr (d1_info_addr_r),
      .o_rd_data (info_rd_data)
  );

  ita_ram_1r1w #(
      .DEPTH     (NCD),
      .WIDTH     (COPY_W),
      .DUAL_CLOCK(1'b0),
      .WR_PIPE   (1'b1)
  ) u_copy_ram (
      .i_clk     (i_clk),
      .i_rd_clk  (1'b0),
      .i_rst_n   (i_rst_n),
      .i_rd_rst_n(i_rst_n),
      .i_wr_en   (c_copy_wr_r),
      .i_wr_addr (c_copy_addr_r),
      .i_wr_data (c_copy_data_r),
      .i_rd_en   (d1_copy_rd_r),
      .i_rd_addr (d1_copy_addr_r),
      .o_rd_data (copy_rd_data)
  );

  ita_ram_1r1w #(
      .DEPTH     (NC),
      .WIDTH     (LINK_W),
      .DUAL_CLOCK(1'b0),
      .WR_PIPE   (1'b1)
  ) u_cell_link_ram (
      .i_clk     (i_clk),
      .i_rd_clk  (1'b0),
      .i_rst_n   (i_rst_n),
      .i_rd_rst_n(i_rst_n),
      .i_wr_en   (c_link_wr_r && !c_link_addr_r.copy),
      .i_wr_addr (CPW'(c_link_addr_r.index)),
      .i_wr_data (c_link_data_r),
      .i_rd_en   (f1_cell_rd_r),
      .i_rd_addr (CPW'(f1_addr_r)),
      .o_rd_data (cell_link_rd_data)
  );

  ita_ram_1r1w #(
      .DEPTH     (NCD),
      .WIDTH     (LINK_W),
      .DUAL_CLOCK(1'b0),
      .WR_PIPE   (1'b1)
  ) u_copy_link_ram (
      .i_clk     (i_clk),
      .i_rd_clk  (1'b0),
      .i_rst_n   (i_rst_n),
      .i_rd_rst_n(i_rst_n),
      .i_wr_en   (c_link_wr_r && c_link_addr_r.copy),
      .i_wr_addr (KPW'(c_link_addr_r.index)),
      .i_wr_data (c_link_data_r),
      .i_rd_en   (f1_copy_rd_r),
      .i_rd_addr (KPW'(f1_addr_r)),
      .o_rd_data (copy_link_rd_data)
  );

  // Discharge and copy-descriptor release from the D1 registers.
  assign o_dis_valid = d1_deq_r;
  assign o_dis_qid   = d1_qid_r;
  assign o_dis_cells = d1_pos_r.next_cells;
  assign o_dis_copy  = d1_pos_r.next.copy;
  assign o_dis_index = d1_pos_r.next.index;

  // ------------------------------------------------------------------------------------------
  // D2 / F2 stage: RAM outputs registered
  // ------------------------------------------------------------------------------------------

  logic                     d2_deq_r;
  logic                     d2_tbl_r;
  logic           [NQW-1:0] d2_qid_r;
  ita_qlink_t               d2_pos_r;
  logic                     f2_valid_r;
  logic           [NQW-1:0] f2_qid_r;
  logic                     f2_copy_sel_r;
  ita_pkt_info_t            info_rd;
  ita_copy_desc_t           copy_rd;
  ita_deq_desc_t            d3_desc_r;
  logic                     d3_deq_r;
  logic                     d3_tbl_r;
  ita_pkt_info_t            d3_tbl_info_r;
  ita_copy_desc_t           d3_tbl_copy_r;
  ita_qlink_t               link_rd;

  assign info_rd = ita_pkt_info_t'(info_rd_data);
  assign copy_rd = ita_copy_desc_t'(copy_rd_data);
  assign link_rd = ita_qlink_t'(f2_copy_sel_r ? copy_link_rd_data : cell_link_rd_data);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d2_deq_r   <= 1'b0;
      d2_tbl_r   <= 1'b0;
      f2_valid_r <= 1'b0;
      d3_deq_r   <= 1'b0;
      d3_tbl_r   <= 1'b0;
      f3_valid_r <= 1'b0;
    end else begin
      d2_deq_r   <= d1_deq_r;
      d2_tbl_r   <= d1_tbl_r;
      f2_valid_r <= f1_valid_r;
      d3_deq_r   <= d2_deq_r;
      d3_tbl_r   <= d2_tbl_r;
      f3_valid_r <= f2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (d1_deq_r) begin
      d2_qid_r <= d1_qid_r;
      d2_pos_r <= d1_pos_r;
    end
    if (f1_valid_r || d1_tbl_r) begin
      f2_qid_r      <= f1_qid_r;
      f2_copy_sel_r <= f1_copy_sel_r;
    end
  end

  // A bridged packet keeps its VID in the edit index: its own copy has no next-hop edit.
  logic [EDIT_IDX_W-1:0] desc_edit_idx;

  assign desc_edit_idx = d2_pos_r.next.copy ? copy_rd.info.edit_idx
                       : (info_rd.bridged ? '0 : info_rd.edit_idx);

  // The dequeued descriptor: the entry's position from the queue registers, the packet's
  // information, and for a copy its own edit index, mirror flag and enqueue timestamp (2:1
  // selects).
  always_ff @(posedge i_clk) begin
    if (d2_deq_r) begin
      d3_desc_r.qid         <= QID_W'(d2_qid_r);
      d3_desc_r.head_cell   <= d2_pos_r.next_cell;
      d3_desc_r.cell_count  <= d2_pos_r.next_cells;
      d3_desc_r.frame_len   <= info_rd.frame_len;
      d3_desc_r.src_port    <= info_rd.src_port;
      d3_desc_r.timestamp   <= d2_pos_r.next.copy ? copy_rd.timestamp : info_rd.timestamp;
      d3_desc_r.action      <= info_rd.trap ? ACT_TRAP : ACT_FORWARD;
      d3_desc_r.trap_reason <= info_rd.trap_reason;
      d3_desc_r.mirror      <= d2_pos_r.next.copy && copy_rd.info.mirror;
      d3_desc_r.trace       <= info_rd.trace;
      d3_desc_r.copy        <= d2_pos_r.next.copy;
      d3_desc_r.edit_idx    <= desc_edit_idx;
      d3_desc_r.hdr         <= info_rd.hdr;
      d3_desc_r.bridged     <= info_rd.bridged;
      d3_desc_r.vid         <= ita_vid_t'(info_rd.edit_idx);
      d3_desc_r.dscp        <= info_rd.dscp;
    end
    if (d2_tbl_r) begin
      d3_tbl_info_r <= info_rd;
      d3_tbl_copy_r <= copy_rd;
    end
    if (f2_valid_r || d2_tbl_r) begin
      f3_qid_r  <= f2_qid_r;
      f3_link_r <= link_rd;
    end
  end

  assign o_deq_valid    = d3_deq_r;
  assign o_deq          = d3_desc_r;
  assign o_tbl_info     = d3_tbl_info_r;
  assign o_tbl_copy     = d3_tbl_copy_r;
  assign o_tbl_link     = f3_link_r;

  // Queue state for the table read.
  assign o_tbl_head     = head_r[i_tbl_qid].next;
  assign o_tbl_nxt      = nxt_r[i_tbl_qid].next;
  assign o_tbl_nxt_ok   = nxt_ok_r[i_tbl_qid];
  assign o_tbl_tail     = tail_r[i_tbl_qid];
  assign o_tbl_head_pos = head_r[i_tbl_qid];
  assign o_tbl_nxt_pos  = nxt_r[i_tbl_qid];

  logic unused_tbl;
  // Lab-min uses fewer index bits than the entry format carries.
  assign unused_tbl = ^{d3_tbl_r, d1_tbl_r, i_info_cell, i_tbl_index, f1_addr_r, c_link_addr_r};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_qids_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    (!i_enq_valid || (32'(i_enq_qid) < NQ)) && (!i_deq_valid || (32'(i_deq_qid) < NQ));
  endproperty
  a_qids_in_range :
  assert property (p_qids_in_range)
  else $error("%m: queue index out of range");

  property p_deq_nonempty;
    @(posedge i_clk) disable iff (!i_rst_n) i_deq_valid |-> nonempty_r[i_deq_qid];
  endproperty
  a_deq_nonempty :
  assert property (p_deq_nonempty)
  else $error("%m: dequeue of empty queue %0d", i_deq_qid);

  // The second entry is in its register whenever a dequeue needs it (DEQ_MIN_GAP kept).
  property p_deq_nxt_ok;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_deq_valid && (cnt_r[i_deq_qid] >= CNT_W'(2)) |-> nxt_ok_r[i_deq_qid];
  endproperty
  a_deq_nxt_ok :
  assert property (p_deq_nxt_ok)
  else $error("%m: dequeue of queue %0d before its second entry was prefetched", i_deq_qid);

  property p_tbl_slot;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_tbl_valid || i_tbl_wr || i_qptr_wr || i_cnt_wr)
        |-> !i_deq_valid && !i_enq_valid && !i_info_wr;
  endproperty
  a_tbl_slot :
  assert property (p_tbl_slot)
  else $error("%m: table read in a dequeue cycle");

  // The link written by an enqueue is never the one prefetched in the same cycle.
  property p_link_no_collision;
    @(posedge i_clk) disable iff (!i_rst_n)
    c_link_wr_r && f1_valid_r |->
      (c_link_addr_r.copy != f1_copy_sel_r) || (c_link_addr_r.index != f1_addr_r);
  endproperty
  a_link_no_collision :
  assert property (p_link_no_collision)
  else $error("%m: link read and write of one entry in one cycle");

  // No dequeue reads the info RAM at the address written in the previous cycle (the info RAM
  // has no bypass): a packet's information is written two cycles before its enqueue's L stage.
  logic           info_wr_q;
  logic [CPW-1:0] info_wr_addr_q;
  always_ff @(posedge i_clk) begin
    info_wr_q      <= info_wr_en;
    info_wr_addr_q <= info_wr_addr;
  end
  property p_info_no_pending_read;
    @(posedge i_clk) disable iff (!i_rst_n)
    d1_info_rd_r && info_wr_q |-> (d1_info_addr_r != info_wr_addr_q);
  endproperty
  a_info_no_pending_read :
  assert property (p_info_no_pending_read)
  else $error("%m: info RAM read of address %0d in the cycle after its write", d1_info_addr_r);

  for (genvar q = 0; q < NQ; q++) begin : g_checks
    // A pointer write finds no prefetch of its queue in flight.
    property p_qptr_alone;
      @(posedge i_clk) disable iff (!i_rst_n)
      qptr_hit[q] |-> !fetch_hit[q] && !(f1_valid_r && (f1_qid_r == NQW'(q)))
                      && !(f2_valid_r && (f2_qid_r == NQW'(q)));
    endproperty
    a_qptr_alone :
    assert property (p_qptr_alone)
    else $error("%m: pointer write of queue %0d while its second entry is fetched", q);

    // While a prefetch is in flight nothing else writes nxt and the queue is not dequeued.
    property p_fetch_alone;
      @(posedge i_clk) disable iff (!i_rst_n)
      fetch_hit[q] |-> !deq_hit[q] && !(enq_hit[q] && left1[q]);
    endproperty
    a_fetch_alone :
    assert property (p_fetch_alone)
    else $error("%m: queue %0d changed its second entry while it was being prefetched", q);

    property p_count_flag;
      @(posedge i_clk) disable iff (!i_rst_n) nonempty_r[q] == (cnt_r[q] != '0);
    endproperty
    a_count_flag :
    assert property (p_count_flag)
    else $error("%m: queue %0d non-empty flag disagrees with its count", q);

    property p_count_range;
      @(posedge i_clk) disable iff (!i_rst_n) 32'(cnt_r[q]) <= NC + NCD;
    endproperty
    a_count_range :
    assert property (p_count_range)
    else $error("%m: queue %0d count above the entry count", q);

    // Two dequeue requests of one queue keep DEQ_MIN_GAP.
    property p_deq_gap;
      @(posedge i_clk) disable iff (!i_rst_n) deq_hit[q] |=> !deq_hit[q] [* (DEQ_MIN_GAP - 1)];
    endproperty
    a_deq_gap :
    assert property (p_deq_gap)
    else $error("%m: two dequeues of queue %0d closer than DEQ_MIN_GAP", q);
  end
`endif

endmodule
