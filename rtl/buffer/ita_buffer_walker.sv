// ita_buffer_walker: free walker of the buffer manager.
// Returns the cells of freed packets to the bank free lists, following each packet's chain
// through its own copy of the link memory (copy B), so that egress reads, which use copy A, are
// never slowed. Jobs come from three queues, in this order: the done queue (packets freed by a
// done; sized from the egress reads so that it cannot overflow, see the buffer chapter), the
// drop queue (refsets with copies = 0, which win a push over an abort job, and aborted
// packets) and the release job queue (packets freed by a release alone; its slots are
// reserved by credits, o_rel_credit, before the release enters the reference-count pipeline).
// Two chains take turns, chain 0 in one cycle and chain 1 in the next. In its turn a chain
// returns its current cell and, when the job has more cells, reads that cell's link; the read
// data is registered into the chain's current cell and into the link read-address register in
// the following cycle (the other chain's turn), so a link read's data never feeds a read
// address in the same cycle. A chain without cells left takes the next job in the cycle before
// its turn. One cell per cycle while both chains hold a job; single-cell packets at one per
// cycle.
// Table reads of copy B take a cycle without a walker read, decided one cycle ahead.
// Latency: a cell is pushed into its free list one cycle after its chain's turn.
// Handshakes: i_free_valid and i_zero_valid (offered only with o_xq_room) are pulses that
// always find room (checked); i_abort_valid/o_abort_ready is valid/ready; i_rel_reserve takes
// a credit (only with o_rel_credit), i_rel_settle gives it back, with i_rel_free_valid when the
// job takes the reserved slot. Link read pins and o_push_* are registers.
module ita_buffer_walker
  import ita_pkg::*;
  import ita_buffer_pkg::*;
