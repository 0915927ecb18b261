// ita_reset_sync_tb: self-checking test of ita_reset_sync with a reset input that changes at
// random times, unrelated to the clock, in pulses of random length (some shorter than a clock
// period), and about one change in eight placed exactly on a rising clock edge (only before a
// level that lasts at least one period). The model keeps the input's transitions with their
// times; o_rst_n must equal the level the input had just before the edge two edges earlier, or,
// when the input changed in the instant of that edge, either level. From power-up with the
// input low, o_rst_n must be low from the third edge on, whatever the random initial state.
module ita_reset_sync_tb #(
    parameter int unsigned PERIOD_PS  = 1600,
    parameter int unsigned NUM_PULSES = 20000
);
  import ita_cc_tb_pkg::*;

  logic         clk;
  logic         rst_in_n;
  logic         rst_out_n;

  ita_tb_report report;
  longint       edge_time_q     [$];  // times of the last two rising edges
  longint       change_time_q   [$];  // input transitions: time and new level
  logic         change_level_q  [$];
  int unsigned  edges;
  int unsigned  edge_collisions;

  // Input level just before time t, and whether the input changed at exactly t.
  function automatic logic level_before(longint t);
    logic level;
    level = 1'b0;
    foreach (change_time_q[i]) begin
      if (change_time_q[i] < t) begin
        level = change_level_q[i];
      end
    end
    return level;
  endfunction

  function automatic bit changed_at(longint t);
    foreach (change_time_q[i]) begin
      if (change_time_q[i] == t) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic level_after(longint t);
    logic level;
    level = 1'b0;
    foreach (change_time_q[i]) begin
      if (change_time_q[i] <= t) begin
        level = change_level_q[i];
      end
    end
    return level;
  endfunction

  task automatic set_input(logic level);
    rst_in_n = level;
    change_time_q.push_back(longint'($time));
    change_level_q.push_back(level);
    // Transitions older than the oldest edge still checked are no longer needed, but the
    // last of them gives the level before it.
    while (change_time_q.size() > 2 && edge_time_q.size() > 0
           && change_time_q[1] < edge_time_q[0]) begin
      void'(change_time_q.pop_front());
      void'(change_level_q.pop_front());
    end
  endtask

  ita_reset_sync dut (
      .i_clk  (clk),
      .i_rst_n(rst_in_n),
      .o_rst_n(rst_out_n)
  );

  initial begin
    clk = 1'b0;
    forever #(PERIOD_PS / 2) clk = !clk;
  end

  // o_rst_n is read before this edge's update: it was set at the previous edge from the first
  // stage, which captured the input at the edge before that (edge_time_q[0]).
  always @(posedge clk) begin
    edges++;
    if (edges >= 3) begin
      longint capture;
      logic   prev_level;
      capture    = edge_time_q[0];
      prev_level = level_before(capture);
      if (changed_at(capture)) begin
        edge_collisions++;
        report.check(rst_out_n == prev_level || rst_out_n == level_after(capture), $sformatf(
                     "o_rst_n %b after a change at the capture edge", rst_out_n));
      end else begin
        report.check(rst_out_n == prev_level, $sformatf(
                     "o_rst_n %b, expected %b", rst_out_n, prev_level));
      end
    end
    edge_time_q.push_back(longint'($time));
    if (edge_time_q.size() > 2) begin
      void'(edge_time_q.pop_front());
    end
  end

  initial begin
    report          = new("ita_reset_sync");
    edges           = 0;
    edge_collisions = 0;
    set_input(1'b0);
    repeat (5) @(posedge clk);
    for (int unsigned i = 0; i < NUM_PULSES; i++) begin
      if ($urandom_range(7) == 0) begin
        // On a rising edge, then hold for at least one period.
        @(posedge clk);
        set_input(!rst_in_n);
        #(PERIOD_PS + $urandom_range(4 * PERIOD_PS));
      end else begin
        #($urandom_range(8 * PERIOD_PS, 1));
        // A short level must not start exactly on an edge (see the header).
        if (($time % 64'(PERIOD_PS)) == 64'(PERIOD_PS / 2)) begin
          #1;
        end
        set_input(!rst_in_n);
      end
    end
    set_input(1'b1);
    repeat (4) @(posedge clk);
    report.check(rst_out_n == 1'b1, "reset still asserted at the end");
    report.check(edge_collisions > NUM_PULSES / 20, $sformatf(
                 "only %0d input changes at a clock edge", edge_collisions));
    report.finish();
  end

  initial begin
    repeat (NUM_PULSES * 8 + 1000) @(posedge clk);
    report.fail("watchdog");
    report.finish();
  end

endmodule
