// ita_ram_1p_tb: self-checking test of ita_ram_1p against an associative-array model.
// Random reads, writes and idle cycles, with most reads aimed at written addresses and bursts
// at both ends of the address range; each read is checked exactly LATENCY cycles later, one
// more with the registered request stage (REQ_PIPE = 1) (the
// output is undefined at other times, and the macro models scramble it). EXP_MACROS states
// whether the build must map the array onto macros; when it does, the tiling chosen by
// ita_ram_pkg is compared with the expected macro type and grid (worked out by hand).
// The first RESET_CYCLES cycles hold the wrapper's reset low (i_rst_n, which only gates its
// assertions) while the enables, write enable and every address bit are random, from time 0,
// as a caller's are before its own reset reaches them: with a DEPTH that is not a power of
// two, out-of-range accesses then reach the wrapper, and its assertions must stay quiet.
module ita_ram_1p_tb #(
    parameter int unsigned DEPTH        = 1024,
    parameter int unsigned WIDTH        = 40,
    parameter int unsigned LATENCY      = 1,
    parameter bit          REQ_PIPE     = 1'b0,
    parameter int unsigned NUM_OPS      = 20000,
    parameter bit          EXP_MACROS   = 1'b0,
    parameter int unsigned EXP_MACRO    = 0,
    parameter int unsigned EXP_COLS     = 1,
    parameter int unsigned EXP_ROWS     = 1,
    parameter int unsigned RESET_CYCLES = 16
);
  import ita_cc_tb_pkg::*;
  import ita_ram_pkg::*;

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  typedef struct {
    int unsigned       due;
    logic [ADDR_W-1:0] addr;
    logic [WIDTH-1:0]  data;
  } expect_t;

  logic                      clk;
  logic                      rst_n;
  logic                      en;
  logic                      we;
  logic         [ADDR_W-1:0] addr;
  logic         [ WIDTH-1:0] wdata;
  logic         [ WIDTH-1:0] rdata;

  ita_tb_report              report;
  logic         [ WIDTH-1:0] model         [int unsigned];
  int unsigned               written       [$];
  expect_t                   expect_q      [$];
  int unsigned               cycle;
  int unsigned               reads_checked;

  ita_ram_1p #(
      .DEPTH   (DEPTH),
      .WIDTH   (WIDTH),
      .LATENCY (LATENCY),
      .REQ_PIPE(REQ_PIPE)
  ) dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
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

  always @(posedge clk) begin
    cycle++;
    while (expect_q.size() != 0 && expect_q[0].due == cycle) begin
      reads_checked++;
      report.check(rdata == expect_q[0].data, $sformatf(
                   "read of %0d: %h, expected %h", expect_q[0].addr, rdata, expect_q[0].data));
      void'(expect_q.pop_front());
    end
    if (rst_n !== 1'b1) begin
      // The accesses of the reset cycles are not modelled: nothing has been written yet, and
      // what they write is overwritten before it is read back as a checked word.
    end else if (en && we) begin
      if (!model.exists(32'(addr))) begin
        written.push_back(32'(addr));
      end
      model[32'(addr)] = wdata;
    end else if (en && model.exists(32'(addr))) begin
      expect_q.push_back('{due: cycle + LATENCY + 32'(REQ_PIPE), addr: addr,
                         data: model[32'(addr)]});
    end
  end

  // Address: a written one, one near either end of the range, or any.
  function automatic logic [ADDR_W-1:0] pick_addr();
    int unsigned choice;
    choice = $urandom_range(99);
    if (choice < 60 && written.size() != 0) begin
      return ADDR_W'(written[$urandom_range(written.size()-1)]);
    end else if (choice < 70) begin
      return ADDR_W'($urandom_range(7));
    end else if (choice < 80) begin
      return ADDR_W'(DEPTH - 1 - $urandom_range(7));
    end
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  initial begin
    report        = new("ita_ram_1p");
    cycle         = 0;
    reads_checked = 0;
    rst_n         = 1'b0;
    en            = 1'($urandom);
    we            = 1'($urandom);
    addr          = ADDR_W'($urandom);
    wdata         = random_word();
    report.check(dut.USE_MACROS == EXP_MACROS, $sformatf(
                 "macro mapping %0d, expected %0d", dut.USE_MACROS, EXP_MACROS));
    if (EXP_MACROS) begin
      ita_ram_tiling_t tiling;
      tiling = ita_sram_1p_tiling(DEPTH, WIDTH);
      report.check(tiling.macro == EXP_MACRO && tiling.cols == EXP_COLS && tiling.rows == EXP_ROWS,
                   $sformatf(
                   "tiling macro %0d %0dx%0d, expected macro %0d %0dx%0d",
                   tiling.macro,
                   tiling.cols,
                   tiling.rows,
                   EXP_MACRO,
                   EXP_COLS,
                   EXP_ROWS
                   ));
    end
    // Reset: random requests on every address bit, beyond DEPTH too.
    for (int unsigned i = 1; i < RESET_CYCLES; i++) begin
      @(negedge clk);
      en    = 1'($urandom);
      we    = 1'($urandom);
      addr  = ADDR_W'($urandom);
      wdata = random_word();
    end
    // Sequential fill of both ends, then random traffic.
    for (int unsigned i = 0; i < 16; i++) begin
      @(negedge clk);
      rst_n = 1'b1;
      en    = 1'b1;
      we    = 1'b1;
      addr  = (i < 8) ? ADDR_W'(i) : ADDR_W'(DEPTH - 16 + i);
      wdata = random_word();
    end
    for (int unsigned op = 0; op < NUM_OPS; op++) begin
      @(negedge clk);
      en    = ($urandom_range(99) < 85);
      we    = ($urandom_range(99) < 45);
      addr  = pick_addr();
      wdata = random_word();
    end
    @(negedge clk);
    en = 1'b0;
    repeat (LATENCY + 2) @(negedge clk);
    report.check(expect_q.size() == 0, "reads left unchecked");
    report.check(reads_checked > NUM_OPS / 4, $sformatf("only %0d reads checked", reads_checked));
    report.finish();
  end

  initial begin
    repeat (NUM_OPS + 1000) @(posedge clk);
    report.fail("watchdog");
    report.finish();
  end

endmodule
