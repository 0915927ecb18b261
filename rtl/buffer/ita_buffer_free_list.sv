// ita_buffer_free_list: free list of the rows of one packet-buffer bank.
// Out of reset every row is free without RAM initialisation: a counter hands out the rows never
// used since reset (0, 1, ... ROWS-1) first; returned rows go into a ring of ROWS entries (an
// ita_ram_1r1w, registered write stage), handed out after the counter through a four-entry
// output queue that the ring prefetches into, decided one cycle ahead from registered fill
// levels (every ring pin from a register). i_pop comes late: it is the last select of every
// register it changes.
// Table read: entry k counted from the next row handed out (never-used rows fresh + k, then the
// returned rows in order, read from the ring in a cycle without a prefetch): a snapshot of the
// list in the request cycle. Table return of row i_ret_row (i_ret_req): pushed like a returned
// row unless it was free in some cycle from the request to the push (o_ret_refused): a
// never-used row, a row whose slot (from a position memory of every row's last push) is inside
// the ring's live part and holds it, or a row pushed or popped (a pop counted a cycle late)
// meanwhile; the push takes the first cycle after the check without an i_push.
// Handshakes: o_valid/o_row show the next free row (registers), i_pop (only with o_valid) takes
// it; i_push/i_push_row return a row that is not free; one push and one pop per cycle. o_count
// and o_zero are registered: a row counts from the cycle after its push to the cycle after its
// pop, and shows on o_valid three cycles after its push. i_tbl_req (a pulse, one at a time):
// o_tbl_rsp_valid one cycle later for a never-used row, four or more for a returned one.
// i_ret_req comes alone; o_ret_done seven or more cycles later (o_ret_push in its cycle if pushed).
module ita_buffer_free_list #(
    parameter  int unsigned ROWS    = 8192,
    localparam int unsigned ROW_W   = $clog2(ROWS),
    localparam int unsigned COUNT_W = $clog2(ROWS + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    // returned rows
    input  logic               i_push,
    input  logic [  ROW_W-1:0] i_push_row,
    // allocation
    output logic               o_valid,
    output logic [  ROW_W-1:0] o_row,
    input  logic               i_pop,
    // free rows of the bank
    output logic [COUNT_W-1:0] o_count,
    output logic               o_zero,
    // table read of entry i_tbl_pos
    input  logic               i_tbl_req,
    input  logic [  ROW_W-1:0] i_tbl_pos,
    output logic               o_tbl_rsp_valid,
    output logic               o_tbl_rsp_live,   // the entry exists (position below the count)
    output logic [  ROW_W-1:0] o_tbl_rsp_row,
    // table return of a row that is not free
    input  logic               i_ret_req,
    input  logic [  ROW_W-1:0] i_ret_row,
    output logic               o_ret_push,       // the row is pushed in this cycle
    output logic [  ROW_W-1:0] o_ret_row,
    output logic               o_ret_done,       // the return ends (pulse)
    output logic               o_ret_refused     // with o_ret_done: the row was free, not pushed
);

  localparam int unsigned OQ_DEPTH = 4;
  localparam int unsigned OQ_PTR_W = $clog2(OQ_DEPTH);
  localparam int unsigned OQ_CNT_W = $clog2(OQ_DEPTH + 1);

  if (ROWS < 8 || (ROWS & (ROWS - 1)) != 0) begin : g_check_rows
    $error("%m: ROWS (%0d) must be a power of two of at least 8", ROWS);
  end

  // ------------------------------------------------------------------------------------------
  // Rows never used since reset
  // ------------------------------------------------------------------------------------------

  // i_pop comes late (it follows the egress read request through the bank choice): every
  // register it changes takes it as the last select, over values computed from registers.
  logic [COUNT_W-1:0] fresh_r;  // next never-used row; ROWS when all were used
  logic               fresh_left_r;  // fresh_r < ROWS
  logic               fresh_pop;
  logic [COUNT_W-1:0] fresh_inc;

  assign fresh_pop = i_pop && fresh_left_r;
  assign fresh_inc = fresh_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r      <= '0;
      fresh_left_r <= 1'b1;
    end else if (fresh_pop) begin
      fresh_r      <= fresh_inc;
      fresh_left_r <= (fresh_r != COUNT_W'(ROWS - 1));
    end
  end

  // ------------------------------------------------------------------------------------------
  // Ring of returned rows and output queue
  // ------------------------------------------------------------------------------------------

  // Ring: wp_r is the next slot written, rp_r the next slot prefetched; ram_cnt_r counts the
  // slots written and not yet prefetched. A read issued in cycle c (rd_en_r) shows its word on
  // the RAM output in c+1 (rd1_r), which enters the output queue at the end of c+1.
  logic [ROW_W-1:0] wp_r;
  logic [ROW_W-1:0] rp_r;
  logic [COUNT_W-1:0] ram_cnt_r;
  logic rd_en_r;
  logic [ROW_W-1:0] rd_addr_r;
  logic rd_pf_r;  // the read of this cycle is a prefetch (else a table read)
  logic rd1_pf_r;  // a prefetched word is on the RAM output
  logic rd1_tbl_r;  // a table word is on the RAM output
  logic [ROW_W-1:0] ram_rdata;
  logic [ROW_W-1:0] oq_r[OQ_DEPTH];
  logic [OQ_PTR_W-1:0] oq_head_r;
  logic [OQ_PTR_W-1:0] oq_tail_r;
  logic [OQ_CNT_W-1:0] oq_cnt_r;
  logic oq_pop;
  logic [OQ_CNT_W-1:0] oq_cnt_keep;  // output-queue fill after this cycle without a pop
  logic [OQ_CNT_W-1:0] oq_cnt_take;  // ... with one
  logic [OQ_CNT_W-1:0] oq_cnt_nxt;
  logic [COUNT_W-1:0] ram_cnt_nxt;
  logic pf_keep;  // prefetch read in the next cycle without a pop in this one
  logic pf_take;  // ... with one
  logic pf_nxt;  // prefetch read in the next cycle
  logic tbl_rd_nxt;  // table read in the next cycle
  // A push into the ring: a returned row, else a table return in a cycle without one.
  logic push_any;
  logic [ROW_W-1:0] push_row;

  assign push_any = i_push || o_ret_push;
  assign push_row = i_push ? i_push_row : o_ret_row;

  ita_ram_1r1w #(
      .DEPTH     (ROWS),
      .WIDTH     (ROW_W),
      .DUAL_CLOCK(1'b0),
      .WR_PIPE   (1'b1)
  ) u_ring (
      .i_clk     (i_clk),
      .i_rd_clk  (1'b0),
      .i_rst_n   (i_rst_n),
      .i_rd_rst_n(i_rst_n),
      .i_wr_en   (push_any),
      .i_wr_addr (wp_r),
      .i_wr_data (push_row),
      .i_rd_en   (rd_en_r),
      .i_rd_addr (rd_addr_r),
      .o_rd_data (ram_rdata)
  );

  assign oq_pop = i_pop && !fresh_left_r;

  // Fill levels after this cycle. A prefetch of the next cycle must find room in the output
  // queue even if nothing is popped: the queue, the word arriving now and the read of this
  // cycle are all counted.
  // Both outcomes of the pop are computed from registers; oq_pop selects at the end.
  assign oq_cnt_keep = oq_cnt_r + OQ_CNT_W'(rd1_pf_r);
  assign oq_cnt_take = oq_cnt_keep - 1'b1;
  assign oq_cnt_nxt = oq_pop ? oq_cnt_take : oq_cnt_keep;
  assign ram_cnt_nxt = ram_cnt_r + COUNT_W'(push_any) - COUNT_W'(rd_en_r && rd_pf_r);
  assign pf_keep = (ram_cnt_nxt != '0) && (32'(oq_cnt_keep) + 32'(rd_en_r && rd_pf_r) < OQ_DEPTH);
  assign pf_take = (ram_cnt_nxt != '0)
                   && (32'(oq_cnt_keep) + 32'(rd_en_r && rd_pf_r) < OQ_DEPTH + 1);
  assign pf_nxt = oq_pop ? pf_take : pf_keep;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wp_r      <= '0;
      rp_r      <= '0;
      ram_cnt_r <= '0;
      rd_en_r   <= 1'b0;
      rd_pf_r   <= 1'b0;
      rd1_pf_r  <= 1'b0;
      rd1_tbl_r <= 1'b0;
      oq_head_r <= '0;
      oq_tail_r <= '0;
      oq_cnt_r  <= '0;
    end else begin
      wp_r      <= wp_r + ROW_W'(push_any);
      rp_r      <= rp_r + ROW_W'(rd_en_r && rd_pf_r);
      ram_cnt_r <= ram_cnt_nxt;
      rd_en_r   <= pf_nxt || tbl_rd_nxt;
      rd_pf_r   <= pf_nxt;
      rd1_pf_r  <= rd_en_r && rd_pf_r;
      rd1_tbl_r <= rd_en_r && !rd_pf_r;
      oq_head_r <= oq_pop ? (oq_head_r + 1'b1) : oq_head_r;
      oq_tail_r <= oq_tail_r + OQ_PTR_W'(rd1_pf_r);
      oq_cnt_r  <= oq_cnt_nxt;
    end
  end

  // The RAM output is registered into the output queue (no logic in between).
  always_ff @(posedge i_clk) begin
    if (rd1_pf_r) begin
      oq_r[oq_tail_r] <= ram_rdata;
    end
  end

  // The never-used rows go first: the output queue is looked at only once they are gone.
  assign o_valid = fresh_left_r || (oq_cnt_r != '0);
  assign o_row   = fresh_left_r ? fresh_r[ROW_W-1:0] : oq_r[oq_head_r];

  // ------------------------------------------------------------------------------------------
  // Free-row count
  // ------------------------------------------------------------------------------------------

  // The count's increment, decrement and zero tests come from registers; the push and then
  // the late pop select among them (a pop only with a row shown: count_r > 0).
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_inc;
  logic [COUNT_W-1:0] count_dec;
  logic [COUNT_W-1:0] count_keep;  // the count after this cycle without a pop
  logic [COUNT_W-1:0] count_take;  // ... with one
  logic               zero_keep;
  logic               zero_take;

  assign count_inc  = count_r + 1'b1;
  assign count_dec  = count_r - 1'b1;
  assign count_keep = push_any ? count_inc : count_r;
  assign count_take = push_any ? count_r : count_dec;
  assign zero_keep  = !push_any && (count_r == '0);
  assign zero_take  = !push_any && (count_r == COUNT_W'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= COUNT_W'(ROWS);
      o_zero  <= 1'b0;
    end else begin
      count_r <= i_pop ? count_take : count_keep;
      o_zero  <= i_pop ? zero_take : zero_keep;
    end
  end

  assign o_count = count_r;

  // ------------------------------------------------------------------------------------------
  // Table read
  // ------------------------------------------------------------------------------------------

  // In the request cycle: entry k is a never-used row when k is below their number, else
  // returned row j = k - (never-used rows), which sits in ring slot (oldest slot + j); the
  // oldest is the head of the output queue, then the word arriving, then the ring from rp_r.
  // The ring keeps a slot's word until it is written again, which needs ROWS more pushes.
  logic               tq_pend_r;  // a ring read waits for a cycle without a prefetch read
  logic [  ROW_W-1:0] tq_slot_r;
  logic               tq_live_r;
  logic [  ROW_W-1:0] tq_row_r;
  logic [COUNT_W-1:0] n_fresh;
  logic [COUNT_W-1:0] pos;
  logic [  ROW_W-1:0] ret_pos;
  logic [  ROW_W-1:0] oldest_slot;

  typedef enum logic [2:0] {
    RET_IDLE  = 3'd0,
    RET_POS1  = 3'd1,  // the position memory reads r's slot
    RET_POS2  = 3'd2,  // the slot is on the memory output; the live part is registered
    RET_RING  = 3'd3,  // the ring read of the slot waits for a cycle without a prefetch
    RET_CHECK = 3'd4,  // the slot's word is registered: free or not
    RET_PUSH  = 3'd5   // not free: pushed in a cycle without a returned row
  } ita_fl_ret_state_e;

  ita_fl_ret_state_e               ret_st_r;
  logic              [  ROW_W-1:0] ret_row_r;
  logic              [  ROW_W-1:0] pos_rdata;
  logic                            ret_ring_rd;  // the check's ring read is requested
  logic                            ret_hit;  // r is pushed now or was popped in the last cycle
  logic                            push_hit;  // r is pushed in this cycle
  logic                            pop_hit_r;  // r was popped in the last cycle
  logic              [  ROW_W-1:0] hit_row;
  logic                            seen_r;  // r was pushed or popped since the request
  logic              [  ROW_W-1:0] snap_oldest_r;
  logic              [COUNT_W-1:0] snap_nret_r;  // returned rows on the list
  logic                            fresh_hit_r;  // r is a never-used row
  logic              [  ROW_W-1:0] ret_slot_r;
  logic              [  ROW_W-1:0] slot_dist_r;  // slot - oldest slot, modulo ROWS
  logic                            in_live_r;
  logic                            ret_free;  // RET_CHECK: r is free
  logic                            ret_done_r;
  logic                            ret_refused_r;

  assign n_fresh     = fresh_left_r ? (COUNT_W'(ROWS) - fresh_r) : '0;
  assign pos         = COUNT_W'(i_tbl_pos);
  assign ret_pos     = ROW_W'(pos - n_fresh);
  assign oldest_slot = rp_r - ROW_W'(oq_cnt_r) - ROW_W'(rd1_pf_r);
  assign tbl_rd_nxt  = tq_pend_r && !pf_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tq_pend_r       <= 1'b0;
      o_tbl_rsp_valid <= 1'b0;
    end else begin
      tq_pend_r       <= (i_tbl_req && (pos >= n_fresh)) || ret_ring_rd || (tq_pend_r && pf_nxt);
      o_tbl_rsp_valid <= (i_tbl_req && (pos < n_fresh)) || (rd1_tbl_r && (ret_st_r == RET_IDLE));
    end
  end

  // The ring slot of a table read, or of a return's check (straight off the position memory).
  always_ff @(posedge i_clk) begin
    if (i_tbl_req) begin
      tq_slot_r <= oldest_slot + ret_pos;
      tq_live_r <= (pos < count_r);
    end else if (ret_ring_rd) begin
      tq_slot_r <= pos_rdata;
    end
  end

  // The answer: a never-used row, or the ring word registered off the RAM output.
  always_ff @(posedge i_clk) begin
    if (i_tbl_req && (pos < n_fresh)) begin
      tq_row_r <= fresh_r[ROW_W-1:0] + ROW_W'(pos);
    end else if (rd1_tbl_r) begin
      tq_row_r <= ram_rdata;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_addr_r <= pf_nxt ? (rp_r + ROW_W'(rd_en_r && rd_pf_r)) : tq_slot_r;
  end

  assign o_tbl_rsp_live = tq_live_r;
  assign o_tbl_rsp_row  = tq_row_r;

  // ------------------------------------------------------------------------------------------
  // Table return of a row
  // ------------------------------------------------------------------------------------------

  // Position memory: the ring slot of every row's last push (written with the ring, never
  // initialised: a row never pushed since reset is in no live slot, whatever its word says).
  // A return of row r: the position of r is read (RET_POS1, RET_POS2), its ring slot is read
  // through the table-read path (RET_RING), and r is free when it is a never-used row, or its
  // slot lies in the ring's live part (the oldest slot and the returned-row count registered
  // in RET_POS2) and holds r, or r was pushed in any cycle since the request, or popped in
  // any cycle from the request to the one before the check (a pop is counted one cycle after
  // it, off the pop path). The live part only moves forward and a live slot is not written
  // again, so a row that is free when checked and not popped since is found free, and one
  // found not free was not free in any cycle from the request on: a pop of r after RET_POS2 is
  // of a row that the live part held or that was pushed since, so the check and the push need
  // no compare with the pop of their own cycle. Not free: r is pushed in the first cycle
  // without an i_push.

  ita_ram_1r1w #(
      .DEPTH     (ROWS),
      .WIDTH     (ROW_W),
      .DUAL_CLOCK(1'b0),
      .WR_PIPE   (1'b1)
  ) u_pos (
      .i_clk     (i_clk),
      .i_rd_clk  (1'b0),
      .i_rst_n   (i_rst_n),
      .i_rd_rst_n(i_rst_n),
      .i_wr_en   (push_any),
      .i_wr_addr (push_row),
      .i_wr_data (wp_r),
      .i_rd_en   (ret_st_r == RET_POS1),
      .i_rd_addr (ret_row_r),
      .o_rd_data (pos_rdata)
  );

  assign ret_ring_rd = (ret_st_r == RET_POS2);
  assign hit_row     = (ret_st_r == RET_IDLE) ? i_ret_row : ret_row_r;
  assign push_hit    = i_push && (i_push_row == hit_row);
  assign ret_hit     = push_hit || pop_hit_r;
  assign ret_free    = fresh_hit_r || seen_r || ret_hit || (in_live_r && (tq_row_r == ret_row_r));
  assign o_ret_push  = (ret_st_r == RET_PUSH) && !i_push;
  assign o_ret_row   = ret_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_st_r      <= RET_IDLE;
      ret_done_r    <= 1'b0;
      ret_refused_r <= 1'b0;
    end else begin
      ret_done_r    <= 1'b0;
      ret_refused_r <= 1'b0;
      unique case (ret_st_r)
        RET_IDLE: if (i_ret_req) ret_st_r <= RET_POS1;
        RET_POS1: ret_st_r <= RET_POS2;
        RET_POS2: ret_st_r <= RET_RING;
        RET_RING: if (rd1_tbl_r) ret_st_r <= RET_CHECK;
        RET_CHECK: begin
          if (ret_free) begin
            ret_st_r      <= RET_IDLE;
            ret_done_r    <= 1'b1;
            ret_refused_r <= 1'b1;
          end else begin
            ret_st_r <= RET_PUSH;
          end
        end
        RET_PUSH: begin
          if (seen_r || ret_hit) begin
            ret_st_r      <= RET_IDLE;
            ret_done_r    <= 1'b1;
            ret_refused_r <= 1'b1;
          end else if (!i_push) begin
            ret_st_r   <= RET_IDLE;
            ret_done_r <= 1'b1;
          end
        end
        default:  ret_st_r <= RET_IDLE;
      endcase
    end
  end

  // Pushes and pops of r from the request cycle on.
  always_ff @(posedge i_clk) begin
    if (i_ret_req) begin
      ret_row_r <= i_ret_row;
    end
    // A pop of r is compared in its cycle and counted from the next one, off the pop path;
    // the pop of the request cycle is counted from RET_POS1.
    pop_hit_r <= i_pop && (o_row == hit_row);
    if (ret_st_r == RET_IDLE) begin
      seen_r <= push_hit;
    end else begin
      seen_r <= seen_r || ret_hit;
    end
  end

  // The live part of the ring and the never-used rows, registered once (RET_POS2); the slot's
  // distance from the oldest slot one cycle later, its compare with the count one more.
  always_ff @(posedge i_clk) begin
    if (ret_st_r == RET_POS2) begin
      ret_slot_r    <= pos_rdata;
      snap_oldest_r <= oldest_slot;
      snap_nret_r   <= ram_cnt_r + COUNT_W'(rd1_pf_r) + COUNT_W'(oq_cnt_r);
      fresh_hit_r   <= fresh_left_r && (COUNT_W'(ret_row_r) >= fresh_r);
    end
    slot_dist_r <= ret_slot_r - snap_oldest_r;
    in_live_r   <= (COUNT_W'(slot_dist_r) < snap_nret_r);
  end

  assign o_ret_done    = ret_done_r;
  assign o_ret_refused = ret_refused_r;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_pop_valid;
    @(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid;
  endproperty
  a_pop_valid :
  assert property (p_pop_valid)
  else $error("%m: pop of an empty free list");

  property p_push_room;
    @(posedge i_clk) disable iff (!i_rst_n) push_any |-> (count_r != COUNT_W'(ROWS) || i_pop);
  endproperty
  a_push_room :
  assert property (p_push_room)
  else $error("%m: row returned to a full free list");

  property p_count_range;
    @(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(ROWS);
  endproperty
  a_count_range :
  assert property (p_count_range)
  else $error("%m: free count %0d above ROWS", count_r);

  // A visible free row is counted, and the output queue never overflows.
  property p_valid_counted;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (count_r != '0);
  endproperty
  a_valid_counted :
  assert property (p_valid_counted)
  else $error("%m: free row shown with a zero count");

  property p_oq_room;
    @(posedge i_clk) disable iff (!i_rst_n) rd1_pf_r |-> (32'(oq_cnt_r) < OQ_DEPTH) || oq_pop;
  endproperty
  a_oq_room :
  assert property (p_oq_room)
  else $error("%m: free-list output queue overflow");

  // Returned rows in the ring, in flight and queued add up with the never-used ones.
  property p_levels;
    @(posedge i_clk) disable iff (!i_rst_n)
    32'(count_r) == 32'(n_fresh) + 32'(ram_cnt_r) + 32'(rd1_pf_r) + 32'(oq_cnt_r);
  endproperty
  a_levels :
  assert property (p_levels)
  else $error("%m: free count %0d does not match the list's parts", count_r);

  property p_one_tbl_read;
    @(posedge i_clk) disable iff (!i_rst_n) i_tbl_req |-> !tq_pend_r && (ret_st_r == RET_IDLE);
  endproperty
  a_one_tbl_read :
  assert property (p_one_tbl_read)
  else $error("%m: free-list table read while one is waiting");

  // A return comes alone, and its ring read is the only table read in flight.
  property p_ret_alone;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_ret_req |-> (ret_st_r == RET_IDLE) && !tq_pend_r && !(rd_en_r && !rd_pf_r) && !rd1_tbl_r
                  && !i_tbl_req;
  endproperty
  a_ret_alone :
  assert property (p_ret_alone)
  else $error("%m: free-list return while a table access runs");

  // A pushed return never meets a returned row in its cycle (one ring write port).
  property p_ret_push_alone;
    @(posedge i_clk) disable iff (!i_rst_n) o_ret_push |-> !i_push;
  endproperty
  a_ret_push_alone :
  assert property (p_ret_push_alone)
  else $error("%m: table return pushed with a returned row");
`endif

endmodule
