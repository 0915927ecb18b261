// ita_buffer_walker: free walker of the buffer manager.
// Returns the cells of freed packets to the bank free lists, one cell per cycle, following each
// packet's chain through its own copy of the link memory (copy B) so that egress reads, which use
// copy A, are never slowed. Jobs come from two queues: the done queue (packets whose last copy was
// sent; an ita_fifo_sync sized so that it cannot overflow, see the buffer chapter) and the drop
// queue (refsets with copies = 0, which win a push over an abort job, and aborted packets), the
// done queue first. A job starts in the cycle its predecessor's last cell is returned, so
// single-cell packets are freed at one per cycle. A job's charge is released to the realigner's
// port count two cycles after the job starts (the port of a reference-count job is read from the
// head-port memory).
// Latency: a cell is pushed into its free list one cycle after the walker reaches it.
// Handshakes: i_free_valid and i_zero_valid (offered only with o_xq_room) are pulses that
// always find room (checked); i_abort_valid/o_abort_ready is valid/ready. Outputs o_push_*
// and o_rel_* are registered pulses.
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
    input  logic                               i_free_valid,    // count reached zero
    input  ita_buf_free_job_t                  i_free_job,
    input  logic                               i_zero_valid,    // refset with copies = 0
    input  ita_buf_free_job_t                  i_zero_job,
    input  logic                               i_abort_valid,   // aborted packet
    output logic                               o_abort_ready,
    input  ita_buf_job_t                       i_abort_job,
    output logic                               o_xq_room,       // drop queue can take a job now
    // link memory copy B, read port
    output logic                               o_link_rd_en,
    output logic              [CELL_IDX_W-1:0] o_link_rd_addr,
    input  logic              [CELL_IDX_W-1:0] i_link_rd_data,
    // head-port memory, read port
    output logic                               o_port_rd_en,
    output logic              [CELL_IDX_W-1:0] o_port_rd_addr,
    input  ita_port_t                          i_port_rd_data,
    // returned cells
    output logic                               o_push_valid,
    output logic              [CELL_IDX_W-1:0] o_push_cell,
    // charge release
    output logic                               o_rel_valid,
    output ita_port_t                          o_rel_port,
    output logic              [CELL_CNT_W-1:0] o_rel_amount,
    // cells are waiting to be returned
    output logic                               o_busy
);

  localparam int unsigned NA = ita_num_all_ports(CFG);
  // Done-queue bound: the cells of the packets being read when a busy period starts (one per
  // egress port), plus one job in service, at one cell per job at worst.
  localparam int unsigned DQ_BOUND = (NA + 1) * FRAME_MAX_CELLS;
  localparam int unsigned DQ_DEPTH = 1 << $clog2(DQ_BOUND);
  localparam int unsigned XQ_DEPTH = 8;
  localparam int unsigned DQ_COUNT_W = $clog2(DQ_DEPTH + 1);
  localparam int unsigned XQ_COUNT_W = $clog2(XQ_DEPTH + 1);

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
  logic              [DQ_COUNT_W-1:0] unused_dq_count;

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
      .o_count      (unused_dq_count)
  );

  logic                          xq_full;
  logic                          xq_empty;
  logic                          xq_valid;
  ita_buf_job_t                  xq_head;
  logic                          xq_pop;
  logic                          xq_push;
  ita_buf_job_t                  xq_in;
  logic                          unused_xq_almost_full;
  logic         [XQ_COUNT_W-1:0] unused_xq_count;

  // A refset with copies = 0 is offered only while the queue has room (o_xq_room) and always
  // pushes; an abort job pushes in any other cycle with room.
  assign o_abort_ready = !i_zero_valid && !xq_full;
  assign xq_push = i_zero_valid || (i_abort_valid && o_abort_ready);
  assign xq_in = i_zero_valid ?
      '{
          head: i_zero_job.head,
          count: i_zero_job.count,
          port_known: 1'b0,
          port: '0,
          charge: i_zero_job.count
      }
      : i_abort_job;
  assign o_xq_room = !xq_full;

  ita_fifo_sync #(
      .WIDTH($bits(ita_buf_job_t)),
      .DEPTH(XQ_DEPTH)
  ) u_drop_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (xq_push),
      .i_data       (xq_in),
      .o_full       (xq_full),
      .o_almost_full(unused_xq_almost_full),
      .o_valid      (xq_valid),
      .o_data       (xq_head),
      .i_pop        (xq_pop),
      .o_empty      (xq_empty),
      .o_count      (unused_xq_count)
  );

  // ------------------------------------------------------------------------------------------
  // Chain walk
  // ------------------------------------------------------------------------------------------

  logic                          w_act_r;  // a cell is returned in this cycle
  logic                          w_link_r;  // that cell is the link word read in the last cycle
  logic         [CELL_IDX_W-1:0] w_cell_r;  // otherwise it is the head of the job just started
  logic         [CELL_CNT_W-1:0] w_rem_r;  // cells of the job left, this one included
  logic         [CELL_IDX_W-1:0] cur;
  logic                          more;
  logic                          need_job;
  logic                          take;
  ita_buf_job_t                  job;

  assign cur = w_link_r ? i_link_rd_data : w_cell_r;
  assign more = w_act_r && (w_rem_r > CELL_CNT_W'(1));
  assign need_job = !more;
  assign take = need_job && (dq_valid || xq_valid);
  assign dq_pop = take && dq_valid;
  assign xq_pop = take && !dq_valid;
  assign job = dq_valid ?
      '{
          head: dq_head.head,
          count: dq_head.count,
          port_known: 1'b0,
          port: '0,
          charge: dq_head.count
      }
      : xq_head;

  // The next cell's link is read from the cell just reached: the read data feeds the next
  // read address directly, one cell per cycle.
  assign o_link_rd_en = more;
  assign o_link_rd_addr = cur;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_act_r  <= 1'b0;
      w_link_r <= 1'b0;
      w_rem_r  <= '0;
    end else if (more) begin
      w_link_r <= 1'b1;
      w_rem_r  <= w_rem_r - 1'b1;
    end else if (take) begin
      w_act_r  <= (job.count != '0);
      w_link_r <= 1'b0;
      w_rem_r  <= job.count;
    end else begin
      w_act_r  <= 1'b0;
      w_link_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      w_cell_r <= job.head[CELL_IDX_W-1:0];
    end
  end

  // Returned cell, registered.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_push_valid <= 1'b0;
    end else begin
      o_push_valid <= w_act_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_act_r) begin
      o_push_cell <= cur;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Charge release
  // ------------------------------------------------------------------------------------------

  logic                       rel1_valid_r;
  logic                       rel1_known_r;
  ita_port_t                  rel1_port_r;
  logic      [CELL_CNT_W-1:0] rel1_amount_r;

  assign o_port_rd_en   = take && !job.port_known;
  assign o_port_rd_addr = job.head[CELL_IDX_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel1_valid_r <= 1'b0;
      o_rel_valid  <= 1'b0;
    end else begin
      rel1_valid_r <= take && (job.charge != '0);
      o_rel_valid  <= rel1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      rel1_known_r  <= job.port_known;
      rel1_port_r   <= job.port;
      rel1_amount_r <= job.charge;
    end
    if (rel1_valid_r) begin
      o_rel_port   <= rel1_known_r ? rel1_port_r : i_port_rd_data;
      o_rel_amount <= rel1_amount_r;
    end
  end

  assign o_busy = w_act_r || o_push_valid || !dq_empty || !xq_empty;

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

  property p_drop_queue_room;
    @(posedge i_clk) disable iff (!i_rst_n) i_zero_valid |-> !xq_full;
  endproperty
  a_drop_queue_room :
  assert property (p_drop_queue_room)
  else $error("%m: drop queue overflow");

  logic abort_stall;

  assign abort_stall = i_abort_valid && !o_abort_ready;

  // The payload of a stalled transfer, one cycle later.
  logic         abort_stall_q;
  ita_buf_job_t abort_q;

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
