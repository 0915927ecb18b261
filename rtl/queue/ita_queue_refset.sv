// ita_queue_refset: the reference sets of the queue manager and the enqueues and releases that
// wait for them. J hands over one entry per kept packet, copy or refused copy (i_push): a
// reference set to send and/or an enqueue or a release. An entry executes (its enqueue goes to
// the L stage, its release into the release FIFO) only in the cycle its reference set is taken
// (or at once without one), so no copy can be dequeued, read and reported done, nor released,
// before its count is set. While the FIFO is empty J's entry is offered directly (valid from J,
// not from i_refset_ready); one not taken enters the FIFO and is offered from there, unchanged,
// until taken. An entry with a release executes only while the release FIFO is not full (a
// register), so the offer never depends on i_rel_ready; J's direct offer waits for that on
// i_may_rel (the entry may carry a release), known before the admission that decides the
// release, so the offer does not wait for the admission either. o_rel merges that FIFO with
// the flush releases (i_frel); an offer not taken keeps its source.
// Latency: an entry taken in cycle t shows on o_enq_valid in t + 1 and its release on o_rel in
// t + 1. Handshakes: i_push requires !o_full; reference sets, releases and flush releases
// valid/ready, held until taken (asserted).
module ita_queue_refset #(
    localparam int unsigned RS_DEPTH  = 4,
    localparam int unsigned REL_DEPTH = 2
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // entries from J
    input  logic                            i_push,          // J fires with an entry
    input  ita_queue_pkg::ita_qm_rs_entry_t i_entry,
    input  logic                            i_may_rel,       // i_entry.rel may be set
    output logic                            o_full,          // registered
    // reference sets to the buffer manager
    output logic                            o_refset_valid,
    input  logic                            i_refset_ready,
    output ita_pkg::ita_refset_t            o_refset,
    // the enqueue of the entry executed, L stage input
    output logic                            o_enq_valid,
    output ita_queue_pkg::ita_qm_rs_entry_t o_enq,
    // flush releases (ita_queue_flush)
    input  logic                            i_frel_valid,
    output logic                            o_frel_ready,
    input  ita_pkg::ita_tx_done_t           i_frel,
    // releases to the buffer manager
    output logic                            o_rel_valid,
    input  logic                            i_rel_ready,
    output ita_pkg::ita_tx_done_t           o_rel
);

  import ita_pkg::*;
  import ita_queue_pkg::*;

  localparam int unsigned RS_ENTRY_W = $bits(ita_qm_rs_entry_t);
  localparam int unsigned REL_W = $bits(ita_tx_done_t);

  ita_qm_rs_entry_t                          rs_head;
  logic             [        RS_ENTRY_W-1:0] rs_data;
  logic                                      rs_fifo_valid;
  logic                                      rs_direct;  // J offers its entry past the FIFO
  logic                                      rs_direct_ok;  // ... and it can execute
  logic                                      rs_head_ok;  // the FIFO head can execute
  logic                                      rs_direct_take;
  logic                                      rs_head_take;
  logic                                      rs_push;
  ita_qm_rs_entry_t                          rs_taken;  // the entry executed this cycle
  logic                                      rs_take;
  logic                                      rs_almost_full;
  logic                                      rs_empty;
  logic             [$clog2(RS_DEPTH+1)-1:0] rs_count;
  logic                                      rel_full;  // release FIFO full (registered)

  // ------------------------------------------------------------------------------------------
  // Reference-set FIFO and the direct offer
  // ------------------------------------------------------------------------------------------

  assign rs_head = ita_qm_rs_entry_t'(rs_data);
  assign rs_direct = !rs_fifo_valid && i_push;
  // The direct offer does not wait for the admission decision behind i_entry.rel (the longest
  // path into o_refset_valid): an entry that may carry a release waits in the FIFO while the
  // release FIFO is full, where its head then offers on its own registered rel.
  assign rs_direct_ok = rs_direct && (!i_may_rel || !rel_full);
  assign rs_head_ok = rs_fifo_valid && (!rs_head.rel || !rel_full);
  assign rs_direct_take = rs_direct_ok && (!i_entry.has_refset || i_refset_ready);
  assign rs_head_take = rs_head_ok && (!rs_head.has_refset || i_refset_ready);
  assign rs_push = i_push && !rs_direct_take;
  assign rs_take = rs_direct_take || rs_head_take;
  assign rs_taken = rs_fifo_valid ? rs_head : i_entry;

  assign o_refset_valid = rs_fifo_valid ? (rs_head_ok && rs_head.has_refset)
                                        : (rs_direct_ok && i_entry.has_refset);
  assign o_refset = rs_fifo_valid ? rs_head.refset : i_entry.refset;

  ita_fifo_sync #(
      .WIDTH(RS_ENTRY_W),
      .DEPTH(RS_DEPTH)
  ) u_refset_fifo (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (rs_push),
      .i_data       (i_entry),
      .o_full       (o_full),
      .o_almost_full(rs_almost_full),
      .o_valid      (rs_fifo_valid),
      .o_data       (rs_data),
      .i_pop        (rs_head_take),
      .o_empty      (rs_empty),
      .o_count      (rs_count)
  );

  // ------------------------------------------------------------------------------------------
  // Enqueue register (L stage input)
  // ------------------------------------------------------------------------------------------

  logic             enq_valid_r;
  ita_qm_rs_entry_t enq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enq_valid_r <= 1'b0;
    end else begin
      enq_valid_r <= rs_take && rs_taken.enq;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rs_take && rs_taken.enq) begin
      enq_r <= rs_taken;
    end
  end

  assign o_enq_valid = enq_valid_r;
  assign o_enq       = enq_r;

  // ------------------------------------------------------------------------------------------
  // Releases: the FIFO of refused copies, merged with the flush releases
  // ------------------------------------------------------------------------------------------

  // A release burst longer than the buffer manager's release queue waits in this FIFO, then
  // in the reference-set FIFO and in J: none is lost.
  ita_tx_done_t                           rel_new;
  logic         [              REL_W-1:0] rel_data;
  logic                                   rel_valid;
  logic                                   rel_almost_full;
  logic                                   rel_empty;
  logic         [$clog2(REL_DEPTH+1)-1:0] rel_count;
  logic                                   sel_flush;  // o_rel shows the flush release
  logic                                   flush_lock_r;  // the flush release was offered

  always_comb begin
    rel_new            = '0;
    rel_new.head_cell  = rs_taken.head_cell;
    rel_new.cell_count = rs_taken.cells;
  end

  ita_fifo_sync #(
      .WIDTH(REL_W),
      .DEPTH(REL_DEPTH)
  ) u_rel_fifo (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (rs_take && rs_taken.rel),
      .i_data       (rel_new),
      .o_full       (rel_full),
      .o_almost_full(rel_almost_full),
      .o_valid      (rel_valid),
      .o_data       (rel_data),
      .i_pop        (rel_valid && !sel_flush && i_rel_ready),
      .o_empty      (rel_empty),
      .o_count      (rel_count)
  );

  // The FIFO first, unless a flush release is already on offer (an offer is held until taken).
  assign sel_flush    = i_frel_valid && (!rel_valid || flush_lock_r);
  assign o_rel_valid  = rel_valid || i_frel_valid;
  assign o_rel        = sel_flush ? i_frel : ita_tx_done_t'(rel_data);
  assign o_frel_ready = sel_flush && i_rel_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_lock_r <= 1'b0;
    end else begin
      flush_lock_r <= sel_flush && !i_rel_ready;
    end
  end

  logic unused_status;
  assign unused_status = ^{rs_almost_full, rs_empty, rs_count, rel_almost_full, rel_empty,
                           rel_count};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_refset_held;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_refset_valid && !i_refset_ready |=> o_refset_valid && $stable(
        o_refset
    );
  endproperty
  a_refset_held :
  assert property (p_refset_held)
  else $error("%m: refset changed before i_refset_ready");

  property p_rel_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_rel_valid && !i_rel_ready |=> o_rel_valid && $stable(
        o_rel
    );
  endproperty
  a_rel_held :
  assert property (p_rel_held)
  else $error("%m: release changed before i_rel_ready");

  // An entry with a release is one that J announced as possibly carrying one.
  property p_may_rel;
    @(posedge i_clk) disable iff (!i_rst_n) i_push && i_entry.rel |-> i_may_rel;
  endproperty
  a_may_rel :
  assert property (p_may_rel)
  else $error("%m: entry with a release not announced on i_may_rel");

  // A release is pushed only with a slot free (the entry waits otherwise).
  property p_rel_room;
    @(posedge i_clk) disable iff (!i_rst_n) rs_take && rs_taken.rel |-> !rel_full;
  endproperty
  a_rel_room :
  assert property (p_rel_room)
  else $error("%m: release pushed into a full release FIFO");

  property p_push_room;
    @(posedge i_clk) disable iff (!i_rst_n) rs_push |-> !o_full;
  endproperty
  a_push_room :
  assert property (p_push_room)
  else $error("%m: entry pushed into a full reference-set FIFO");
`endif

endmodule
