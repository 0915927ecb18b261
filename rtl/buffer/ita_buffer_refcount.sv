// ita_buffer_refcount: reference counts of stored packets, indexed by head cell.
// A refset writes the number of copies (copies = 0 frees the packet at once); a done reads,
// decrements and writes back, and frees the packet when the count reaches zero. The counts
// live in one ita_ram_1r1w (one read, one write per cycle); it needs no initialisation since
// every packet's count is written by its refset before any done reads it.
// Pipeline: a refset taken in cycle t enters the two-entry write buffer (copies > 0) or the
// four-entry zero buffer (copies = 0) and leaves it in t+1 at the earliest. Done taken in t,
// count read in t+1, read data registered in t+2, decremented in t+3 with the writes of t+1
// and t+2 forwarded (a read returns the old word when the same address is written in the same
// cycle), written back or freed in t+3.
// Write-port sharing: a done's write-back (count above one, multicast only) has the write port;
// a buffered count waits for the next cycle without one. A refset with copies = 0 needs no
// write and leaves its buffer when the walker's drop queue has room.
// Handshakes: o_refset_ready is registered (neither buffer full); one done per cycle is always
// taken. Outputs: o_zero_* (refset with copies = 0, to the walker's drop queue, only while
// i_xq_room) and o_free_* (count reached zero, to the walker's done queue).
module ita_buffer_refcount
  import ita_pkg::*;
  import ita_buffer_pkg::*;
