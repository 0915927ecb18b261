// ita_buffer_alloc: cell allocator and bank writer of the buffer manager.
// Takes one cell word per cycle from the write queue (an entry holds one or two). The core
// words of a cell are staged until the cell is complete (its last word, or the packet's last
// word); the complete cell is then requested as one bank row write, for the next cycle, into
// a cell allocated from the free list of a bank not blocked in that cycle (blocked: read by
// the egress request presented now, or held by a table access), so a cell takes one bank slot
// whatever the core width. With both banks possible the bank with more free rows is chosen
// (bank 0 on a tie). Links the previous cell of the packet to the new one. Closes each packet
// with its stored record, aborting it when no cell can be had or when it ended with an error;
// the cells of an aborted packet go to the free walker as an abort job. Counts write stalls.
// Latency: the bank write request is presented in the cycle the cell's last word is taken (the
// bank writes one cycle later); the link write request one cycle after it; the record shows
// on o_pkt_valid the cycle after the packet's last word.
// Handshakes: write queue i_wq_valid/o_wq_pop (FWFT); free lists i_fl_valid/o_fl_pop;
// records o_pkt_valid/i_pkt_ready; abort jobs o_abort_valid/i_abort_ready. A word waits
// (no pop) while its bank or record space is not available.
module ita_buffer_alloc
  import ita_pkg::*;
  import ita_buffer_pkg::*;
