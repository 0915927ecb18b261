// ita_queue_desc_free: free list of the queue manager's per-copy descriptors.
// Hands out one free descriptor per cycle (o_avail/o_desc, taken with i_alloc) and takes back one
// released descriptor per cycle (i_free). Descriptors not used since reset come from a counter,
// so the list needs no initialisation walk after reset; released descriptors go into a ring held
// in an ita_ram_1r1w. A four-entry prefetch FIFO in front of the ring hides the RAM's read
// latency, so one allocation per cycle is sustained.
// o_avail is registered. o_exhausted (no free descriptor in the prefetch FIFO, the counter, the
// ring or a ring read in flight) is combinational from registers. o_avail low while o_exhausted
// is low is transient (the prefetch FIFO refills within two cycles): the caller waits.
// Latency: a descriptor released in cycle t can be handed out from cycle t + 3 on.
module ita_queue_desc_free #(
    parameter  int unsigned ND  = 2048,       // descriptors, a power of two
    localparam int unsigned DPW = $clog2(ND)
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    // allocation
    output logic           o_avail,      // o_desc is free (registered)
    output logic [DPW-1:0] o_desc,       // oldest prefetched free descriptor
    input  logic           i_alloc,      // takes o_desc; requires o_avail
    output logic           o_exhausted,  // no free descriptor anywhere
    // release
    input  logic           i_free,       // i_free_desc is no longer in use
    input  logic [DPW-1:0] i_free_desc
);

  // Prefetch depth: with a registered level, one read in flight and one word arriving per
  // cycle, four entries keep one allocation per cycle going.
  localparam int unsigned PF_DEPTH = 4;
  localparam int unsigned PF_COUNT_W = $clog2(PF_DEPTH + 1);

  // ------------------------------------------------------------------------------------------
  // Parameter checks
  // ------------------------------------------------------------------------------------------

  if (!ita_pkg::ita_is_pow2(ND) || ND < 4) begin : g_check_descs
    $error("%m: descriptor count %0d must be a power of two, at least 4", ND);
  end

  // ------------------------------------------------------------------------------------------
  // Never-used descriptors and the ring of released descriptors
  // ------------------------------------------------------------------------------------------

  logic [         DPW:0] fresh_r;  // next never-used descriptor, ND once all are used
  logic                  fresh_left;
  logic                  fresh_take;  // the counter's descriptor enters the prefetch FIFO
  logic [       DPW-1:0] ring_wr_ptr_r;
  logic [       DPW-1:0] ring_rd_ptr_r;
  logic [         DPW:0] ring_count_r;  // released descriptors in the ring, not yet fetched
  logic [         DPW:0] ring_count_nxt;
  logic                  ring_rd;  // fetch one descriptor from the ring this cycle
  logic                  ring_inflight_r;  // the fetch of the last cycle arrives now
  logic [       DPW-1:0] ring_rd_data;
  // Prefetch FIFO
  logic                  pf_push;
  logic [       DPW-1:0] pf_push_data;
  logic                  pf_space;  // a word requested now finds room on arrival
  logic [PF_COUNT_W-1:0] pf_count;
  logic                  pf_full;
  logic                  pf_almost_full;
  logic                  pf_empty;

  assign fresh_left = (fresh_r != (DPW + 1)'(ND));
  // Entries held, plus the word arriving this cycle, plus the one requested now.
  assign pf_space = ((PF_COUNT_W + 1)'(pf_count) + (PF_COUNT_W + 1)'(ring_inflight_r))
                    < (PF_COUNT_W + 1)'(PF_DEPTH);
  // Never-used descriptors go first; the ring is fetched only once they are all handed out,
  // so a counter word and a ring word never arrive in the same cycle.
  assign fresh_take = fresh_left && pf_space;
  assign ring_rd = !fresh_left && (ring_count_r != '0) && pf_space;
  assign pf_push = fresh_take || ring_inflight_r;
  assign pf_push_data = ring_inflight_r ? ring_rd_data : fresh_r[DPW-1:0];

  always_comb begin
    ring_count_nxt = ring_count_r;
    if (i_free && !ring_rd) begin
      ring_count_nxt = ring_count_r + 1'b1;
    end else if (ring_rd && !i_free) begin
      ring_count_nxt = ring_count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r         <= '0;
      ring_wr_ptr_r   <= '0;
      ring_rd_ptr_r   <= '0;
      ring_count_r    <= '0;
      ring_inflight_r <= 1'b0;
    end else begin
      if (fresh_take) begin
        fresh_r <= fresh_r + 1'b1;
      end
      if (i_free) begin
        ring_wr_ptr_r <= ring_wr_ptr_r + 1'b1;
      end
      if (ring_rd) begin
        ring_rd_ptr_r <= ring_rd_ptr_r + 1'b1;
      end
      ring_count_r    <= ring_count_nxt;
      ring_inflight_r <= ring_rd;
    end
  end

  // The pointers meet only when the ring is empty (no fetch) or holds every descriptor (no
  // descriptor is in use, so none is released): a write never hits the word being read.
  ita_ram_1r1w #(
      .DEPTH     (ND),
      .WIDTH     (DPW),
      .DUAL_CLOCK(1'b0)
  ) u_ring (
      .i_clk    (i_clk),
      .i_rd_clk (1'b0),
      .i_wr_en  (i_free),
      .i_wr_addr(ring_wr_ptr_r),
      .i_wr_data(i_free_desc),
      .i_rd_en  (ring_rd),
      .i_rd_addr(ring_rd_ptr_r),
      .o_rd_data(ring_rd_data)
  );

  ita_fifo_sync #(
      .WIDTH(DPW),
      .DEPTH(PF_DEPTH)
  ) u_prefetch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (pf_push),
      .i_data       (pf_push_data),
      .o_full       (pf_full),
      .o_almost_full(pf_almost_full),
      .o_valid      (o_avail),
      .o_data       (o_desc),
      .i_pop        (i_alloc),
      .o_empty      (pf_empty),
      .o_count      (pf_count)
  );

  assign o_exhausted = !o_avail && !fresh_left && (ring_count_r == '0) && !ring_inflight_r;

  logic unused_pf_flags;
  assign unused_pf_flags = pf_full ^ pf_almost_full ^ pf_empty;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_alloc_avail;
    @(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_avail;
  endproperty
  a_alloc_avail :
  assert property (p_alloc_avail)
  else $error("%m: descriptor taken while none is prefetched");

  // Every descriptor is counted once: the ring never holds more than all of them.
  property p_ring_count;
    @(posedge i_clk) disable iff (!i_rst_n) ring_count_r <= (DPW + 1)'(ND);
  endproperty
  a_ring_count :
  assert property (p_ring_count)
  else $error("%m: ring holds %0d descriptors, more than %0d", ring_count_r, ND);

  // A release never finds every descriptor already free.
  logic [DPW+2:0] free_total;
  assign free_total = (DPW + 3)'((DPW + 1)'(ND) - fresh_r) + (DPW + 3)'(ring_count_r)
                    + (DPW + 3)'(pf_count) + (DPW + 3)'(ring_inflight_r);

  property p_free_total;
    @(posedge i_clk) disable iff (!i_rst_n)
    (free_total <= (DPW + 3)'(ND)) && (!i_free || (free_total < (DPW + 3)'(ND)));
  endproperty
  a_free_total :
  assert property (p_free_total)
  else $error("%m: %0d free descriptors counted, release beyond %0d", free_total, ND);

  property p_no_push_when_full;
    @(posedge i_clk) disable iff (!i_rst_n) pf_push |-> !pf_full;
  endproperty
  a_no_push_when_full :
  assert property (p_no_push_when_full)
  else $error("%m: prefetch FIFO overflow");

  property p_single_source;
    @(posedge i_clk) disable iff (!i_rst_n) !(fresh_take && ring_inflight_r);
  endproperty
  a_single_source :
  assert property (p_single_source)
  else $error("%m: counter and ring words arrive in the same cycle");
`endif

endmodule