#(
    parameter  ita_pkg::ita_cfg_t CFG        = ita_pkg::ITA_CFG_EDGE_SWITCH,
    localparam int unsigned       CELL_IDX_W = $clog2(ita_num_cells(CFG))
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    // reference counts from the queue manager and the egress dispatcher
    input  logic              i_refset_valid,
    output logic              o_refset_ready,  // registered
    input  ita_refset_t       i_refset,
    input  logic              i_done_valid,
    input  ita_tx_done_t      i_done,
    // the walker's drop queue can take a job in this cycle
    input  logic              i_xq_room,
    // packets to free
    output logic              o_zero_valid,
    output ita_buf_free_job_t o_zero_job,
    output logic              o_free_valid,
    output ita_buf_free_job_t o_free_job,
    // work in the pipeline
    output logic              o_busy
);

  localparam int unsigned NUM_CELLS = ita_num_cells(CFG);

  if (!ita_cfg_legal(CFG)) begin : g_check_cfg
    $error("%m: illegal configuration record");
  end

  // ------------------------------------------------------------------------------------------
  // Input stage: refset buffer and done registers
  // ------------------------------------------------------------------------------------------

  logic                    wb_full;
  logic                    wb_valid;
  ita_buf_count_wr_t       wb_head;
  logic                    wb_pop;
  logic                    zb_full;
  logic                    zb_valid;
  ita_buf_free_job_t       zb_head;
  logic                    zb_pop;
  logic                    refset_take;
  ita_buf_count_wr_t       wb_in;
  ita_buf_free_job_t       zb_in;
  logic                    refset_zero;
  logic                    unused_wb_almost_full;
  logic                    unused_wb_empty;
  logic              [1:0] unused_wb_count;
  logic                    unused_zb_almost_full;
  logic                    unused_zb_empty;
  logic              [2:0] unused_zb_count;
  logic                    dn_valid_r;
  ita_tx_done_t            dn_r;
  logic                    dnr_valid_r;
  ita_tx_done_t            dnr_r;
  logic                    dn2_valid_r;
  ita_tx_done_t            dn2_r;

  assign o_refset_ready = !wb_full && !zb_full;
  assign refset_take    = i_refset_valid && o_refset_ready;
  assign refset_zero    = (i_refset.copies == '0);
  assign wb_in          = '{head: i_refset.head_cell, copies: REFCNT_W'(i_refset.copies)};
  assign zb_in          = '{head: i_refset.head_cell, count: i_refset.cell_count};

  // Counts to write and packets without copies are buffered apart, so that a packet without
  // copies that waits for room in the walker's drop queue never holds up the count of a later
  // packet (whose copies may already be read). The write buffer drains in every cycle without
  // a done write-back; with unicast traffic (no write-backs) every count is written in the
  // cycle after its refset was taken.
  ita_fifo_sync #(
      .WIDTH($bits(ita_buf_count_wr_t)),
      .DEPTH(2)
  ) u_write_buffer (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (refset_take && !refset_zero),
      .i_data       (wb_in),
      .o_full       (wb_full),
      .o_almost_full(unused_wb_almost_full),
      .o_valid      (wb_valid),
      .o_data       (wb_head),
      .i_pop        (wb_pop),
      .o_empty      (unused_wb_empty),
      .o_count      (unused_wb_count)
  );

  ita_fifo_sync #(
      .WIDTH($bits(ita_buf_free_job_t)),
      .DEPTH(4)
  ) u_zero_buffer (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (refset_take && refset_zero),
      .i_data       (zb_in),
      .o_full       (zb_full),
      .o_almost_full(unused_zb_almost_full),
      .o_valid      (zb_valid),
      .o_data       (zb_head),
      .i_pop        (zb_pop),
      .o_empty      (unused_zb_empty),
      .o_count      (unused_zb_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dn_valid_r  <= 1'b0;
      dnr_valid_r <= 1'b0;
      dn2_valid_r <= 1'b0;
    end else begin
      dn_valid_r  <= i_done_valid;
      dnr_valid_r <= dn_valid_r;
      dn2_valid_r <= dnr_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_done_valid) begin
      dn_r <= i_done;
    end
    if (dn_valid_r) begin
      dnr_r <= dn_r;
    end
    if (dnr_valid_r) begin
      dn2_r <= dnr_r;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Count memory and forwarding
  // ------------------------------------------------------------------------------------------

  logic                  rc_wr_en;
  logic [CELL_IDX_W-1:0] rc_wr_addr;
  logic [  REFCNT_W-1:0] rc_wr_data;
  logic [  REFCNT_W-1:0] rc_rd_data;
  logic                  last_wr_valid_r;
  logic [CELL_IDX_W-1:0] last_wr_addr_r;
  logic [  REFCNT_W-1:0] last_wr_data_r;
  logic                  prev_wr_valid_r;
  logic [CELL_IDX_W-1:0] prev_wr_addr_r;
  logic [  REFCNT_W-1:0] prev_wr_data_r;
  logic [  REFCNT_W-1:0] rd_data_r;
  logic [  REFCNT_W-1:0] dn2_count;
  logic                  dn2_free;
  logic                  dn2_write;
  logic                  rs_write;

  ita_ram_1r1w #(
      .DEPTH     (NUM_CELLS),
      .WIDTH     (REFCNT_W),
      .DUAL_CLOCK(1'b0)
  ) u_counts (
      .i_clk    (i_clk),
      .i_rd_clk (1'b0),
      .i_wr_en  (rc_wr_en),
      .i_wr_addr(rc_wr_addr),
      .i_wr_data(rc_wr_data),
      .i_rd_en  (dn_valid_r),
      .i_rd_addr(dn_r.head_cell[CELL_IDX_W-1:0]),
      .o_rd_data(rc_rd_data)
  );

  // The macro read data is registered before any logic uses it. The count was read two cycles
  // ago and misses the writes of that cycle and of the last one: both are forwarded, the
  // newer first.
  always_ff @(posedge i_clk) begin
    if (dnr_valid_r) begin
      rd_data_r <= rc_rd_data;
    end
  end

  always_comb begin
    if (last_wr_valid_r && last_wr_addr_r == dn2_r.head_cell[CELL_IDX_W-1:0]) begin
      dn2_count = last_wr_data_r;
    end else if (prev_wr_valid_r && prev_wr_addr_r == dn2_r.head_cell[CELL_IDX_W-1:0]) begin
      dn2_count = prev_wr_data_r;
    end else begin
      dn2_count = rd_data_r;
    end
  end
  assign dn2_free  = dn2_valid_r && (dn2_count == REFCNT_W'(1));
  assign dn2_write = dn2_valid_r && (dn2_count > REFCNT_W'(1));

  // A buffered count is written in a cycle without a write-back; a buffered packet without
  // copies goes to the walker while its drop queue has room.
  assign rs_write  = wb_valid && !dn2_write;
  assign wb_pop    = rs_write;
  assign zb_pop    = zb_valid && i_xq_room;

  always_comb begin
    rc_wr_en   = rs_write || dn2_write;
    rc_wr_addr = rs_write ? wb_head.head[CELL_IDX_W-1:0] : dn2_r.head_cell[CELL_IDX_W-1:0];
    rc_wr_data = rs_write ? wb_head.copies : dn2_count - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_wr_valid_r <= 1'b0;
      prev_wr_valid_r <= 1'b0;
    end else begin
      last_wr_valid_r <= rc_wr_en;
      prev_wr_valid_r <= last_wr_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rc_wr_en) begin
      last_wr_addr_r <= rc_wr_addr;
      last_wr_data_r <= rc_wr_data;
    end
    if (last_wr_valid_r) begin
      prev_wr_addr_r <= last_wr_addr_r;
      prev_wr_data_r <= last_wr_data_r;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Outputs
  // ------------------------------------------------------------------------------------------

  assign o_zero_valid = zb_pop;
  assign o_zero_job   = zb_head;
  assign o_free_valid = dn2_free;
  assign o_free_job   = '{head: dn2_r.head_cell, count: dn2_r.cell_count};
  assign o_busy       = wb_valid || zb_valid || dn_valid_r || dnr_valid_r || dn2_valid_r;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A done never reads the count of a packet whose refset is still buffered (it would read a
  // stale word). Unicast drains the buffer every cycle; multicast copies that keep the write
  // port busy for longer than a packet takes from enqueue to its last cell read would need
  // forwarding from the buffer.
  property p_done_after_refset;
    @(posedge i_clk) disable iff (!i_rst_n)
    dn_valid_r && wb_valid && !rs_write |-> dn_r.head_cell != wb_head.head;
  endproperty
  a_done_after_refset :
  assert property (p_done_after_refset)
  else
    $error("%m: done for head cell %0d while its refset waits for the write port", dn_r.head_cell);

  // A done finds a live count.
  property p_done_live;
    @(posedge i_clk) disable iff (!i_rst_n) dn2_valid_r |-> dn2_count != '0;
  endproperty
  a_done_live :
  assert property (p_done_live)
  else $error("%m: done for head cell %0d whose count is zero", dn2_r.head_cell);

  logic refset_stall;

  assign refset_stall = i_refset_valid && !o_refset_ready;

  // The payload of a stalled transfer, one cycle later.
  logic        refset_stall_q;
  ita_refset_t refset_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refset_stall_q <= 1'b0;
    end else begin
      refset_stall_q <= refset_stall;
    end
  end

  always_ff @(posedge i_clk) begin
    refset_q <= i_refset;
  end

  property p_refset_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    refset_stall_q |-> i_refset_valid && (i_refset == refset_q);
  endproperty
  a_refset_stable :
  assert property (p_refset_stable)
  else $error("%m: refset changed or withdrawn while stalled");

  property p_head_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_refset_valid -> 32'(i_refset.head_cell) < NUM_CELLS)
    && (i_done_valid -> 32'(i_done.head_cell) < NUM_CELLS);
  endproperty
  a_head_in_range :
  assert property (p_head_in_range)
  else $error("%m: refset or done for a head cell beyond the buffer");

  property p_count_nonzero;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_refset_valid -> i_refset.cell_count != '0) && (i_done_valid -> i_done.cell_count != '0);
  endproperty
  a_count_nonzero :
  assert property (p_count_nonzero)
  else $error("%m: refset or done for a packet without cells");
`endif

endmodule