#(
    parameter  ita_pkg::ita_cfg_t CFG        = ita_pkg::ITA_CFG_EDGE_SWITCH,
    localparam int unsigned       CELL_IDX_W = $clog2(ita_num_cells(CFG))
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // jobs
    input  logic                               i_free_valid,      // count reached zero
    input  ita_buf_free_job_t                  i_free_job,
    output logic                               o_rel_credit,      // a release job slot is free
    input  logic                               i_rel_reserve,     // ... and taken (pulse)
    input  logic                               i_rel_settle,      // a reservation ends (pulse)
    input  logic                               i_rel_free_valid,  // with its job (pulse)
    input  ita_buf_free_job_t                  i_rel_free_job,
    input  logic                               i_zero_valid,      // refset with copies = 0
    input  ita_buf_free_job_t                  i_zero_job,
    input  logic                               i_abort_valid,     // aborted packet
    output logic                               o_abort_ready,
    input  ita_buf_free_job_t                  i_abort_job,
    output logic                               o_xq_room,         // drop queue can take a job now
    // table read of link copy B: granted for the next cycle
    input  logic                               i_tbl_req,
    input  logic              [CELL_IDX_W-1:0] i_tbl_addr,
    output logic                               o_tbl_grant,
    // link memory copy B, read port (registers)
    output logic                               o_link_rd_en,
    output logic              [CELL_IDX_W-1:0] o_link_rd_addr,
    input  logic              [CELL_IDX_W-1:0] i_link_rd_data,
    // returned cells
    output logic                               o_push_valid,
    output logic              [CELL_IDX_W-1:0] o_push_cell,
    // cells are waiting to be returned
    output logic                               o_busy
);

  localparam int unsigned NA = ita_num_all_ports(CFG);
  // Done-queue bound: the cells of the packets being read when a busy period starts (one per
  // egress port), plus the jobs in service (two chains), at one cell per job at worst.
  localparam int unsigned DQ_BOUND = (NA + 2) * FRAME_MAX_CELLS;
  localparam int unsigned DQ_DEPTH = 1 << $clog2(DQ_BOUND);
  localparam int unsigned XQ_DEPTH = 8;
  // Release job slots: at least the reservations of back-to-back single-cell releases (D0 to
  // the settle, five cycles) so that they free one packet per cycle.
  localparam int unsigned REL_SLOTS = 8;
  localparam int unsigned DQ_COUNT_W = $clog2(DQ_DEPTH + 1);
  localparam int unsigned XQ_COUNT_W = $clog2(XQ_DEPTH + 1);
  localparam int unsigned CHAINS = 2;

  if (!ita_cfg_legal(CFG)) begin : g_check_cfg
    $error("%m: illegal configuration record");
  end

  // ------------------------------------------------------------------------------------------
  // Job queues
  // ------------------------------------------------------------------------------------------

  logic                               dq_full;
  logic                               dq_empty;
  logic                               dq_valid;
  ita_buf_free_job_t                  dq_head;
  logic                               dq_pop;
  logic                               unused_dq_almost_full;
  logic              [DQ_COUNT_W-1:0] dq_count;

  ita_fifo_sync #(
      .WIDTH($bits(ita_buf_free_job_t)),
      .DEPTH(DQ_DEPTH)
  ) u_done_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (i_free_valid),
      .i_data       (i_free_job),
      .o_full       (dq_full),
      .o_almost_full(unused_dq_almost_full),
      .o_valid      (dq_valid),
      .o_data       (dq_head),
      .i_pop        (dq_pop),
      .o_empty      (dq_empty),
      .o_count      (dq_count)
  );

  logic                               xq_full;
  logic                               xq_empty;
  logic                               xq_valid;
  ita_buf_free_job_t                  xq_head;
  logic                               xq_pop;
  logic                               xq_push;
  logic                               unused_xq_almost_full;
  logic              [XQ_COUNT_W-1:0] unused_xq_count;

  // A refset with copies = 0 is offered only while the queue has room (o_xq_room) and always
  // pushes; an abort job pushes in any other cycle with room.
  assign o_abort_ready = !i_zero_valid && !xq_full;
  assign xq_push       = i_zero_valid || (i_abort_valid && o_abort_ready);
  assign o_xq_room     = !xq_full;

  ita_fifo_sync #(
      .WIDTH($bits(ita_buf_free_job_t)),
      .DEPTH(XQ_DEPTH)
  ) u_drop_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (xq_push),
      .i_data       (i_zero_valid ? i_zero_job : i_abort_job),
      .o_full       (xq_full),
      .o_almost_full(unused_xq_almost_full),
      .o_valid      (xq_valid),
      .o_data       (xq_head),
      .i_pop        (xq_pop),
      .o_empty      (xq_empty),
      .o_count      (unused_xq_count)
  );

  // Release jobs: a slot is reserved for every release operation in the reference-count
  // pipeline, so a push always finds room.
  logic              rq_valid;
  ita_buf_free_job_t rq_head;
  logic              rq_pop;
  logic              rq_busy;

  ita_buffer_rel_jobs #(
      .SLOTS(REL_SLOTS)
  ) u_rel_jobs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_credit    (o_rel_credit),
      .i_reserve   (i_rel_reserve),
      .i_settle    (i_rel_settle),
      .i_push_valid(i_rel_free_valid),
      .i_push_job  (i_rel_free_job),
      .o_valid     (rq_valid),
      .o_job       (rq_head),
      .i_pop       (rq_pop),
      .o_busy      (rq_busy)
  );

  // ------------------------------------------------------------------------------------------
  // Chains
  // ------------------------------------------------------------------------------------------

  // turn_r: the chain acting in this cycle; the other one prepares for the next cycle.
  logic turn_r;
  logic [CHAINS-1:0] act_r;  // the chain holds cells to return
  logic [CHAINS-1:0] pend_r;  // its last turn read a link: data now
  logic [CELL_IDX_W-1:0] cur_r[CHAINS];  // cell it returns next
  logic [CELL_CNT_W-1:0] rem_r[CHAINS];  // cells left, cur included
  logic prep;  // the chain preparing (acts next cycle)
  logic take;
  ita_buf_free_job_t job;
  logic link_en_nxt;
  logic [CELL_IDX_W-1:0] link_addr_nxt;

  assign prep   = !turn_r;
  assign take   = !act_r[prep] && (dq_valid || xq_valid || rq_valid);
  assign dq_pop = take && dq_valid;
  assign xq_pop = take && !dq_valid && xq_valid;
  assign rq_pop = take && !dq_valid && !xq_valid;

  always_comb begin
    if (dq_valid) begin
      job = dq_head;
    end else if (xq_valid) begin
      job = xq_head;
    end else begin
      job = rq_head;
    end
  end

  // Link read of the next cycle: the preparing chain's next cell (the link data read in its
  // last turn, arriving now) when it has more cells, or the head of the job it takes; a table
  // read in a cycle the walker leaves free.
  always_comb begin
    link_en_nxt   = 1'b0;
    link_addr_nxt = i_tbl_addr;
    o_tbl_grant   = 1'b0;
    if (act_r[prep]) begin
      link_en_nxt   = (rem_r[prep] > CELL_CNT_W'(1));
      link_addr_nxt = i_link_rd_data;
    end else if (take) begin
      link_en_nxt   = (job.count > CELL_CNT_W'(1));
      link_addr_nxt = job.head[CELL_IDX_W-1:0];
    end
    if (!link_en_nxt && i_tbl_req) begin
      o_tbl_grant   = 1'b1;
      link_addr_nxt = i_tbl_addr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_link_rd_en <= 1'b0;
    end else begin
      o_link_rd_en <= link_en_nxt || o_tbl_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    o_link_rd_addr <= link_addr_nxt;
  end

  // Chain state: the acting chain returns its cell and steps; the preparing chain loads its
  // next cell from the link data or takes a job.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r <= 1'b0;
      act_r  <= '0;
      pend_r <= '0;
    end else begin
      turn_r <= !turn_r;
      if (act_r[turn_r]) begin
        act_r[turn_r]  <= (rem_r[turn_r] > CELL_CNT_W'(1));
        pend_r[turn_r] <= (rem_r[turn_r] > CELL_CNT_W'(1));
      end
      if (act_r[prep]) begin
        pend_r[prep] <= 1'b0;
      end else if (take) begin
        act_r[prep]  <= (job.count != '0);
        pend_r[prep] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (act_r[turn_r]) begin
      rem_r[turn_r] <= rem_r[turn_r] - 1'b1;
    end
    if (act_r[prep]) begin
      cur_r[prep] <= i_link_rd_data;
    end else if (!act_r[prep] && take) begin
      cur_r[prep] <= job.head[CELL_IDX_W-1:0];
      rem_r[prep] <= job.count;
    end
  end

  // Returned cell, registered.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_push_valid <= 1'b0;
    end else begin
      o_push_valid <= act_r[turn_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (act_r[turn_r]) begin
      o_push_cell <= cur_r[turn_r];
    end
  end

  assign o_busy = (|act_r) || o_push_valid || !dq_empty || !xq_empty || rq_busy;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_done_queue_room;
    @(posedge i_clk) disable iff (!i_rst_n) i_free_valid |-> !dq_full;
  endproperty
  a_done_queue_room :
  assert property (p_done_queue_room)
  else $error("%m: done queue overflow");

  // Only dones feed the done queue: it holds at most DQ_BOUND jobs (buffer chapter).
  property p_done_queue_bound;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(dq_count) <= DQ_BOUND;
  endproperty
  a_done_queue_bound :
  assert property (p_done_queue_bound)
  else $error("%m: done queue holds %0d jobs, bound %0d", dq_count, DQ_BOUND);

  property p_drop_queue_room;
    @(posedge i_clk) disable iff (!i_rst_n) i_zero_valid |-> !xq_full;
  endproperty
  a_drop_queue_room :
  assert property (p_drop_queue_room)
  else $error("%m: drop queue overflow");

  // A chain still holding cells when it prepares read its current cell's link in its last
  // turn: the link data of this cycle is its next cell.
  property p_prep_pending;
    @(posedge i_clk) disable iff (!i_rst_n) act_r[prep] |-> pend_r[prep];
  endproperty
  a_prep_pending :
  assert property (p_prep_pending)
  else $error("%m: chain %0d holds cells without its link read", prep);

  logic abort_stall;

  assign abort_stall = i_abort_valid && !o_abort_ready;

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
    abort_q <= i_abort_job;
  end

  property p_abort_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    abort_stall_q |-> i_abort_valid && (i_abort_job == abort_q);
  endproperty
  a_abort_stable :
  assert property (p_abort_stable)
  else $error("%m: abort job changed or withdrawn while stalled");

  property p_job_size;
    @(posedge i_clk) disable iff (!i_rst_n) take |-> job.count <= CELL_CNT_W'(FRAME_MAX_CELLS);
  endproperty
  a_job_size :
  assert property (p_job_size)
  else $error("%m: free job of %0d cells", job.count);
`endif

endmodule
