// ita_cdc_bus_tb: self-checking test of ita_cdc_bus between two unrelated clocks.
// The source sends a new random value at random (or in every cycle it may); every value the
// source loads (o_src_hold after a load while idle) is queued, and each destination capture
// must take the next queued value, exactly once and in order, with o_dst_held equal to it in
// the capture cycle and o_dst_data equal to it from the next cycle until the next capture.
// Each load must be captured within a bounded number of destination cycles, and the source
// must be idle again within a bounded number of its own cycles. Resets of the source side,
// the destination side and both (each combined with the other's through the testbench, as
// a user does) under traffic: afterwards o_dst_data is 0 and the transfers start again.
// Parameters: the clock periods and WIDTH.
module ita_cdc_bus_tb #(
    parameter int unsigned WIDTH         = 12,
    parameter int unsigned SRC_PERIOD_PS = 2560,
    parameter int unsigned DST_PERIOD_PS = 1600,
    parameter int unsigned NUM_LOADS     = 4000
);
  import ita_cc_tb_pkg::*;

  logic src_clk;
  logic dst_clk;
  logic src_rst_in_n;  // the two reset inputs
  logic dst_rst_in_n;
  logic src_rst_n;  // each side's reset, combined as a user does
  logic dst_rst_n;
  logic send;
  logic [WIDTH-1:0] src_data;
  logic src_idle;
  logic [WIDTH-1:0] src_hold;
  logic capture;
  logic [WIDTH-1:0] dst_held;
  logic [WIDTH-1:0] dst_data;

  ita_tb_report report;
  logic [WIDTH-1:0] sent_q[$];  // loaded, not yet captured
  logic [WIDTH-1:0] last_capture;
  int unsigned n_loads;
  int unsigned n_captures;
  int unsigned send_pct;
  int unsigned wait_dst;  // destination cycles since the oldest pending load
  int unsigned wait_src;  // source cycles not idle
  logic src_meta;
  logic src_sync;
  logic dst_meta;
  logic dst_sync;

  ita_cdc_bus #(
      .WIDTH(WIDTH)
  ) dut (
      .i_src_clk    (src_clk),
      .i_src_rst_n  (src_rst_n),
      .i_src_send   (send),
      .i_src_data   (src_data),
      .o_src_idle   (src_idle),
      .o_src_hold   (src_hold),
      .i_dst_clk    (dst_clk),
      .i_dst_rst_n  (dst_rst_n),
      .o_dst_capture(capture),
      .o_dst_held   (dst_held),
      .o_dst_data   (dst_data)
  );

  initial begin
    src_clk = 1'b0;
    forever #(SRC_PERIOD_PS / 2 * 1ps) src_clk = !src_clk;
  end

  initial begin
    dst_clk = 1'b0;
    #(377ps);
    forever #(DST_PERIOD_PS / 2 * 1ps) dst_clk = !dst_clk;
  end

  // Each reset input reaches the other side through two flops (a user's ita_sync_2ff).
  always_ff @(posedge src_clk) begin
    src_meta <= dst_rst_in_n;
    src_sync <= src_meta;
  end

  always_ff @(posedge dst_clk) begin
    dst_meta <= src_rst_in_n;
    dst_sync <= dst_meta;
  end

  assign src_rst_n = src_rst_in_n && src_sync;
  assign dst_rst_n = dst_rst_in_n && dst_sync;

  // Source: a load is a cycle with send while idle and out of reset.
  always @(posedge src_clk) begin
    if (!src_rst_n) begin
      wait_src = 0;
    end else begin
      if (send && src_idle) begin
        sent_q.push_back(src_data);
        n_loads++;
      end
      if (!src_idle) begin
        wait_src++;
        report.check(wait_src < 12, $sformatf("source busy for %0d cycles", wait_src));
      end else begin
        wait_src = 0;
      end
    end
  end

  always @(negedge src_clk) begin
    send     = ($urandom_range(99) < send_pct);
    src_data = WIDTH'($urandom);
  end

  // Destination: every capture takes the next load.
  always @(posedge dst_clk) begin
    if (!dst_rst_n) begin
      wait_dst = 0;
    end else begin
      report.check(dst_data == last_capture, $sformatf(
                   "o_dst_data %0h, last capture %0h", dst_data, last_capture));
      if (capture) begin
        if (sent_q.size() == 0) begin
          report.fail("capture without a load");
        end else begin
          logic [WIDTH-1:0] want;
          want = sent_q.pop_front();
          report.check(dst_held == want, $sformatf(
                       "capture %0d: held %0h, loaded %0h", n_captures, dst_held, want));
          last_capture = want;
        end
        n_captures++;
        wait_dst = 0;
      end else if (sent_q.size() != 0) begin
        wait_dst++;
        report.check(wait_dst < 8, $sformatf("load pending for %0d destination cycles", wait_dst));
      end
    end
  end

  // Resets: every pending transfer is abandoned and the last capture is 0 again.
  task automatic reset_sides(bit src_side, bit dst_side);
    @(negedge src_clk);
    if (src_side) src_rst_in_n = 1'b0;
    if (dst_side) dst_rst_in_n = 1'b0;
    repeat (6) @(negedge src_clk);
    repeat (6) @(negedge dst_clk);
    sent_q.delete();
    last_capture = '0;
    report.check(dst_data == '0, "o_dst_data not 0 in reset");
    src_rst_in_n = 1'b1;
    dst_rst_in_n = 1'b1;
  endtask

  initial begin
    report       = new("ita_cdc_bus");
    n_loads      = 0;
    n_captures   = 0;
    last_capture = '0;
    send_pct     = 100;
    send         = 1'b0;
    src_data     = '0;
    src_rst_in_n = 1'b0;
    dst_rst_in_n = 1'b0;
    repeat (8) @(negedge src_clk);
    src_rst_in_n = 1'b1;
    dst_rst_in_n = 1'b1;
    for (int phase = 0; phase < 6; phase++) begin
      int unsigned target;
      send_pct = (phase % 2 == 0) ? 100 : 20;
      target   = n_loads + NUM_LOADS / 6;
      while (n_loads < target) @(negedge src_clk);
      case (phase)
        0:       reset_sides(1'b1, 1'b0);
        1:       reset_sides(1'b0, 1'b1);
        2:       reset_sides(1'b1, 1'b1);
        default: ;
      endcase
    end
    send_pct = 0;
    repeat (20) @(negedge dst_clk);
    report.check(sent_q.size() == 0, $sformatf("%0d loads never captured", sent_q.size()));
    report.check(n_captures > NUM_LOADS / 2, $sformatf("only %0d captures", n_captures));
    $display("%0d loads, %0d captures", n_loads, n_captures);
    report.finish();
  end

  initial begin
    repeat (NUM_LOADS * 40) @(posedge src_clk);
    report.fail("watchdog");
    report.finish();
  end
endmodule
