// ita_fifo_sync_tb: self-checking test of ita_fifo_sync against a queue model.
// Phases: random push/pop with stalls on both sides at several rates, a reset under traffic,
// a full-rate phase (one push and one pop every cycle must be sustained), and a fill-to-full /
// drain phase that checks o_full, o_almost_full and the drain rate. Every cycle the head entry,
// o_count, o_empty, o_full and o_almost_full are compared with the model. With RAM storage
// (DEPTH * WIDTH > FLOP_MAX_BITS, or the array maps to macros) o_valid may lag the model by at
// most three cycles (four with WR_REG); a push into an empty FIFO is on o_valid one cycle later
// in every storage style.
module ita_fifo_sync_tb #(
    parameter int unsigned WIDTH         = 16,
    parameter int unsigned DEPTH         = 8,
    parameter int unsigned ALMOST_FULL   = DEPTH - 2,
    parameter int unsigned FLOP_MAX_BITS = ita_ram_pkg::FLOP_MAX_BITS,
    parameter int unsigned RANDOM_CYCLES = 20000,
    parameter bit          WR_REG        = 1'b0
);
  import ita_cc_tb_pkg::*;

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  // RAM storage as the cell's header defines it (mapping rule of ita_ram_pkg).
  localparam bit USE_RAM = (DEPTH * WIDTH > FLOP_MAX_BITS) || ita_ram_pkg::ita_regfile_use_macros(
      DEPTH, WIDTH
  );
  localparam int unsigned MAX_VALID_LAG = USE_RAM ? 3 + 32'(WR_REG) : 0;
  localparam int unsigned WATCHDOG_CYCLES = RANDOM_CYCLES + 20 * DEPTH + 10000;

  logic                       clk;
  logic                       rst_n;
  logic                       push;
  logic         [  WIDTH-1:0] push_data;
  logic                       full;
  logic                       almost_full;
  logic                       valid;
  logic         [  WIDTH-1:0] data;
  logic                       pop;
  logic                       empty;
  logic         [COUNT_W-1:0] count;

  ita_tb_report               report;
  logic         [  WIDTH-1:0] model_q                                                 [$];
  int unsigned                push_pct;
  int unsigned                pop_pct;
  int unsigned                valid_lag;
  int unsigned                cycle;
  int unsigned                pops_seen;
  bit                         empty_push;  // the last edge pushed into an empty model

  ita_fifo_sync #(
      .WIDTH        (WIDTH),
      .DEPTH        (DEPTH),
      .ALMOST_FULL  (ALMOST_FULL),
      .FLOP_MAX_BITS(FLOP_MAX_BITS),
      .WR_REG       (WR_REG)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_push       (push),
      .i_data       (push_data),
      .o_full       (full),
      .o_almost_full(almost_full),
      .o_valid      (valid),
      .o_data       (data),
      .i_pop        (pop),
      .o_empty      (empty),
      .o_count      (count)
  );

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

  // Checks at every rising edge, on the values before the edge; then updates the model.
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      report.check(count == COUNT_W'(model_q.size()), $sformatf(
                   "count %0d, model %0d", count, model_q.size()));
      report.check(empty == (model_q.size() == 0), $sformatf("empty %0d", empty));
      report.check(full == (model_q.size() == DEPTH), $sformatf("full %0d", full));
      report.check(almost_full == (model_q.size() >= ALMOST_FULL), $sformatf(
                   "almost_full %0d with %0d entries", almost_full, model_q.size()));
      if (empty_push) begin
        report.check(valid, "o_valid low in the cycle after a push into an empty FIFO");
      end
      empty_push = push && (model_q.size() == 0 || (pop && model_q.size() == 1));
      if (valid) begin
        if (model_q.size() == 0) begin
          report.fail("valid head entry while the model is empty");
        end else begin
          report.check(data == model_q[0], $sformatf("head %h, model %h", data, model_q[0]));
        end
        valid_lag = 0;
      end else if (model_q.size() != 0) begin
        valid_lag++;
        report.check(valid_lag <= MAX_VALID_LAG, $sformatf(
                     "o_valid low for %0d cycles with %0d entries", valid_lag, model_q.size()));
      end
      if (pop) begin
        pops_seen++;
        void'(model_q.pop_front());
      end
      if (push) begin
        model_q.push_back(push_data);
      end
    end else begin
      model_q.delete();
      valid_lag  = 0;
      empty_push = 1'b0;
    end
  end

  // Drives the inputs for the next edge from the registered outputs.
  task automatic drive_cycle(int unsigned push_percent, int unsigned pop_percent);
    @(negedge clk);
    push      = !full && ($urandom_range(99) < push_percent);
    push_data = random_word();
    pop       = valid && ($urandom_range(99) < pop_percent);
  endtask

  task automatic idle_cycles(int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      push = 1'b0;
      pop  = 1'b0;
    end
  endtask

  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    push  = 1'b0;
    pop   = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned pops_before;
    report    = new("ita_fifo_sync");
    push      = 1'b0;
    pop       = 1'b0;
    push_data = '0;
    rst_n     = 1'b0;
    cycle     = 0;
    pops_seen = 0;
    valid_lag = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Random traffic at several push/pop rates, with a reset in the middle.
    for (int unsigned phase = 0; phase < 8; phase++) begin
      push_pct = $urandom_range(95, 20);
      pop_pct  = $urandom_range(95, 20);
      repeat (RANDOM_CYCLES / 8) drive_cycle(push_pct, pop_pct);
      if (phase == 3) begin
        apply_reset(3);
      end
    end
    idle_cycles(1);
    while (valid) drive_cycle(0, 100);
    idle_cycles(5);

    // Full rate from empty: after the first word, one pop per cycle.
    pops_before = pops_seen;
    repeat (4 * DEPTH + 100) drive_cycle(100, 100);
    report.check(pops_seen - pops_before >= 4 * DEPTH + 100 - 4, $sformatf(
                 "full rate: %0d pops in %0d cycles", pops_seen - pops_before, 4 * DEPTH + 100));
    while (valid) drive_cycle(0, 100);
    idle_cycles(5);

    // Fill to full, then drain at full rate.
    while (!full) drive_cycle(100, 0);
    idle_cycles(3);
    report.check(full && almost_full && count == COUNT_W'(DEPTH), "not full after DEPTH pushes");
    pops_before = pops_seen;
    repeat (DEPTH + MAX_VALID_LAG + 2) drive_cycle(0, 100);
    report.check(pops_seen - pops_before == DEPTH, $sformatf(
                 "drain: %0d pops in %0d cycles", pops_seen - pops_before, DEPTH + MAX_VALID_LAG + 2
                 ));
    idle_cycles(3);
    report.check(empty && !valid, "not empty after draining");
    report.finish();
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    report.fail($sformatf("watchdog: %0d cycles", WATCHDOG_CYCLES));
    report.finish();
  end

endmodule
