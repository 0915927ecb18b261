// ita_queue_desc_free: free list of the queue manager's per-copy descriptors.
// Hands out one free descriptor per cycle (o_avail/o_desc, taken with i_alloc) and takes back one
// released descriptor per cycle (i_free). Descriptors not used since reset come from a counter,
// so the list needs no initialisation walk after reset; released descriptors go into a ring held
// in an ita_ram_1r1w. The ring's pins are registers: a released descriptor is registered and
// written in the next cycle (write stage), and a ring read is decided one cycle ahead and
// issued from registers (read enable and address). A six-entry prefetch FIFO in front of the
// ring covers the decision, the read and its data, so one allocation per cycle is sustained.
// o_avail is registered. o_exhausted (no free descriptor in the prefetch FIFO, the counter, the
// ring, a ring read in flight or the write stage) is combinational from registers. o_avail low
// while o_exhausted is low is transient (the prefetch FIFO refills within four cycles): the
// caller waits.
// Latency: a descriptor released in cycle t can be handed out from cycle t + 5 on.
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

  // Prefetch depth: with a registered level, a read decided, a read issued and a word arriving
  // in every cycle, six entries keep one allocation per cycle going.
  localparam int unsigned PF_DEPTH = 6;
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
  logic                  ring_rd;  // decide a fetch from the ring, issued in the next cycle
  logic                  ring_rd_r;  // the fetch decided in the last cycle reads the ring now
  logic                  ring_inflight_r;  // the fetch of the last cycle arrives now
  logic                  wr_valid_r;  // write stage: a released descriptor is written now
  logic [       DPW-1:0] wr_desc_r;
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
  // Entries held, plus the words of the fetches in flight, plus the one decided now.
  assign pf_space = ((PF_COUNT_W + 1)'(pf_count) + (PF_COUNT_W + 1)'(ring_rd_r)
                     + (PF_COUNT_W + 1)'(ring_inflight_r)) < (PF_COUNT_W + 1)'(PF_DEPTH);
  // Never-used descriptors go first; the ring is fetched only once they are all handed out,
  // so a counter word and a ring word never arrive in the same cycle. ring_count_r counts the
  // words written and not yet fetched: a fetch is decided only for a written word.
  assign fresh_take = fresh_left && pf_space;
  assign ring_rd = !fresh_left && (ring_count_r != '0) && pf_space;
  assign pf_push = fresh_take || ring_inflight_r;
  assign pf_push_data = ring_inflight_r ? ring_rd_data : fresh_r[DPW-1:0];

  always_comb begin
    ring_count_nxt = ring_count_r;
    if (wr_valid_r && !ring_rd) begin
      ring_count_nxt = ring_count_r + 1'b1;
    end else if (ring_rd && !wr_valid_r) begin
      ring_count_nxt = ring_count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r         <= '0;
      ring_wr_ptr_r   <= '0;
      ring_rd_ptr_r   <= '0;
      ring_count_r    <= '0;
      ring_rd_r       <= 1'b0;
      ring_inflight_r <= 1'b0;
      wr_valid_r      <= 1'b0;
    end else begin
      if (fresh_take) begin
        fresh_r <= fresh_r + 1'b1;
      end
      if (wr_valid_r) begin
        ring_wr_ptr_r <= ring_wr_ptr_r + 1'b1;
      end
      if (ring_rd_r) begin
        ring_rd_ptr_r <= ring_rd_ptr_r + 1'b1;
      end
      ring_count_r    <= ring_count_nxt;
      ring_rd_r       <= ring_rd;
      ring_inflight_r <= ring_rd_r;
      wr_valid_r      <= i_free;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_free) begin
      wr_desc_r <= i_free_desc;
    end
  end

  // The pointers meet only when the ring is empty (no fetch) or holds every descriptor (no
  // descriptor is in use, so none is released): a write never hits the word being read. A
  // word written in cycle t is counted from t + 1 and read at t + 2 at the earliest.
  ita_ram_1r1w #(
      .DEPTH     (ND),
      .WIDTH     (DPW),
      .DUAL_CLOCK(1'b0)
  ) u_ring (
      .i_clk     (i_clk),
      .i_rd_clk  (1'b0),
      .i_rst_n   (i_rst_n),
      .i_rd_rst_n(i_rst_n),
      .i_wr_en   (wr_valid_r),
      .i_wr_addr (ring_wr_ptr_r),
      .i_wr_data (wr_desc_r),
      .i_rd_en   (ring_rd_r),
      .i_rd_addr (ring_rd_ptr_r),
      .o_rd_data (ring_rd_data)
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

  assign o_exhausted = !o_avail && !fresh_left && (ring_count_r == '0) && !ring_rd_r
                     && !ring_inflight_r && !wr_valid_r;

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
                    + (DPW + 3)'(pf_count) + (DPW + 3)'(ring_rd_r) + (DPW + 3)'(ring_inflight_r)
                    + (DPW + 3)'(wr_valid_r);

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