#(
    parameter  ita_pkg::ita_cfg_t CFG        = ita_pkg::ITA_CFG_EDGE_SWITCH,
    localparam int unsigned       CW         = ita_core_bits(CFG),
    localparam int unsigned       CELL_IDX_W = $clog2(ita_num_cells(CFG)),
    localparam int unsigned       ROW_W      = CELL_IDX_W - 1,
    localparam int unsigned       CELL_BITS  = CELL_BYTES * 8
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // write queue from the realigner
    input  logic                               i_wq_valid,
    input  logic              [        CW-1:0] i_wq_data0,
    input  logic              [        CW-1:0] i_wq_data1,
    input  ita_buf_wq_info_t                   i_wq_info,
    output logic                               o_wq_pop,
    // banks that cannot be written in the next cycle
    input  logic              [           1:0] i_blocked,
    // free lists of the two banks
    input  logic              [           1:0] i_fl_valid,
    input  logic              [     ROW_W-1:0] i_fl_row       [2],
    output logic              [           1:0] o_fl_pop,
    input  logic                               i_fl_zero,           // both free counts are zero
    input  logic                               i_fl_pref,           // bank 1 has more free cells
    input  logic                               i_frees_pending,     // cells are on their way back
    // cell write request into one bank, for the next cycle
    output logic                               o_wr_valid,
    output logic                               o_wr_bank,
    output logic              [     ROW_W-1:0] o_wr_addr,
    output logic              [ CELL_BITS-1:0] o_wr_data,
    // cell link write (both link copies), registered
    output logic                               o_link_wr_valid,
    output logic              [CELL_IDX_W-1:0] o_link_wr_addr,
    output logic              [CELL_IDX_W-1:0] o_link_wr_data,
    // stored packets
    output logic                               o_pkt_valid,
    input  logic                               i_pkt_ready,
    output ita_pkt_stored_t                    o_pkt,
    // abort jobs to the free walker
    output logic                               o_abort_valid,
    input  logic                               i_abort_ready,
    output ita_buf_free_job_t                  o_abort,
    // write stall cycles since reset (wraps)
    output logic              [          31:0] o_wr_stalls
);

  localparam int unsigned CWD = ita_cell_words(CFG);
  localparam int unsigned CW_IDX_W = (CWD > 1) ? $clog2(CWD) : 1;
  localparam int unsigned REC_DEPTH = 2;

  if (!ita_cfg_legal(CFG)) begin : g_check_cfg
    $error("%m: illegal configuration record");
  end
  if (CWD > 4) begin : g_check_cell_words
    $error("%m: at most four core words per cell (cell read requests carry two word bits)");
  end

  // ------------------------------------------------------------------------------------------
  // Packet state
  // ------------------------------------------------------------------------------------------

  logic             [CELL_CNT_W-1:0] a_ncell_r;  // cells allocated to the open packet
  logic             [CELL_IDX_W-1:0] a_head_r;
  logic             [CELL_IDX_W-1:0] a_prev_r;  // last cell allocated (link source of the next one)
  logic             [  CW_IDX_W-1:0] a_cw_r;  // next cell word within the current cell
  logic                              a_abort_r;
  ita_drop_reason_e                  a_reason_r;
  ita_pkt_tag_t                      a_tag_r;
  ita_port_t                         a_port_r;
  ita_len_t                          a_len_r;
  logic             [CELL_CNT_W-1:0] a_need_r;
  logic                              a_half_r;  // the second cell word of a two-word entry is due

  // The cell word taken in this cycle and its place in the packet.
  logic                              w_first;
  logic                              w_last;
  logic                              w_exit;  // the word is the entry's last: the entry leaves
  logic             [        CW-1:0] w_data;

  assign w_first = i_wq_info.first && !a_half_r;
  assign w_last  = i_wq_info.last && (a_half_r || !i_wq_info.two);
  assign w_exit  = a_half_r || !i_wq_info.two;
  assign w_data  = a_half_r ? i_wq_data1 : i_wq_data0;

  // State seen by this word: a first word starts from a clean packet.
  logic             [CELL_CNT_W-1:0] eff_ncell;
  logic             [  CW_IDX_W-1:0] eff_cw;
  logic                              eff_abort;
  ita_drop_reason_e                  eff_reason;
  ita_pkt_tag_t                      eff_tag;
  ita_port_t                         eff_port;
  ita_len_t                          eff_len;
  logic             [CELL_CNT_W-1:0] eff_need;

  always_comb begin
    if (w_first) begin
      eff_ncell  = '0;
      eff_cw     = '0;
      eff_abort  = 1'b0;
      eff_reason = DROP_NONE;
      eff_tag    = i_wq_info.tag;
      eff_port   = i_wq_info.port;
      eff_len    = i_wq_info.len;
      eff_need   = i_wq_info.need;
    end else begin
      eff_ncell  = a_ncell_r;
      eff_cw     = a_cw_r;
      eff_abort  = a_abort_r;
      eff_reason = a_reason_r;
      eff_tag    = a_tag_r;
      eff_port   = a_port_r;
      eff_len    = a_len_r;
      eff_need   = a_need_r;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Step decision
  // ------------------------------------------------------------------------------------------

  logic                              rec_full;
  logic                              close_room;
  logic                              live;
  logic                              cell_done;
  logic                              stage_only;
  logic             [           1:0] bank_ok;
  logic                              any_ok;
  logic                              bank_sel;
  logic                              exhaust;
  logic                              step;
  logic                              do_alloc;
  logic                              abort_now;
  logic                              stall;
  ita_drop_reason_e                  exhaust_reason;
  logic             [CELL_IDX_W-1:0] new_cell;
  logic             [CELL_CNT_W-1:0] ncell_after;
  logic             [CELL_IDX_W-1:0] head_after;
  logic                              pkt_aborted;
  ita_drop_reason_e                  pkt_reason;

  // A closing word needs room for its record and, if it may abort, for its abort job; both
  // are asked for in every case so that the condition stays on registers.
  assign close_room = !rec_full && !o_abort_valid;

  // A live word carries data of a packet still being stored; the cell is complete with its
  // last core word or with the packet's last word.
  assign live = !eff_abort;
  assign cell_done = live && ((32'(eff_cw) == CWD - 1) || w_last);
  assign stage_only = live && !cell_done;
  // Bank choice for the next cycle: a bank that is not blocked then and shows a free row; with
  // both, the one with more free rows (i_fl_pref, registered).
  assign bank_ok[0] = !i_blocked[0] && i_fl_valid[0];
  assign bank_ok[1] = !i_blocked[1] && i_fl_valid[1];
  assign any_ok = |bank_ok;
  assign bank_sel = (&bank_ok) ? i_fl_pref : bank_ok[1];
  // No free cell at a packet's start: it is dropped at once, even with cells on their way back
  // (it holds no cell, so nothing is lost but the frame). A later cell of a packet with none
  // free and none coming back cannot continue; with cells only in the bank being read, or
  // returns in progress, it waits instead, so a partly written packet is not given up while
  // its cells can still be had.
  assign exhaust = cell_done && !any_ok && i_fl_zero && (!i_frees_pending || eff_ncell == '0);

  assign step = i_wq_valid && (!w_last || close_room) && (stage_only || !live || any_ok || exhaust);
  assign do_alloc = step && cell_done && any_ok;
  assign abort_now = step && exhaust;
  // A complete cell of a live packet that no bank can take in the next cycle.
  assign stall = i_wq_valid && cell_done && !any_ok && !exhaust;

  // No head cell: the frame never got a cell at its start.
  assign exhaust_reason = (eff_ncell == '0) ? DROP_BUFFER_FULL : DROP_ABORT_EXHAUSTED;

  // Cell pointer layout: bit 0 is the bank, the bits above it the row.
  assign new_cell = {i_fl_row[bank_sel], bank_sel};
  assign ncell_after = eff_ncell + CELL_CNT_W'(do_alloc);
  assign head_after = (do_alloc && eff_ncell == '0) ? new_cell : a_head_r;

  // First reason wins: an earlier abort, an exhaustion now, then the frame's error mark.
  always_comb begin
    pkt_aborted = 1'b1;
    if (eff_abort) begin
      pkt_reason = eff_reason;
    end else if (abort_now) begin
      pkt_reason = exhaust_reason;
    end else if (i_wq_info.err) begin
      pkt_reason = DROP_RX_ERROR;
    end else begin
      pkt_reason  = DROP_NONE;
      pkt_aborted = 1'b0;
    end
  end

  assign o_wq_pop    = step && w_exit;
  assign o_fl_pop[0] = do_alloc && !bank_sel;
  assign o_fl_pop[1] = do_alloc && bank_sel;

  // ------------------------------------------------------------------------------------------
  // Cell staging and bank write
  // ------------------------------------------------------------------------------------------

  // The cell row: staged words below the current one, the current word at its place. Words
  // past the packet's end in its last cell are left as they come (not part of the frame).
  assign o_wr_valid  = do_alloc;
  assign o_wr_bank   = bank_sel;
  assign o_wr_addr   = i_fl_row[bank_sel];

  if (CWD > 1) begin : g_staging
    logic [CW-1:0] stage_r[CWD-1];

    always_ff @(posedge i_clk) begin
      if (step && stage_only) begin
        stage_r[eff_cw] <= w_data;
      end
    end

    always_comb begin
      for (int unsigned w = 0; w < CWD; w++) begin
        if (w < CWD - 1 && 32'(eff_cw) != w) begin
          o_wr_data[w*CW+:CW] = stage_r[w];
        end else begin
          o_wr_data[w*CW+:CW] = w_data;
        end
      end
    end
  end else begin : g_no_staging
    logic unused_eff_cw;
    assign unused_eff_cw = ^eff_cw;
    assign o_wr_data     = w_data;
  end

  // ------------------------------------------------------------------------------------------
  // State registers
  // ------------------------------------------------------------------------------------------

  logic [CW_IDX_W-1:0] cw_nxt;

  assign cw_nxt = cell_done ? '0 : eff_cw + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_ncell_r  <= '0;
      a_cw_r     <= '0;
      a_abort_r  <= 1'b0;
      a_reason_r <= DROP_NONE;
    end else if (step) begin
      a_ncell_r  <= ncell_after;
      a_cw_r     <= live ? cw_nxt : '0;
      a_abort_r  <= eff_abort || abort_now;
      a_reason_r <= eff_abort ? eff_reason : exhaust_reason;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_half_r <= 1'b0;
    end else if (step) begin
      a_half_r <= !w_exit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step) begin
      a_head_r <= head_after;
      a_tag_r  <= eff_tag;
      a_port_r <= eff_port;
      a_len_r  <= eff_len;
      a_need_r <= eff_need;
    end
  end

  always_ff @(posedge i_clk) begin
    if (do_alloc) begin
      a_prev_r <= new_cell;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Link writes (registered)
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_link_wr_valid <= 1'b0;
    end else begin
      o_link_wr_valid <= do_alloc && (eff_ncell != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (do_alloc) begin
      o_link_wr_addr <= a_prev_r;
      o_link_wr_data <= new_cell;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Records and abort jobs
  // ------------------------------------------------------------------------------------------

  localparam int unsigned REC_COUNT_W = $clog2(REC_DEPTH + 1);

  ita_pkt_stored_t                   rec_in;
  logic                              rec_push;
  logic                              unused_rec_almost_full;
  logic                              unused_rec_empty;
  logic            [REC_COUNT_W-1:0] unused_rec_count;

  assign rec_push = step && w_last;

  always_comb begin
    rec_in = '{
        tag: eff_tag,
        head_cell: (ncell_after != '0) ? CELL_PTR_W'(head_after) : '0,
        cell_count: ncell_after,
        frame_len: eff_len,
        src_port: eff_port,
        aborted: pkt_aborted,
        abort_reason: pkt_reason
    };
  end

  ita_fifo_sync #(
      .WIDTH($bits(ita_pkt_stored_t)),
      .DEPTH(REC_DEPTH)
  ) u_records (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (rec_push),
      .i_data       (rec_in),
      .o_full       (rec_full),
      .o_almost_full(unused_rec_almost_full),
      .o_valid      (o_pkt_valid),
      .o_data       (o_pkt),
      .i_pop        (o_pkt_valid && i_pkt_ready),
      .o_empty      (unused_rec_empty),
      .o_count      (unused_rec_count)
  );

  // An aborted packet returns its allocated cells.
  logic abort_push;

  assign abort_push = step && w_last && pkt_aborted;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_abort_valid <= 1'b0;
    end else begin
      o_abort_valid <= abort_push || (o_abort_valid && !i_abort_ready);
    end
  end

  always_ff @(posedge i_clk) begin
    if (abort_push) begin
      o_abort <= '{head: (ncell_after != '0) ? CELL_PTR_W'(head_after) : '0, count: ncell_after};
    end
  end

  // ------------------------------------------------------------------------------------------
  // Write stall count
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wr_stalls <= '0;
    end else if (stall) begin
      o_wr_stalls <= o_wr_stalls + 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The allocator never writes a blocked bank.
  property p_write_unblocked;
    @(posedge i_clk) disable iff (!i_rst_n) o_wr_valid |-> !i_blocked[o_wr_bank];
  endproperty
  a_write_unblocked :
  assert property (p_write_unblocked)
  else $error("%m: cell word written into a blocked bank");

  // Bank preference: with both banks able to take the write it goes to the one with more free
  // rows (bank 1 only when its count is larger); with one, to that one.
  property p_bank_preference;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_wr_valid |-> ((&bank_ok) ? (o_wr_bank == i_fl_pref) : bank_ok[o_wr_bank]);
  endproperty
  a_bank_preference :
  assert property (p_bank_preference)
  else $error("%m: cell written into bank %0d against the bank preference", o_wr_bank);

  // A stall is counted only while no bank can take a complete cell.
  property p_stall_no_bank;
    @(posedge i_clk) disable iff (!i_rst_n) stall |-> !do_alloc && (bank_ok == 2'b00);
  endproperty
  a_stall_no_bank :
  assert property (p_stall_no_bank)
  else $error("%m: write stall counted with a bank free");

  // A packet never holds more cells than its frame needs.
  property p_cells_within_need;
    @(posedge i_clk) disable iff (!i_rst_n) step |-> ncell_after <= eff_need;
  endproperty
  a_cells_within_need :
  assert property (p_cells_within_need)
  else $error("%m: more cells than the frame needs");

  // Words arrive packet by packet: a first word only outside a packet, a continuation only
  // inside one; a two-word entry always closes its packet.
  logic open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (step) begin
      open_r <= !w_last;
    end
  end

  property p_packet_order;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_wq_valid |-> (w_first ? !open_r : open_r) && (!i_wq_info.two || i_wq_info.last);
  endproperty
  a_packet_order :
  assert property (p_packet_order)
  else $error("%m: write-queue entry out of packet order");

  // A completed packet holds exactly the cells of its frame.
  property p_complete_cells;
    @(posedge i_clk) disable iff (!i_rst_n) rec_push && !pkt_aborted |-> ncell_after == eff_need;
  endproperty
  a_complete_cells :
  assert property (p_complete_cells)
  else $error("%m: stored packet with %0d cells for a %0d-cell frame", ncell_after, eff_need);

  logic abort_stall;
  logic pkt_stall;

  assign abort_stall = o_abort_valid && !i_abort_ready;
  assign pkt_stall   = o_pkt_valid && !i_pkt_ready;

  // The payload of a stalled transfer, one cycle later.
  logic              abort_stall_q;
  ita_buf_free_job_t abort_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_stall_q <= 1'b0;
    end else begin
      abort_stall_q <= abort_stall;
    end
  end

  always_ff @(posedge i_clk) begin
    abort_q <= o_abort;
  end

  property p_abort_stable;
    @(posedge i_clk) disable iff (!i_rst_n) abort_stall_q |-> o_abort_valid && (o_abort == abort_q);
  endproperty
  a_abort_stable :
  assert property (p_abort_stable)
  else $error("%m: abort job changed or withdrawn while stalled");

  // The payload of a stalled transfer, one cycle later.
  logic            pkt_stall_q;
  ita_pkt_stored_t pkt_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_stall_q <= 1'b0;
    end else begin
      pkt_stall_q <= pkt_stall;
    end
  end

  always_ff @(posedge i_clk) begin
    pkt_q <= o_pkt;
  end

  property p_pkt_stable;
    @(posedge i_clk) disable iff (!i_rst_n) pkt_stall_q |-> o_pkt_valid && (o_pkt == pkt_q);
  endproperty
  a_pkt_stable :
  assert property (p_pkt_stable)
  else $error("%m: stored-packet record changed or withdrawn while stalled");

  property p_pop_one_bank;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_fl_pop != 2'b11) && (!o_fl_pop[0] || i_fl_valid[0]) && (!o_fl_pop[1] || i_fl_valid[1]);
  endproperty
  a_pop_one_bank :
  assert property (p_pop_one_bank)
  else $error("%m: free-list pop without a free row");
`endif

endmodule
