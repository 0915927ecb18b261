// ita_credit_counter_tb: self-checking test of ita_credit_counter against a counting model.
// A user takes credits at random while o_available, and returns outstanding ones at random
// (often in the same cycle as a take), including runs that exhaust all credits and runs that
// return all of them. o_credits and o_available are compared with the model every cycle, and
// a reset under traffic must restore MAX.
module ita_credit_counter_tb #(
    parameter int unsigned MAX        = 5,
    parameter int unsigned NUM_CYCLES = 20000
);
  import ita_cc_tb_pkg::*;

  localparam int unsigned COUNT_W = $clog2(MAX + 1);

  logic                       clk;
  logic                       rst_n;
  logic                       take;
  logic                       give_back;
  logic                       available;
  logic         [COUNT_W-1:0] credits;

  ita_tb_report               report;
  int unsigned                model_credits;
  int unsigned                take_pct;
  int unsigned                return_pct;
  int unsigned                both_seen;
  int unsigned                empty_seen;

  ita_credit_counter #(
      .MAX(MAX)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_take     (take),
      .i_return   (give_back),
      .o_available(available),
      .o_credits  (credits)
  );

  initial begin
    clk = 1'b0;
    forever #800 clk = !clk;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      model_credits = MAX;
    end else begin
      report.check(credits == COUNT_W'(model_credits), $sformatf(
                   "credits %0d, model %0d", credits, model_credits));
      report.check(available == (model_credits != 0), $sformatf("available %0d", available));
      if (take && give_back) begin
        both_seen++;
      end
      if (model_credits == 0) begin
        empty_seen++;
      end
      if (take) begin
        model_credits--;
      end
      if (give_back) begin
        model_credits++;
      end
    end
  end

  always @(negedge clk) begin
    take      = rst_n && (model_credits != 0) && ($urandom_range(99) < take_pct);
    give_back = rst_n && (model_credits != MAX) && ($urandom_range(99) < return_pct);
  end

  initial begin
    report        = new("ita_credit_counter");
    model_credits = MAX;
    both_seen     = 0;
    empty_seen    = 0;
    take_pct      = 50;
    return_pct    = 50;
    rst_n         = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned phase = 0; phase < 10; phase++) begin
      take_pct   = (phase % 3 == 0) ? 90 : $urandom_range(100, 10);
      return_pct = (phase % 3 == 1) ? 90 : $urandom_range(100, 10);
      repeat (NUM_CYCLES / 10) @(negedge clk);
      if (phase == 6) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    // With MAX = 1 a take (needs the credit) and a return (needs it taken) exclude each other.
    report.check((both_seen > 10 || MAX == 1) && empty_seen > 10, $sformatf(
                 "corners not reached: %0d take+return, %0d empty", both_seen, empty_seen));
    report.finish();
  end

  initial begin
    repeat (NUM_CYCLES + 1000) @(posedge clk);
    report.fail("watchdog");
    report.finish();
  end

endmodule
