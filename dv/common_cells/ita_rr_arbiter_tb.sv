// ita_rr_arbiter_tb: self-checking test of ita_rr_arbiter against a reference model.
// The model follows the header's rules with a sequential search (the design uses a priority
// mask): every cycle the expected grant is compared with o_grant and o_grant_idx. Requesters
// follow the stream rule (a granted, unaccepted requester keeps requesting) except in a phase
// where they may withdraw. With HOLD_FOR_PACKET each requester sends packets of random length
// and the test also checks that beats of two packets never interleave. Fairness: a requester
// that requests continuously sees at most N-1 grants (packets) to others before its own.
module ita_rr_arbiter_tb #(
    parameter int unsigned N               = 5,
    parameter bit          HOLD_FOR_PACKET = 1'b0,
    parameter int unsigned NUM_CYCLES      = 20000
);
  import ita_cc_tb_pkg::*;

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned MAX_PACKET = 6;

  logic clk;
  logic rst_n;
  logic [N-1:0] req;
  logic [N-1:0] grant;
  logic grant_valid;
  logic [IDX_W-1:0] grant_idx;
  logic accept;
  logic last;
  logic locked;

  ita_tb_report report;
  // Reference model state.
  int unsigned m_last_served;
  int unsigned m_held;
  bit m_held_valid;
  bit m_offer;
  bit m_lock;
  // Stimulus state.
  int unsigned beats_left[N];  // beats of the current packet still to send
  int unsigned waited[N];  // grants to others since this requester began waiting
  int unsigned accept_pct;
  int unsigned req_pct;
  bit allow_withdraw;
  int unsigned grants_seen[N];

  ita_rr_arbiter #(
      .N              (N),
      .HOLD_FOR_PACKET(HOLD_FOR_PACKET)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_req        (req),
      .o_grant      (grant),
      .o_grant_valid(grant_valid),
      .o_grant_idx  (grant_idx),
      .i_accept     (accept),
      .i_last       (last),
      .o_locked     (locked)
  );

  initial begin
    clk = 1'b0;
    forever #800 clk = !clk;
  end

  // Expected grant index of this cycle, or -1.
  function automatic int model_grant(logic [N-1:0] requests);
    if (m_lock || (m_offer && m_held_valid && requests[m_held])) begin
      return requests[m_held] ? int'(m_held) : -1;
    end
    for (int unsigned step = 1; step <= N; step++) begin
      int unsigned candidate;
      candidate = (m_last_served + step) % N;
      if (requests[candidate]) begin
        return int'(candidate);
      end
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    int expected;
    if (!rst_n) begin
      m_last_served = N - 1;
      m_held_valid  = 1'b0;
      m_offer       = 1'b0;
      m_lock        = 1'b0;
    end else begin
      expected = model_grant(req);
      for (int unsigned i = 0; i < N; i++) begin
        if (!req[i]) begin
          waited[i] = 0;
        end
      end
      if (expected < 0) begin
        report.check(grant == '0, $sformatf("grant %b, expected none (req %b)", grant, req));
      end else begin
        report.check(grant == (N'(1) << expected) && grant_idx == IDX_W'(expected), $sformatf(
                     "grant %b idx %0d, expected %0d (req %b)", grant, grant_idx, expected, req));
        grants_seen[expected]++;
        // Fairness bookkeeping, per accepted packet.
        if (accept && (!HOLD_FOR_PACKET || last)) begin
          for (int unsigned i = 0; i < N; i++) begin
            if (i == expected) begin
              waited[i] = 0;
            end else if (req[i]) begin
              waited[i]++;
              report.check(waited[i] <= N - 1, $sformatf(
                           "requester %0d passed over %0d times", i, waited[i]));
            end
          end
        end
      end
      report.check(locked == (m_lock || (m_offer && m_held_valid && req[m_held])), $sformatf(
                   "o_locked %0d", locked));
      // Model state update.
      if (expected >= 0) begin
        m_held       = expected;
        m_held_valid = 1'b1;
      end
      m_offer = (expected >= 0) && !accept;
      if (accept && (!HOLD_FOR_PACKET || last)) begin
        m_last_served = expected;
      end
      if (HOLD_FOR_PACKET && accept) begin
        m_lock = !last;
      end
    end
  end

  // Requests and acceptance for the next edge. A requester that waits keeps requesting unless
  // withdrawal is allowed; the accepted beat of the granted requester counts down its packet.
  always @(negedge clk) begin
    if (rst_n) begin
      for (int unsigned i = 0; i < N; i++) begin
        if (beats_left[i] == 0) begin
          if ($urandom_range(99) < req_pct) begin
            beats_left[i] = HOLD_FOR_PACKET ? $urandom_range(MAX_PACKET, 1) : 1;
          end
        end else if (allow_withdraw && !HOLD_FOR_PACKET && $urandom_range(99) < 5) begin
          beats_left[i] = 0;
        end
        // Inside a packet a requester may pause for a cycle.
        req[i] = (beats_left[i] != 0) &&
            !(HOLD_FOR_PACKET && allow_withdraw && $urandom_range(99) < 10);
      end
    end
  end

  // accept depends on the combinational grant of the same cycle.
  always @(negedge clk) begin
    #100;
    accept = rst_n && grant_valid && ($urandom_range(99) < accept_pct);
    last   = 1'b0;
    if (accept) begin
      last = (beats_left[grant_idx] == 1);
      beats_left[grant_idx]--;
    end
  end

  initial begin
    report         = new("ita_rr_arbiter");
    req            = '0;
    accept         = 1'b0;
    last           = 1'b0;
    accept_pct     = 70;
    req_pct        = 50;
    allow_withdraw = 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      beats_left[i]  = 0;
      waited[i]      = 0;
      grants_seen[i] = 0;
    end
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned phase = 0; phase < 8; phase++) begin
      accept_pct     = $urandom_range(100, 20);
      req_pct        = (phase == 2) ? 100 : $urandom_range(100, 10);
      allow_withdraw = (phase == 5);
      repeat (NUM_CYCLES / 8) @(negedge clk);
      if (phase == 4) begin
        // Reset under traffic: the model restarts from its reset state.
        rst_n = 1'b0;
        for (int unsigned i = 0; i < N; i++) begin
          beats_left[i] = 0;
          waited[i]     = 0;
        end
        req = '0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    for (int unsigned i = 0; i < N; i++) begin
      report.check(grants_seen[i] > NUM_CYCLES / (8 * N), $sformatf(
                   "requester %0d granted only %0d times", i, grants_seen[i]));
    end
    report.finish();
  end

  initial begin
    repeat (NUM_CYCLES + 1000) @(posedge clk);
    report.fail("watchdog");
    report.finish();
  end

endmodule
