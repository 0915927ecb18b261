// ita_stream_reg_tb: self-checking test of ita_pipe_reg (SKID = 0) or ita_skid_buffer
// (SKID = 1) against a queue model. The source follows the stream rule (valid and data held
// until ready) with random gaps, the sink stalls at random; every output word is compared with
// the model. The ready path is checked every cycle: i_ready is toggled in the middle of the
// cycle and o_ready must follow it through the stage for ita_pipe_reg (o_ready = !o_valid ||
// i_ready) and must not move at all for ita_skid_buffer (registered). A full-rate phase must
// move one word per cycle with a latency of exactly one cycle.
module ita_stream_reg_tb #(
    parameter bit          SKID      = 1'b0,
    parameter int unsigned WIDTH     = 24,
    parameter int unsigned NUM_WORDS = 20000
);
  import ita_cc_tb_pkg::*;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;

  ita_tb_report report;
  logic [WIDTH-1:0] model_q[$];
  int unsigned in_cycle_q[$];  // input cycle of each word in model_q
  bit rate_window;
  int unsigned words_in;
  int unsigned words_out;
  int unsigned src_pct;
  int unsigned sink_pct;
  int unsigned cycle;
  bit src_taken;  // the source's word was taken at the last edge

  if (SKID) begin : g_skid
    ita_skid_buffer #(
        .WIDTH(WIDTH)
    ) dut (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_valid(in_valid),
        .o_ready(in_ready),
        .i_data (in_data),
        .o_valid(out_valid),
        .i_ready(out_ready),
        .o_data (out_data)
    );
  end else begin : g_pipe
    ita_pipe_reg #(
        .WIDTH(WIDTH)
    ) dut (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_valid(in_valid),
        .o_ready(in_ready),
        .i_data (in_data),
        .o_valid(out_valid),
        .i_ready(out_ready),
        .o_data (out_data)
    );
  end

  initial begin
    clk = 1'b0;
    forever #800 clk = !clk;
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] bits;
    for (int unsigned i = 0; i < WIDTH; i += 32) begin
      bits[i+:32] = $urandom;
    end
    return bits[WIDTH-1:0];
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (out_valid && out_ready) begin
        words_out++;
        if (model_q.size() == 0) begin
          report.fail($sformatf("output %h with nothing sent", out_data));
        end else begin
          report.check(out_data == model_q[0], $sformatf(
                       "output %h, expected %h", out_data, model_q[0]));
          if (rate_window) begin
            report.check(cycle - in_cycle_q[0] == 1, $sformatf(
                         "latency %0d cycles at full rate", cycle - in_cycle_q[0]));
          end
          void'(model_q.pop_front());
          void'(in_cycle_q.pop_front());
        end
      end
      src_taken = in_valid && in_ready;
      if (src_taken) begin
        words_in++;
        model_q.push_back(in_data);
        in_cycle_q.push_back(cycle);
      end
    end else begin
      model_q.delete();
      in_cycle_q.delete();
    end
  end

  // Source: a new word only after the previous one was taken.
  always @(negedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else if (!in_valid || src_taken) begin
      in_valid <= ($urandom_range(99) < src_pct);
      in_data  <= random_word();
    end
  end

  // Sink, with the ready-path check in the middle of the cycle.
  always @(negedge clk) begin
    logic ready_before;
    out_ready = 1'b0;
    #200;
    ready_before = in_ready;
    out_ready    = 1'b1;
    #200;
    if (rst_n) begin
      if (SKID) begin
        report.check(in_ready == ready_before, "o_ready followed i_ready combinationally");
      end else begin
        report.check(in_ready == 1'b1 && ready_before == !out_valid,
                     "o_ready is not !o_valid || i_ready");
      end
    end
    out_ready = ($urandom_range(99) < sink_pct);
  end

  initial begin
    int unsigned start_out;
    report      = new(SKID ? "ita_skid_buffer" : "ita_pipe_reg");
    cycle       = 0;
    words_in    = 0;
    words_out   = 0;
    rate_window = 1'b0;
    src_pct     = 50;
    sink_pct    = 50;
    rst_n       = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned phase = 0; phase < 6; phase++) begin
      src_pct  = $urandom_range(100, 10);
      sink_pct = $urandom_range(100, 10);
      while (words_in < (phase + 1) * NUM_WORDS / 6) @(negedge clk);
      if (phase == 2) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    // Full rate: one word per cycle.
    src_pct  = 100;
    sink_pct = 100;
    repeat (10) @(negedge clk);
    start_out   = words_out;
    rate_window = 1'b1;
    repeat (200) @(negedge clk);
    rate_window = 1'b0;
    report.check(words_out - start_out == 200, $sformatf(
                 "full rate: %0d words in 200 cycles", words_out - start_out));
    // Drain.
    src_pct = 0;
    repeat (5) @(negedge clk);
    report.check(model_q.size() == 0 && !out_valid, "words left after drain");
    report.finish();
  end

  initial begin
    repeat (20 * NUM_WORDS + 1000) @(posedge clk);
    report.fail("watchdog");
    report.finish();
  end

endmodule
