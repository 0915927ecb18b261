// ita_async_fifo: dual-clock first-word-fall-through FIFO of DEPTH entries (a power of two).
// Write side (i_wr_clk): i_wr_valid/o_wr_ready/i_wr_data. Read side (i_rd_clk): o_rd_valid/
// i_rd_ready/o_rd_data: registered (OUT_REG = 1), or the RAM's read data through a 2:1 select
// while the output buffer is empty (OUT_REG = 0, one read cycle less). One entry per read clock
// is sustained (PACKET_MODE: while DEPTH also holds the open packet and one commit round trip).
// o_wr_free and o_rd_count are conservative: each side sees the other's pointer a few cycles late.
// PACKET_MODE = 0: the write pointer crosses as a Gray code, compared in Gray code with the fetch
// pointer at the synchronizer output; a word is on o_rd_valid 3 to 4 read-clock edges after its
// write (OUT_REG = 1). PACKET_MODE = 1: entries become readable only after i_wr_commit (a write
// in the same cycle is included); i_wr_drop rewinds to the last commit (a write in the same cycle
// is discarded). The committed pointer crosses as a held bus (ita_cdc_bus), loaded at the commit;
// the read side uses the held bus in the cycle the toggle arrives. The read (pop) pointer always
// crosses as a Gray code; every single-bit and Gray crossing goes through ita_sync_2ff.
// Reset: either reset input resets both sides (o_wr_in_reset / o_rd_in_reset show the internal
// resets); while in reset the write side refuses writes and the read side offers nothing.
// Storage: ita_ram_1r1w with separate clocks (flops or macros by the rule of ita_ram_pkg).
// Constraints: the Gray buses and the held pointer into the read side are max-delay paths of one
// destination-clock period; with OUT_REG = 0 the read data is a RAM output path of the reader.
module ita_async_fifo #(
    parameter  int unsigned WIDTH       = 32,
    parameter  int unsigned DEPTH       = 16,
    parameter  bit          PACKET_MODE = 1'b0,
    parameter  bit          OUT_REG     = 1'b1,
    localparam int unsigned COUNT_W     = $clog2(DEPTH) + 1
) (
    // write side
    input  logic               i_wr_clk,
    input  logic               i_wr_rst_n,
    input  logic               i_wr_valid,
    output logic               o_wr_ready,
    input  logic [  WIDTH-1:0] i_wr_data,
    input  logic               i_wr_commit,    // PACKET_MODE: publish the entries written so far
    input  logic               i_wr_drop,      // PACKET_MODE: discard entries since last commit
    output logic [COUNT_W-1:0] o_wr_free,      // free entries, conservative
    output logic               o_wr_in_reset,  // write side held in reset
    // read side
    input  logic               i_rd_clk,
    input  logic               i_rd_rst_n,
    output logic               o_rd_valid,
    input  logic               i_rd_ready,
    output logic [  WIDTH-1:0] o_rd_data,
    output logic [COUNT_W-1:0] o_rd_count,     // readable entries, conservative
    output logic               o_rd_in_reset   // read side held in reset
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  // Pointers carry one wrap bit above the address.
  localparam int unsigned PTR_W = ADDR_W + 1;
  localparam logic [PTR_W-1:0] PTR_WRAP = PTR_W'(DEPTH);

  // ------------------------------------------------------------------------------------------
  // Parameter checks
  // ------------------------------------------------------------------------------------------

  if (DEPTH < 4 || (DEPTH & (DEPTH - 1)) != 0) begin : g_check_depth
    $error("%m: DEPTH (%0d) must be a power of two, at least 4", DEPTH);
  end
  if (WIDTH < 1) begin : g_check_width
    $error("%m: WIDTH must be at least 1");
  end

  function automatic logic [PTR_W-1:0] bin2gray(logic [PTR_W-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic logic [PTR_W-1:0] gray2bin(logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] bin;
    bin[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Resets
  // ------------------------------------------------------------------------------------------

  // Each side stays in reset while either reset input is low, so both pointers restart together
  // whatever the reset order. A side learns of the other side's reset two to three cycles after
  // it; it learns of the other's pointer change (made at the edge after that) no earlier, so a
  // side never acts on a pointer reset before its own reset.
  logic rd_rst_n_wr;  // read-side reset input in the write clock
  logic wr_rst_n_rd;  // write-side reset input in the read clock
  logic wr_rst_n;  // write-side internal reset
  logic rd_rst_n;  // read-side internal reset

  ita_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_rd_rst_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_data (i_rd_rst_n),
      .o_data (rd_rst_n_wr)
  );

  ita_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_wr_rst_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_data (i_wr_rst_n),
      .o_data (wr_rst_n_rd)
  );

  assign wr_rst_n      = i_wr_rst_n && rd_rst_n_wr;
  assign rd_rst_n      = i_rd_rst_n && wr_rst_n_rd;
  assign o_wr_in_reset = !wr_rst_n;
  assign o_rd_in_reset = !rd_rst_n;

  // ------------------------------------------------------------------------------------------
  // Write side
  // ------------------------------------------------------------------------------------------

  logic [PTR_W-1:0] wr_ptr_r;  // next entry to write
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] wr_ptr_inc;  // wr_ptr_r after this cycle's write
  logic [PTR_W-1:0] rd_ptr_wr_r;  // read (pop) pointer as seen by the write side
  logic [PTR_W-1:0] rd_gray_wr;  // read pointer Gray code after the synchronizer
  logic [PTR_W-1:0] rd_gray_r;  // read pointer Gray code, read-side register
  logic             wr_full;
  logic             wr_push;

  // Full when the pointers differ by exactly DEPTH (same address, different wrap bit).
  assign wr_full    = ((wr_ptr_r ^ rd_ptr_wr_r) == PTR_WRAP);
  assign o_wr_ready = wr_rst_n && !wr_full;
  assign wr_push    = i_wr_valid && o_wr_ready;
  assign wr_ptr_inc = wr_ptr_r + PTR_W'(wr_push);
  // DEPTH - (wr_ptr_r - rd_ptr_wr_r): adding DEPTH only flips the wrap bit.
  assign o_wr_free  = wr_rst_n ? ((rd_ptr_wr_r ^ PTR_WRAP) - wr_ptr_r) : '0;

  ita_sync_2ff #(
      .WIDTH      (PTR_W),
      .RESET_VALUE('0)
  ) u_rd_ptr_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(wr_rst_n),
      .i_data (rd_gray_r),
      .o_data (rd_gray_wr)
  );

  always_ff @(posedge i_wr_clk) begin
    if (!wr_rst_n) begin
      wr_ptr_r    <= '0;
      rd_ptr_wr_r <= '0;
    end else begin
      wr_ptr_r    <= wr_ptr_nxt;
      rd_ptr_wr_r <= gray2bin(rd_gray_wr);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Read side
  // ------------------------------------------------------------------------------------------

  logic [PTR_W-1:0] wr_ptr_rd_r;  // published write pointer as seen by the read side
  logic [PTR_W-1:0] wr_ptr_pub;  // the same in the first cycle it can be used
  logic [PTR_W-1:0] rd_ptr_r;  // next entry to fetch from the RAM
  logic [PTR_W-1:0] pop_ptr_r;  // next entry to leave o_rd_data
  logic             rd_avail;  // the RAM holds a published entry not yet fetched
  logic             rd_fetch;  // the word read this cycle is taken
  logic             fetch_inflight_r;
  logic             rd_pop;
  logic [WIDTH-1:0] ram_rd_data;
  logic             out_ready;
  logic             out_valid;
  logic             out_credit;

  assign rd_pop = o_rd_valid && i_rd_ready;

  // A fetched word lands in the skid buffer one cycle later; the buffer takes a word only
  // while it holds at most one (see ita_skid_buffer). Held words after this cycle's pop plus
  // the word in flight plus the new one must not exceed two.
  always_comb begin
    if (fetch_inflight_r) begin
      out_credit = !out_valid || (out_ready && rd_pop);
    end else begin
      out_credit = out_ready || rd_pop;
    end
  end

  assign rd_fetch   = rd_avail && out_credit;
  assign o_rd_count = rd_rst_n ? (wr_ptr_rd_r - pop_ptr_r) : '0;

  always_ff @(posedge i_rd_clk) begin
    if (!rd_rst_n) begin
      rd_ptr_r         <= '0;
      pop_ptr_r        <= '0;
      rd_gray_r        <= '0;
      fetch_inflight_r <= 1'b0;
    end else begin
      rd_ptr_r         <= rd_ptr_r + PTR_W'(rd_fetch);
      pop_ptr_r        <= pop_ptr_r + PTR_W'(rd_pop);
      rd_gray_r        <= bin2gray(pop_ptr_r + PTR_W'(rd_pop));
      fetch_inflight_r <= rd_fetch;
    end
  end

  // The RAM reads rd_ptr_r whenever a published entry waits, whether or not the word is
  // taken, so the read enable does not depend on i_rd_ready. The write side reuses an address
  // only after the pop pointer has passed it, long after the read.
  ita_ram_1r1w #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .DUAL_CLOCK(1'b1)
  ) u_ram (
      .i_clk     (i_wr_clk),
      .i_rd_clk  (i_rd_clk),
      .i_rst_n   (wr_rst_n),
      .i_rd_rst_n(rd_rst_n),
      .i_wr_en   (wr_push),
      .i_wr_addr (wr_ptr_r[ADDR_W-1:0]),
      .i_wr_data (i_wr_data),
      .i_rd_en   (rd_avail),
      .i_rd_addr (rd_ptr_r[ADDR_W-1:0]),
      .o_rd_data (ram_rd_data)
  );

  logic             out_push;  // the fetched word enters the output buffer
  logic [WIDTH-1:0] out_data;

  ita_skid_buffer #(
      .WIDTH(WIDTH)
  ) u_out (
      .i_clk  (i_rd_clk),
      .i_rst_n(rd_rst_n),
      .i_valid(out_push),
      .o_ready(out_ready),
      .i_data (ram_rd_data),
      .o_valid(out_valid),
      .i_ready(i_rd_ready),
      .o_data (out_data)
  );

  if (OUT_REG) begin : g_out_reg
    assign out_push   = fetch_inflight_r;
    assign o_rd_data  = out_data;
    // The word on offer disappears in the cycle the read side's reset arrives.
    assign o_rd_valid = out_valid && rd_rst_n;
  end else begin : g_out_bypass
    logic out_direct;  // the fetched word is on offer straight from the RAM
    // An empty output buffer (its second entry is used only behind the first) lets the word
    // that arrives from the RAM go out in its arrival cycle; a word not taken then enters the
    // buffer unchanged, so the offer stays stable.
    assign out_direct = fetch_inflight_r && !out_valid;
    assign out_push   = fetch_inflight_r && !(out_direct && i_rd_ready);
    assign o_rd_data  = out_valid ? out_data : ram_rd_data;
    assign o_rd_valid = (out_valid || out_direct) && rd_rst_n;
  end

  // ------------------------------------------------------------------------------------------
  // Write pointer publication
  // ------------------------------------------------------------------------------------------

  if (!PACKET_MODE) begin : g_stream
    logic [PTR_W-1:0] wr_gray_r;  // write pointer Gray code, write-side register
    logic [PTR_W-1:0] wr_gray_rd;  // after the synchronizer

    assign wr_ptr_nxt = wr_ptr_inc;

    always_ff @(posedge i_wr_clk) begin
      if (!wr_rst_n) begin
        wr_gray_r <= '0;
      end else begin
        wr_gray_r <= bin2gray(wr_ptr_nxt);
      end
    end

    ita_sync_2ff #(
        .WIDTH      (PTR_W),
        .RESET_VALUE('0)
    ) u_wr_ptr_sync (
        .i_clk  (i_rd_clk),
        .i_rst_n(rd_rst_n),
        .i_data (wr_gray_r),
        .o_data (wr_gray_rd)
    );

    always_ff @(posedge i_rd_clk) begin
      if (!rd_rst_n) begin
        wr_ptr_rd_r <= '0;
      end else begin
        wr_ptr_rd_r <= wr_ptr_pub;
      end
    end

    // The fetch logic compares the synchronized Gray code itself (equal codes, equal pointers),
    // one read cycle before the binary register, without the Gray-to-binary chain in front of
    // the RAM's read enable; the readable count uses the register.
    assign wr_ptr_pub = gray2bin(wr_gray_rd);
    assign rd_avail   = (wr_gray_rd != bin2gray(rd_ptr_r));

    logic unused_packet_inputs;
    assign unused_packet_inputs = i_wr_commit ^ i_wr_drop;
  end else begin : g_packet
    logic [PTR_W-1:0] commit_ptr_r;  // end of the last committed packet
    logic [PTR_W-1:0] unused_wr_ptr_hold;  // the held bus's source register (no reset)
    logic             xfer_idle;  // the last held pointer has been captured
    logic             xfer_pend_r;  // a commit came while a transfer was on its way
    logic             xfer_send;
    logic             capture;  // read side: the held pointer is stable and taken now
    logic [PTR_W-1:0] wr_ptr_held_rd;  // the held pointer, in the read clock

    assign wr_ptr_nxt = i_wr_drop ? commit_ptr_r : wr_ptr_inc;
    // A transfer starts in the commit cycle itself (with the new commit pointer), or later for
    // commits that came while the previous transfer was on its way. That is a reset flag, not a
    // compare of the held register with the commit pointer: the held register has no reset, and
    // a compare with it is unknown out of reset at gate level.
    assign xfer_send  = i_wr_commit || xfer_pend_r;

    always_ff @(posedge i_wr_clk) begin
      if (!wr_rst_n) begin
        commit_ptr_r <= '0;
        xfer_pend_r  <= 1'b0;
      end else begin
        if (i_wr_commit) begin
          commit_ptr_r <= wr_ptr_inc;
        end
        // An idle transfer starts now when one is due (the latest commit pointer goes), so
        // nothing is left pending.
        xfer_pend_r <= !xfer_idle && (xfer_pend_r || i_wr_commit);
      end
    end

    // The committed pointer crosses as a held bus (it may jump by a whole packet). The read
    // side's available logic uses the held bus in the capture cycle already, without waiting
    // for the capture register.
    ita_cdc_bus #(
        .WIDTH(PTR_W)
    ) u_wr_ptr_cdc (
        .i_src_clk    (i_wr_clk),
        .i_src_rst_n  (wr_rst_n),
        .i_src_send   (xfer_send),
        .i_src_data   (i_wr_commit ? wr_ptr_inc : commit_ptr_r),
        .o_src_idle   (xfer_idle),
        .o_src_hold   (unused_wr_ptr_hold),
        .i_dst_clk    (i_rd_clk),
        .i_dst_rst_n  (rd_rst_n),
        .o_dst_capture(capture),
        .o_dst_held   (wr_ptr_held_rd),
        .o_dst_data   (wr_ptr_rd_r)
    );

    assign wr_ptr_pub = capture ? wr_ptr_held_rd : wr_ptr_rd_r;
    assign rd_avail   = (wr_ptr_pub != rd_ptr_r);

