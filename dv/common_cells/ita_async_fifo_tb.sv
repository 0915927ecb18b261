// ita_async_fifo_tb: self-checking test of ita_async_fifo at a given pair of clock periods.
// A writer on i_wr_clk and a reader on i_rd_clk, with random stalls on both sides, against a
// queue model; in PACKET_MODE the writer sends packets of random length, commits with the last
// beat or a few cycles later, and drops some packets part-way (with and without a beat in the
// drop cycle); the model appends a packet only at its commit, so any entry seen before its
// commit is an error. The fill levels must never exceed the model's (conservative) and must
// equal it once both sides are idle. Phases: idle latency (a word written, or committed, into
// the empty FIFO is on o_rd_valid after at most four read-clock edges, three with OUT_REG = 0),
// random traffic, a reset of one side under traffic (both sides must empty and restart), random
// traffic, a full-rate window (the slower side must transfer on every cycle), fill to full, and
// drain.
module ita_async_fifo_tb #(
    parameter int unsigned WIDTH        = 16,
    parameter int unsigned DEPTH        = 16,
    parameter bit          PACKET_MODE  = 1'b0,
    parameter int unsigned WR_PERIOD_PS = 2560,
    parameter int unsigned RD_PERIOD_PS = 1600,
    parameter int unsigned NUM_WORDS    = 8000,
    parameter bit          OUT_REG      = 1'b1
);
  import ita_cc_tb_pkg::*;

  localparam int unsigned COUNT_W = $clog2(DEPTH) + 1;
  localparam int unsigned MAX_PACKET = 12;
  localparam int unsigned FULL_RATE_PACKET = 8;
  // Read-clock edges after the write (commit) edge until the word is on o_rd_valid: two
  // synchronizer edges, the RAM read, and the output register unless OUT_REG = 0.
  localparam int unsigned IDLE_LATENCY_EDGES = OUT_REG ? 4 : 3;
  localparam int unsigned SLOW_PERIOD_PS = (WR_PERIOD_PS > RD_PERIOD_PS) ? WR_PERIOD_PS
                                                                          : RD_PERIOD_PS;
  localparam longint unsigned WATCHDOG_PS = longint'(NUM_WORDS) * 12 * SLOW_PERIOD_PS
                                            + 64'd200_000_000;

  logic                       wr_clk;
  logic                       wr_rst_n;
  logic                       wr_valid;
  logic                       wr_ready;
  logic         [  WIDTH-1:0] wr_data;
  logic                       wr_commit;
  logic                       wr_drop;
  logic         [COUNT_W-1:0] wr_free;
  logic                       wr_in_reset;
  logic                       rd_clk;
  logic                       rd_rst_n;
  logic                       rd_valid;
  logic                       rd_ready;
  logic         [  WIDTH-1:0] rd_data;
  logic         [COUNT_W-1:0] rd_count;
  logic                       rd_in_reset;

  ita_tb_report               report;
  logic         [  WIDTH-1:0] model_q            [$];  // committed, not yet read
  logic         [  WIDTH-1:0] pending_q          [$];  // written since the last commit
  int unsigned                words_written;
  int unsigned                words_read;
  int unsigned                rd_pct;
  bit                         reset_overlap_seen;
  bit                         writer_quiet;
  // Full-rate window counters.
  bit                         rate_window;
  int unsigned                rate_wr_cycles;
  int unsigned                rate_wr_stalls;
  int unsigned                rate_rd_cycles;
  int unsigned                rate_rd_bubbles;

  ita_async_fifo #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .PACKET_MODE(PACKET_MODE),
      .OUT_REG    (OUT_REG)
  ) dut (
      .i_wr_clk     (wr_clk),
      .i_wr_rst_n   (wr_rst_n),
      .i_wr_valid   (wr_valid),
      .o_wr_ready   (wr_ready),
      .i_wr_data    (wr_data),
      .i_wr_commit  (wr_commit),
      .i_wr_drop    (wr_drop),
      .o_wr_free    (wr_free),
      .o_wr_in_reset(wr_in_reset),
      .i_rd_clk     (rd_clk),
      .i_rd_rst_n   (rd_rst_n),
      .o_rd_valid   (rd_valid),
      .i_rd_ready   (rd_ready),
      .o_rd_data    (rd_data),
      .o_rd_count   (rd_count),
      .o_rd_in_reset(rd_in_reset)
  );

  // ------------------------------------------------------------------------------------------
  // Clocks: the real periods, with a random phase between them.
  // ------------------------------------------------------------------------------------------

  initial begin
    wr_clk = 1'b0;
    repeat ($urandom_range(WR_PERIOD_PS)) #1;
    forever #(WR_PERIOD_PS / 2) wr_clk = !wr_clk;
  end

  initial begin
    rd_clk = 1'b0;
    repeat ($urandom_range(RD_PERIOD_PS)) #1;
    forever #(RD_PERIOD_PS / 2) rd_clk = !rd_clk;
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] bits;
    for (int unsigned i = 0; i < WIDTH; i += 32) begin
      bits[i+:32] = $urandom;
    end
    return bits[WIDTH-1:0];
  endfunction

  // ------------------------------------------------------------------------------------------
  // Model updates and checks, on the values before each edge
  // ------------------------------------------------------------------------------------------

  // Both sides in reset at once: everything stored is gone.
  task automatic check_reset_overlap();
    if (wr_in_reset && rd_in_reset) begin
      model_q.delete();
      pending_q.delete();
      reset_overlap_seen = 1'b1;
    end
  endtask

  always @(posedge wr_clk) begin
    check_reset_overlap();
    if (!wr_in_reset) begin
      report.check(32'(wr_free) + model_q.size() + pending_q.size() <= DEPTH, $sformatf(
                   "o_wr_free %0d with %0d stored", wr_free, model_q.size() + pending_q.size()));
      if (wr_valid && wr_ready) begin
        words_written++;
        if (PACKET_MODE) begin
          pending_q.push_back(wr_data);
        end else begin
          model_q.push_back(wr_data);
        end
      end
      if (PACKET_MODE && wr_drop) begin
        pending_q.delete();
      end
      if (PACKET_MODE && wr_commit) begin
        foreach (pending_q[i]) model_q.push_back(pending_q[i]);
        pending_q.delete();
      end
      if (rate_window) begin
        rate_wr_cycles++;
        if (!wr_ready) begin
          rate_wr_stalls++;
        end
      end
    end else begin
      report.check(!wr_ready, "o_wr_ready high in reset");
    end
  end

  always @(posedge rd_clk) begin
    check_reset_overlap();
    if (!rd_in_reset) begin
      report.check(32'(rd_count) <= model_q.size(), $sformatf(
                   "o_rd_count %0d with %0d readable", rd_count, model_q.size()));
      report.check(!rd_valid || rd_count != '0, "o_rd_valid with o_rd_count 0");
      if (rd_valid && rd_ready) begin
        words_read++;
        if (model_q.size() == 0) begin
          report.fail($sformatf("read %h with nothing committed", rd_data));
        end else begin
          report.check(rd_data == model_q[0], $sformatf("read %h, expected %h", rd_data, model_q[0]
                       ));
          void'(model_q.pop_front());
        end
      end
      if (rate_window) begin
        rate_rd_cycles++;
        if (!rd_valid) begin
          rate_rd_bubbles++;
        end
      end
    end else begin
      report.check(!rd_valid, "o_rd_valid high in reset");
    end
  end

  // ------------------------------------------------------------------------------------------
  // Reader: random ready at rd_pct percent.
  // ------------------------------------------------------------------------------------------

  always @(negedge rd_clk) begin
    rd_ready <= ($urandom_range(99) < rd_pct);
  end

  // ------------------------------------------------------------------------------------------
  // Writer
  // ------------------------------------------------------------------------------------------

  // Idle write cycles. Every writer task drives all write inputs at each falling edge and
  // returns just after the rising edge that completes it, so that beats can follow back to back.
  task automatic write_idle(int unsigned cycles);
    repeat (cycles) begin
      @(negedge wr_clk);
      wr_valid  = 1'b0;
      wr_commit = 1'b0;
      wr_drop   = 1'b0;
      @(posedge wr_clk);
    end
  endtask

  // One beat: offered until accepted; with commit_with_beat the commit pulses in the cycle
  // the beat is accepted. Gaps of up to max_gap idle cycles come first.
  task automatic write_beat(logic [WIDTH-1:0] word, bit commit_with_beat, int unsigned max_gap);
    write_idle($urandom_range(max_gap));
    @(negedge wr_clk);
    wr_valid  = 1'b1;
    wr_data   = word;
    wr_drop   = 1'b0;
    wr_commit = commit_with_beat && wr_ready;
    forever begin
      @(posedge wr_clk);
      if (wr_ready) begin
        break;
      end
      @(negedge wr_clk);
      wr_commit = commit_with_beat && wr_ready;
    end
  endtask

  // A single-cycle commit or drop with no beat; or a drop together with a beat.
  task automatic pulse(bit commit, bit drop, bit with_beat);
    @(negedge wr_clk);
    wr_valid  = with_beat && wr_ready;
    wr_data   = random_word();
    wr_commit = commit;
    wr_drop   = drop;
    @(posedge wr_clk);
  endtask

  task automatic write_packet(int unsigned len, int unsigned max_gap, bit allow_drop);
    int drop_at;
    bit commit_late;
    drop_at     = (allow_drop && $urandom_range(99) < 15) ? int'($urandom_range(len)) : -1;
    commit_late = ($urandom_range(1) == 1);
    for (int unsigned i = 0; i < len; i++) begin
      if (int'(i) == drop_at) begin
        pulse(1'b0, 1'b1, $urandom_range(1) == 1);
        return;
      end
      write_beat(random_word(), (i == len - 1) && !commit_late, max_gap);
    end
    if (drop_at == int'(len)) begin
      pulse(1'b0, 1'b1, 1'b0);
    end else if (commit_late) begin
      write_idle($urandom_range(3));
      pulse(1'b1, 1'b0, 1'b0);
    end
  endtask

  task automatic write_words(int unsigned count, int unsigned max_gap, bit allow_drop);
    int unsigned target;
    target = words_written + count;
    while (words_written < target) begin
      if (PACKET_MODE) begin
        write_packet($urandom_range(MAX_PACKET, 1), max_gap, allow_drop);
      end else begin
        write_beat(random_word(), 1'b0, max_gap);
      end
    end
    write_idle(1);
  endtask

  task automatic wait_rd_cycles(int unsigned cycles);
    repeat (cycles) @(posedge rd_clk);
  endtask

  task automatic wait_wr_cycles(int unsigned cycles);
    repeat (cycles) @(posedge wr_clk);
  endtask

  // Drains the FIFO with the reader always ready; fails if it does not empty.
  task automatic drain();
    rd_pct = 100;
    for (int unsigned i = 0; i < 40 * DEPTH + 100; i++) begin
      @(posedge rd_clk);
      if (model_q.size() == 0 && !rd_valid) begin
        break;
      end
    end
    report.check(model_q.size() == 0, $sformatf("%0d words not drained", model_q.size()));
  endtask

  // Idle latency: single words (committed with the word in PACKET_MODE) into the empty FIFO
  // with the reader holding off; the read-clock edges from the write edge until o_rd_valid.
  task automatic idle_latency();
    int unsigned edges;
    for (int unsigned trial = 0; trial < 16; trial++) begin
      rd_pct = 0;
      wait_rd_cycles(2);
      write_idle($urandom_range(3));
      write_beat(random_word(), PACKET_MODE, 0);
      #1;
      edges = 0;
      while (!rd_valid && edges < 20) begin
        @(posedge rd_clk);
        edges++;
        #1;
      end
      report.check(edges <= IDLE_LATENCY_EDGES, $sformatf(
                   "idle latency: o_rd_valid after %0d read-clock edges, at most %0d",
                   edges,
                   IDLE_LATENCY_EDGES
                   ));
      write_idle(1);
      drain();
    end
  endtask

  // Resets one side for at least four cycles of the slower clock, in that side's clock.
  task automatic reset_side(bit write_side);
    int unsigned hold_ps;
    hold_ps            = 4 * SLOW_PERIOD_PS + $urandom_range(3 * SLOW_PERIOD_PS);
    reset_overlap_seen = 1'b0;
    if (write_side) begin
      @(negedge wr_clk);
      wr_rst_n = 1'b0;
      repeat (hold_ps) #1;
      @(negedge wr_clk);
      wr_rst_n = 1'b1;
    end else begin
      @(negedge rd_clk);
      rd_rst_n = 1'b0;
      repeat (hold_ps) #1;
      @(negedge rd_clk);
      rd_rst_n = 1'b1;
    end
    wait_rd_cycles(8);
    wait_wr_cycles(8);
    report.check(reset_overlap_seen, "reset of one side did not reset both");
    report.check(!wr_in_reset && !rd_in_reset, "a side stayed in reset");
  endtask

  initial begin
    report             = new("ita_async_fifo");
    wr_valid           = 1'b0;
    wr_data            = '0;
    wr_commit          = 1'b0;
    wr_drop            = 1'b0;
    rd_ready           = 1'b0;
    rd_pct             = 50;
    words_written      = 0;
    words_read         = 0;
    rate_window        = 1'b0;
    rate_wr_cycles     = 0;
    rate_wr_stalls     = 0;
    rate_rd_cycles     = 0;
    rate_rd_bubbles    = 0;
    reset_overlap_seen = 1'b0;
    writer_quiet       = 1'b0;
    wr_rst_n           = 1'b0;
    rd_rst_n           = 1'b0;
    #(8 * SLOW_PERIOD_PS);
    @(negedge wr_clk);
    wr_rst_n = 1'b1;
    @(negedge rd_clk);
    rd_rst_n = 1'b1;
    wait_wr_cycles(8);
    wait_rd_cycles(8);

    idle_latency();

    // Random traffic, then a reset of each side under traffic.
    for (int unsigned phase = 0; phase < 4; phase++) begin
      rd_pct = $urandom_range(100, 20);
      write_words(NUM_WORDS / 8, $urandom_range(3), 1'b1);
    end
    fork
      write_words(NUM_WORDS / 16, 1, 1'b1);
      begin
        wait_wr_cycles(NUM_WORDS / 32);
        reset_side(1'b1);
      end
    join
    fork
      write_words(NUM_WORDS / 16, 1, 1'b1);
      begin
        wait_rd_cycles(NUM_WORDS / 32);
        reset_side(1'b0);
      end
    join
    for (int unsigned phase = 0; phase < 4; phase++) begin
      rd_pct = $urandom_range(100, 20);
      write_words(NUM_WORDS / 8, $urandom_range(3), 1'b1);
    end
    drain();

    // Full rate: the slower side must transfer on every cycle once the FIFO has settled.
    rd_pct = 100;
    fork
      begin
        for (int unsigned i = 0; i < 2000 / FULL_RATE_PACKET; i++) begin
          if (PACKET_MODE) begin
            write_packet(FULL_RATE_PACKET, 0, 1'b0);
          end else begin
            for (int unsigned j = 0; j < FULL_RATE_PACKET; j++) begin
              write_beat(random_word(), 1'b0, 0);
            end
          end
        end
        write_idle(1);
      end
      begin
        wait_rd_cycles(100);
        wait_wr_cycles(100);
        rate_window = 1'b1;
        if (WR_PERIOD_PS <= RD_PERIOD_PS) begin
          wait_rd_cycles(400);
        end else begin
          wait_wr_cycles(400);
        end
        rate_window = 1'b0;
      end
    join
    if (WR_PERIOD_PS <= RD_PERIOD_PS) begin
      report.check(rate_rd_bubbles == 0, $sformatf(
                   "full rate: %0d read bubbles in %0d read cycles", rate_rd_bubbles, rate_rd_cycles
                   ));
    end else begin
      report.check(rate_wr_stalls == 0, $sformatf(
                   "full rate: %0d write stalls in %0d write cycles", rate_wr_stalls, rate_wr_cycles
                   ));
    end
    drain();

    // Fill the empty FIFO with DEPTH words, reader stopped; the levels must then be exact.
    rd_pct = 0;
    wait_rd_cycles(4);
    repeat (DEPTH) begin
      if (PACKET_MODE) begin
        write_packet(1, 0, 1'b0);
      end else begin
        write_beat(random_word(), 1'b0, 0);
      end
    end
    if (PACKET_MODE) begin
      pulse(1'b1, 1'b0, 1'b0);
    end
    write_idle(1);
    wait_wr_cycles(12);
    wait_rd_cycles(12);
    report.check(
        !wr_ready && wr_free == '0 && rd_count == COUNT_W'(DEPTH) && model_q.size() == DEPTH,
        $sformatf(
        "full: o_wr_free %0d, o_rd_count %0d, model %0d", wr_free, rd_count, model_q.size()));
    drain();
    wait_wr_cycles(12);
    wait_rd_cycles(12);
    report.check(wr_free == COUNT_W'(DEPTH) && rd_count == '0, $sformatf(
                 "empty: o_wr_free %0d, o_rd_count %0d", wr_free, rd_count));
    report.check(words_read > NUM_WORDS / 2, $sformatf("only %0d words read", words_read));
    report.finish();
  end

  initial begin
    #(WATCHDOG_PS);
    report.fail("watchdog");
    report.finish();
  end

endmodule
