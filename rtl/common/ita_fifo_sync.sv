// ita_fifo_sync: single-clock first-word-fall-through FIFO of DEPTH entries.
// Write: i_push stores i_data; pushing while o_full is illegal (assertion). Read: o_valid shows
// the oldest entry on o_data; i_pop (only with o_valid) removes it. One push and one pop per
// cycle. o_count, o_empty, o_full and o_almost_full (o_count >= ALMOST_FULL) are registered
// and count an entry from the cycle after its push until the cycle after its pop.
// Storage, chosen at elaboration:
// - where ita_ram_1r1w keeps the array in flops (ita_ram_pkg::ita_regfile_use_macros): a flop
//   array read through a multiplexer; o_valid rises the cycle after the first push.
// - else: an ita_ram_1r1w (macros in synthesis) feeding a two-entry ita_skid_buffer, so
//   o_valid and o_data are registers. A push into an empty FIFO bypasses the RAM and shows on
//   o_valid the next cycle; entries queued behind others take the RAM path, which prefetches
//   as many words as the skid buffer can take, so one pop per cycle is sustained. o_valid may
//   then lag o_empty by up to three cycles after a push.
// WR_REG = 1 (RAM storage only): the RAM's write request is registered in the RAM wrapper
// (ita_ram_1r1w WR_PIPE, a copy per macro row) and lands one cycle after the push, so i_data
// may come from logic; the bypass into the skid buffer is a register input.
// Latency: one cycle from a push into an empty FIFO to o_valid.
module ita_fifo_sync #(
    parameter  int unsigned WIDTH         = 32,
    parameter  int unsigned DEPTH         = 8,
    parameter  int unsigned ALMOST_FULL   = DEPTH,
    parameter  int unsigned FLOP_MAX_BITS = ita_ram_pkg::FLOP_MAX_BITS,
    parameter  bit          WR_REG        = 1'b0,
    localparam int unsigned COUNT_W       = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    // write side
    input  logic               i_push,         // requires !o_full
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_full,
    output logic               o_almost_full,  // o_count >= ALMOST_FULL
    // read side
    output logic               o_valid,        // o_data holds the oldest entry
    output logic [  WIDTH-1:0] o_data,
    input  logic               i_pop,          // requires o_valid
    // fill level
    output logic               o_empty,
    output logic [COUNT_W-1:0] o_count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  // The RAM path exactly where ita_ram_1r1w maps the array to macros in synthesis (the choice
  // does not depend on ITA_USE_ASAP7_MACROS, so simulation has the same timing), or where a
  // testbench forces it with a lower FLOP_MAX_BITS.
  localparam bit USE_RAM = (DEPTH * WIDTH > FLOP_MAX_BITS) || ita_ram_pkg::ita_regfile_use_macros(
      DEPTH, WIDTH
  );

  // ------------------------------------------------------------------------------------------
  // Parameter checks
  // ------------------------------------------------------------------------------------------

  if (DEPTH < 2) begin : g_check_depth
    $error("%m: DEPTH (%0d) must be at least 2", DEPTH);
  end
  if (WIDTH < 1) begin : g_check_width
    $error("%m: WIDTH must be at least 1");
  end
  if (ALMOST_FULL < 1 || ALMOST_FULL > DEPTH) begin : g_check_almost_full
    $error("%m: ALMOST_FULL (%0d) must be within 1..DEPTH (%0d)", ALMOST_FULL, DEPTH);
  end
  if (FLOP_MAX_BITS > ita_ram_pkg::FLOP_MAX_BITS) begin : g_check_flop_max
    $error("%m: FLOP_MAX_BITS (%0d) above the technology limit", FLOP_MAX_BITS);
  end

  // ------------------------------------------------------------------------------------------
  // Fill level (both storage styles)
  // ------------------------------------------------------------------------------------------

  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               full_r;
  logic               empty_r;
  logic               almost_full_r;

  assign push = i_push;
  assign pop  = i_pop;

  always_comb begin
    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r       <= '0;
      full_r        <= 1'b0;
      empty_r       <= 1'b1;
      almost_full_r <= 1'b0;
    end else begin
      count_r       <= count_nxt;
      full_r        <= (count_nxt == COUNT_W'(DEPTH));
      empty_r       <= (count_nxt == '0);
      almost_full_r <= (count_nxt >= COUNT_W'(ALMOST_FULL));
    end
  end

  assign o_count       = count_r;
  assign o_full        = full_r;
  assign o_empty       = empty_r;
  assign o_almost_full = almost_full_r;

  // ------------------------------------------------------------------------------------------
  // Storage
  // ------------------------------------------------------------------------------------------

  // Next value of a storage pointer (wraps at DEPTH, which need not be a power of two).
  function automatic logic [PTR_W-1:0] ptr_inc(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic             storage_wr;  // this cycle's push goes into the array or RAM
  logic             storage_rd;  // the entry at rd_ptr_r leaves the array or RAM

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
    end else begin
      if (storage_wr) begin
        wr_ptr_r <= ptr_inc(wr_ptr_r);
      end
      if (storage_rd) begin
        rd_ptr_r <= ptr_inc(rd_ptr_r);
      end
    end
  end

  if (!USE_RAM) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];

    assign storage_wr = push;
    assign storage_rd = pop;

    always_ff @(posedge i_clk) begin
      if (storage_wr) begin
        mem_r[wr_ptr_r] <= i_data;
      end
    end

    assign o_valid = !empty_r;
    assign o_data  = mem_r[rd_ptr_r];
  end else begin : g_ram
    // Entries in the RAM (written, not yet fetched), and a fetch issued in the last cycle
    // whose word arrives from the RAM in this cycle.
    logic [COUNT_W-1:0] ram_count_r;
    logic               ram_nonempty_r;
    logic [COUNT_W-1:0] ram_count_nxt;
    logic               fetch_inflight_r;
    logic [  WIDTH-1:0] ram_rd_data;
    // Output skid buffer and its occupancy.
    logic               out_ready;
    logic               out_in_valid;
    logic [  WIDTH-1:0] out_in_data;
    logic               out_held_none;
    logic               out_held_one;
    logic               out_credit;  // a fetch issued now finds space on arrival
    logic               bypass;  // the push goes straight to the skid buffer
    logic               ram_wr_en;  // a write reaches the RAM's array at the next edge
    logic               wr_pend;  // a write waits in the RAM's write register this cycle

    assign out_held_none = !o_valid;
    assign out_held_one = o_valid && out_ready;

    // A fetched word lands one cycle later. The skid buffer takes a word only while it holds
    // at most one, so the words held after this cycle's pop plus the word in flight plus the
    // new one must not exceed two.
    assign out_credit = fetch_inflight_r ? (out_held_none || (out_held_one && pop))
                                         : (out_ready || pop);
    assign storage_rd = ram_nonempty_r && out_credit;

    // Bypass only when no older entry is in the RAM, in the write register or in flight:
    // order is kept.
    assign bypass = push && !ram_nonempty_r && !fetch_inflight_r && !wr_pend && out_ready;
    assign storage_wr = push && !bypass;

    if (WR_REG) begin : g_wr_reg
      logic wr_pend_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          wr_pend_r <= 1'b0;
        end else begin
          wr_pend_r <= storage_wr;
        end
      end

      assign wr_pend   = wr_pend_r;
      assign ram_wr_en = wr_pend_r;
    end else begin : g_wr_direct
      assign wr_pend   = 1'b0;
      assign ram_wr_en = storage_wr;
    end

    // The RAM count follows the writes into the array, so a fetch never reads the entry in the
    // RAM's write register (the wrapper's read bypass is not needed and left out).
    always_comb begin
      ram_count_nxt = ram_count_r;
      if (ram_wr_en && !storage_rd) begin
        ram_count_nxt = ram_count_r + 1'b1;
      end else if (storage_rd && !ram_wr_en) begin
        ram_count_nxt = ram_count_r - 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ram_count_r      <= '0;
        ram_nonempty_r   <= 1'b0;
        fetch_inflight_r <= 1'b0;
      end else begin
        ram_count_r      <= ram_count_nxt;
        ram_nonempty_r   <= (ram_count_nxt != '0);
        fetch_inflight_r <= storage_rd;
      end
    end

    // The RAM reads rd_ptr_r whenever it holds an entry, whether or not the word is taken:
    // the read enable does not wait for i_pop. A write never hits the address being read: the
    // pointers meet only when the RAM is empty (no read) or full (no push).
    ita_ram_1r1w #(
        .DEPTH     (DEPTH),
        .WIDTH     (WIDTH),
        .DUAL_CLOCK(1'b0),
        .WR_PIPE   (WR_REG),
        .RD_BYPASS (1'b0)
    ) u_ram (
        .i_clk     (i_clk),
        .i_rd_clk  (1'b0),
        .i_rst_n   (i_rst_n),
        .i_rd_rst_n(i_rst_n),
        .i_wr_en   (storage_wr),
        .i_wr_addr (wr_ptr_r),
        .i_wr_data (i_data),
        .i_rd_en   (ram_nonempty_r),
        .i_rd_addr (rd_ptr_r),
        .o_rd_data (ram_rd_data)
    );

    assign out_in_valid = fetch_inflight_r || bypass;
    assign out_in_data  = fetch_inflight_r ? ram_rd_data : i_data;

    ita_skid_buffer #(
        .WIDTH(WIDTH)
    ) u_out (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(out_in_valid),
        .o_ready(out_ready),
        .i_data (out_in_data),
        .o_valid(o_valid),
        .i_ready(pop),
        .o_data (o_data)
    );

`ifndef SYNTHESIS
    // A word arriving for the skid buffer always finds space.
    property p_arrival_taken;
      @(posedge i_clk) disable iff (!i_rst_n) out_in_valid |-> out_ready;
    endproperty
    a_arrival_taken :
    assert property (p_arrival_taken)
    else $error("%m: word reached the output buffer while it was full");

    // The RAM holds no more than the FIFO.
    property p_ram_count;
      @(posedge i_clk) disable iff (!i_rst_n) ram_count_r <= count_r;
    endproperty
    a_ram_count :
    assert property (p_ram_count)
    else $error("%m: RAM count above FIFO count");
`endif
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_no_push_when_full;
    @(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full;
  endproperty
  a_no_push_when_full :
  assert property (p_no_push_when_full)
  else $error("%m: push while full");

  property p_no_pop_when_empty;
    @(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid;
  endproperty
  a_no_pop_when_empty :
  assert property (p_no_pop_when_empty)
  else $error("%m: pop without a valid entry");

  property p_count_range;
    @(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH);
  endproperty
  a_count_range :
  assert property (p_count_range)
  else $error("%m: count %0d above DEPTH", count_r);

  property p_flags_match_count;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_full == (count_r == COUNT_W'(DEPTH))) && (o_empty == (count_r == '0));
  endproperty
  a_flags_match_count :
  assert property (p_flags_match_count)
  else $error("%m: full or empty flag does not match the count");

  // A visible entry stays until popped.
  property p_out_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_pop |=> o_valid && $stable(
        o_data
    );
  endproperty
  a_out_held :
  assert property (p_out_held)
  else $error("%m: head entry changed without a pop");

  property p_almost_full_flag;
    @(posedge i_clk) disable iff (!i_rst_n) o_almost_full == (count_r >= COUNT_W'(ALMOST_FULL));
  endproperty
  a_almost_full_flag :
  assert property (p_almost_full_flag)
  else $error("%m: almost-full flag does not match the count %0d", count_r);

  // Order and counts against a shadow queue of the pushed words (simulation only): the head
  // is the oldest word not yet popped, and the count is the number of such words. The
  // properties read the queue's size and head from two registers written with it at the same
  // edge, which hold at the next edge what the queue held before it: the sampled values are
  // the same, and the simulator samples two words instead of copying the queue at every time
  // step.
  logic        [WIDTH-1:0] shadow_q      [$];
  int unsigned             shadow_size_r;
  logic        [WIDTH-1:0] shadow_head_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_q.delete();
    end else begin
      if (pop && shadow_q.size() != 0) begin
        void'(shadow_q.pop_front());
      end
      if (push) begin
        shadow_q.push_back(i_data);
      end
    end
    shadow_size_r <= shadow_q.size();
    shadow_head_r <= (shadow_q.size() != 0) ? shadow_q[0] : '0;
  end

  property p_count_match;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) == shadow_size_r;
  endproperty
  a_count_match :
  assert property (p_count_match)
  else $error("%m: count %0d with %0d entries pushed and not popped", count_r, shadow_size_r);

  property p_order;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (shadow_size_r != 0) && (o_data == shadow_head_r);
  endproperty
  a_order :
  assert property (p_order)
  else $error("%m: head entry is not the oldest word pushed");

  property p_valid_implies_count;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (count_r != '0);
  endproperty
  a_valid_implies_count :
  assert property (p_valid_implies_count)
  else $error("%m: valid head entry with a zero count");
`endif

`ifdef FORMAL
  // One-expression forms of the properties above for the SymbiYosys proof. The input rules
  // are assumptions there: reset in the first cycle, no push while full, no pop without a
  // valid head. Order: the writer is assumed to write its push count (modulo 2**WIDTH) as
  // data, so the head must equal the pop count; the FIFO never looks at the data, so this
  // covers any data. The proof needs 2**WIDTH > DEPTH.
  logic             f_started_r;
  logic [WIDTH-1:0] f_push_cnt_r;
  logic [WIDTH-1:0] f_pop_cnt_r;

  initial f_started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    f_started_r <= 1'b1;
    if (!i_rst_n) begin
      f_push_cnt_r <= '0;
      f_pop_cnt_r  <= '0;
    end else begin
      f_push_cnt_r <= f_push_cnt_r + WIDTH'(push);
      f_pop_cnt_r  <= f_pop_cnt_r + WIDTH'(pop);
    end
  end

  // Storage index k entries after the read pointer.
  function automatic logic [PTR_W-1:0] f_ptr_add(logic [PTR_W-1:0] ptr, int unsigned k);
    int unsigned sum;
    sum = 32'(ptr) + k;
    return PTR_W'((sum >= DEPTH) ? sum - DEPTH : sum);
  endfunction

  always_comb begin
    if (!f_started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (!(i_push && o_full));
      assume (!(i_pop && !o_valid));
      assume (i_data == f_push_cnt_r);
      f_count_range : assert (count_r <= COUNT_W'(DEPTH));
      f_full_flag : assert (o_full == (count_r == COUNT_W'(DEPTH)));
      f_empty_flag : assert (o_empty == (count_r == '0));
      f_almost_full_flag : assert (o_almost_full == (count_r >= COUNT_W'(ALMOST_FULL)));
      f_valid_count : assert (!o_valid || (count_r != '0));
      f_count_match : assert (32'(count_r) == 32'(WIDTH'(f_push_cnt_r - f_pop_cnt_r)));
      f_order : assert (!o_valid || (o_data == f_pop_cnt_r));
    end
  end

  if (!USE_RAM) begin : g_formal_flops
    always_comb begin
      if (i_rst_n) begin
        f_valid_flops : assert (o_valid == (count_r != '0));
        f_ptr_range : assert ((32'(rd_ptr_r) < DEPTH) && (32'(wr_ptr_r) < DEPTH));
        f_pointers : assert (wr_ptr_r == f_ptr_add(rd_ptr_r, 32'(count_r)));
      end
    end

    // Every stored entry holds its sequence number: the invariant that makes order inductive.
    for (genvar k = 0; k < DEPTH; k++) begin : g_entry
      always_comb begin
        if (i_rst_n && (32'(count_r) > k)) begin
          f_entry : assert (g_flops.mem_r[f_ptr_add(rd_ptr_r, k)] == WIDTH'(f_pop_cnt_r + k));
        end
      end
    end
  end
`endif

endmodule