`ifndef SYNTHESIS
    property p_commit_or_drop;
      @(posedge i_wr_clk) disable iff (!wr_rst_n || !i_rd_rst_n) !(i_wr_commit && i_wr_drop);
    endproperty
    a_commit_or_drop :
    assert property (p_commit_or_drop)
    else $error("%m: commit and drop in the same cycle");

    // The open packet never reaches back past the read pointer.
    property p_commit_behind_write;
      @(posedge i_wr_clk) disable iff (!wr_rst_n || !i_rd_rst_n)
      (wr_ptr_r - commit_ptr_r) <= (wr_ptr_r - rd_ptr_wr_r);
    endproperty
    a_commit_behind_write :
    assert property (p_commit_behind_write)
    else $error("%m: commit pointer outside the written range");
`endif
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Write side: a refused word is held (stream rule of the producer).
  property p_wr_held;
    @(posedge i_wr_clk) disable iff (!wr_rst_n || !i_rd_rst_n)
    i_wr_valid && !o_wr_ready |=> i_wr_valid && $stable(
        i_wr_data
    );
  endproperty
  a_wr_held :
  assert property (p_wr_held)
  else $error("%m: write valid or data changed before o_wr_ready");

  // Write side never holds more than DEPTH entries.
  property p_wr_occupancy;
    @(posedge i_wr_clk) disable iff (!wr_rst_n || !i_rd_rst_n) (wr_ptr_r - rd_ptr_wr_r) <= PTR_WRAP;
  endproperty
  a_wr_occupancy :
  assert property (p_wr_occupancy)
  else $error("%m: write pointer more than DEPTH ahead of the read pointer");

  // Stream mode ignores the packet inputs; they must stay low.
  property p_no_packet_inputs;
    @(posedge i_wr_clk) disable iff (!wr_rst_n || !i_rd_rst_n)
    PACKET_MODE || (!i_wr_commit && !i_wr_drop);
  endproperty
  a_no_packet_inputs :
  assert property (p_no_packet_inputs)
  else $error("%m: commit or drop with PACKET_MODE = 0");

  // Read side: a word offered on o_rd_data stays until taken.
  property p_rd_held;
    @(posedge i_rd_clk) disable iff (!rd_rst_n || !i_wr_rst_n)
    o_rd_valid && !i_rd_ready |=> o_rd_valid && $stable(
        o_rd_data
    );
  endproperty
  a_rd_held :
  assert property (p_rd_held)
  else $error("%m: read valid or data changed before i_rd_ready");

  // Read side: fetched entries never pass the published write pointer, the pop pointer never
  // passes the fetch pointer, and a fetched word always finds space.
  property p_rd_pointers;
    @(posedge i_rd_clk) disable iff (!rd_rst_n || !i_wr_rst_n)
    ((wr_ptr_pub - rd_ptr_r) <= PTR_WRAP) && ((rd_ptr_r - pop_ptr_r) <= PTR_W'(2'd2));
  endproperty
  a_rd_pointers :
  assert property (p_rd_pointers)
  else $error("%m: read pointers out of order");

  property p_arrival_taken;
    @(posedge i_rd_clk) disable iff (!rd_rst_n || !i_wr_rst_n) fetch_inflight_r |-> out_ready;
  endproperty
  a_arrival_taken :
  assert property (p_arrival_taken)
  else $error("%m: word reached the output buffer while it was full");
`endif

endmodule
