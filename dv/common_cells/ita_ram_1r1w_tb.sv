// ita_ram_1r1w_tb: self-checking test of ita_ram_1r1w against an associative-array model.
// DUAL_CLOCK = 0: a write and a read may happen every cycle; one read in ten targets the
// address written in the same cycle and must return the OLD word, one in ten each the address
// written one and two cycles earlier (the NEW word; with WR_PIPE = 1 the distance-1 read is
// the bypass of the pending write). DUAL_CLOCK = 1: the writer
// runs on WR_PERIOD_PS and the reader on RD_PERIOD_PS; neither touches an address the other
// used within three periods of the slower clock (the wrapper's usage rule). Each read is
// checked exactly one read-clock cycle later. EXP_MACROS and the expected tiling are checked
// as in ita_ram_1p_tb, including the number of entries packed per macro row; FORCE_MACROS
// maps an array of any size onto the macros. The first RESET_CYCLES cycles of each port's
// clock hold its reset low (i_rst_n, i_rd_rst_n: they only gate the wrapper's assertions)
// while its enable and every address bit are random from time 0, as a caller's are before its
// own reset reaches them (beyond DEPTH when it is not a power of two): the wrapper's
// assertions must stay quiet; nothing is modelled or checked before the reset's release.
module ita_ram_1r1w_tb #(
    parameter int unsigned DEPTH         = 1024,
    parameter int unsigned WIDTH         = 20,
    parameter bit          DUAL_CLOCK    = 1'b0,
    parameter bit          WR_PIPE       = 1'b0,
    parameter bit          FORCE_MACROS  = 1'b0,
    parameter int unsigned WR_PERIOD_PS  = 1600,
    parameter int unsigned RD_PERIOD_PS  = 1600,
    parameter int unsigned NUM_OPS       = 20000,
    parameter bit          EXP_MACROS    = 1'b0,
    parameter int unsigned EXP_MACRO     = 0,
    parameter int unsigned EXP_COLS      = 1,
    parameter int unsigned EXP_ROWS      = 1,
    parameter int unsigned EXP_PACK_LOG2 = 0,
    parameter int unsigned RESET_CYCLES  = 16
);
  import ita_cc_tb_pkg::*;
  import ita_ram_pkg::*;

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned SLOW_PS = (WR_PERIOD_PS > RD_PERIOD_PS) ? WR_PERIOD_PS : RD_PERIOD_PS;
  localparam longint unsigned GUARD_PS = 3 * SLOW_PS;

  logic wr_clk;
  logic rd_clk;
  logic rd_clk_port;
  logic wr_rst_n;
  logic rd_rst_n;
  logic wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;

  ita_tb_report report;
  logic [WIDTH-1:0] model[int unsigned];
  int unsigned written[$];
  longint unsigned wr_touch[int unsigned];  // last time the writer chose the address
  longint unsigned rd_touch[int unsigned];  // last time the reader chose the address
  bit expect_valid;
  logic [ADDR_W-1:0] expect_addr;
  logic [WIDTH-1:0] expect_data;
  int unsigned reads_checked;
  int unsigned same_addr_reads;
  int unsigned raw_reads[3];  // reads issued 0, 1, 2 cycles after a write of the address
  bit prev_wr_en[2];  // port writes of the previous two cycles, most recent first
  logic [ADDR_W-1:0] prev_wr_addr[2];
  bit writer_done;
  bit reader_done;

  assign rd_clk_port = DUAL_CLOCK ? rd_clk : 1'b0;

  ita_ram_1r1w #(
      .DEPTH       (DEPTH),
      .WIDTH       (WIDTH),
      .DUAL_CLOCK  (DUAL_CLOCK),
      .WR_PIPE     (WR_PIPE),
      .FORCE_MACROS(FORCE_MACROS)
  ) dut (
      .i_clk     (wr_clk),
      .i_rd_clk  (rd_clk_port),
      .i_rst_n   (wr_rst_n),
      .i_rd_rst_n(rd_rst_n),
      .i_wr_en   (wr_en),
      .i_wr_addr (wr_addr),
      .i_wr_data (wr_data),
      .i_rd_en   (rd_en),
      .i_rd_addr (rd_addr),
      .o_rd_data (rd_data)
  );

  initial begin
    wr_clk = 1'b0;
    forever #(WR_PERIOD_PS / 2) wr_clk = !wr_clk;
  end

  // The read clock is the write clock unless DUAL_CLOCK; its phase is offset to avoid
  // coincident edges.
  initial begin
    rd_clk = 1'b0;
    if (DUAL_CLOCK) begin
      #333;
      forever #(RD_PERIOD_PS / 2) rd_clk = !rd_clk;
    end
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] bits;
    for (int unsigned i = 0; i < WIDTH; i += 32) begin
      bits[i+:32] = $urandom;
    end
    return bits[WIDTH-1:0];
  endfunction

  function automatic bit recently(longint unsigned touch[int unsigned], int unsigned a);
    return touch.exists(a) && ($time < touch[a] + GUARD_PS);
  endfunction

  // Read check and model update of the read port. In single-clock mode this runs before the
  // write update of the same edge, so a same-address read sees the old word.
  task automatic read_port_edge();
    if (rd_rst_n !== 1'b1) begin
      expect_valid = 1'b0;
      return;
    end
    if (expect_valid) begin
      reads_checked++;
      report.check(rd_data == expect_data, $sformatf(
                   "read of %0d: %h, expected %h", expect_addr, rd_data, expect_data));
    end
    expect_valid = rd_en && model.exists(32'(rd_addr));
    if (expect_valid) begin
      expect_addr = rd_addr;
      expect_data = model[32'(rd_addr)];
      if (wr_en && wr_addr == rd_addr) begin
        same_addr_reads++;
      end
    end
  endtask

  task automatic write_port_edge();
    if (wr_rst_n !== 1'b1) return;
    prev_wr_en[1]   = prev_wr_en[0];
    prev_wr_addr[1] = prev_wr_addr[0];
    prev_wr_en[0]   = wr_en;
    prev_wr_addr[0] = wr_addr;
    if (wr_en) begin
      if (!model.exists(32'(wr_addr))) begin
        written.push_back(32'(wr_addr));
      end
      model[32'(wr_addr)] = wr_data;
    end
  endtask

  always @(posedge wr_clk) begin
    if (!DUAL_CLOCK) begin
      read_port_edge();
    end
    write_port_edge();
  end

  always @(posedge rd_clk) begin
    if (DUAL_CLOCK) begin
      read_port_edge();
    end
  end

  function automatic logic [ADDR_W-1:0] pick_addr();
    if ($urandom_range(99) < 60 && written.size() != 0) begin
      return ADDR_W'(written[$urandom_range(written.size()-1)]);
    end
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  // Writer, after its reset cycles of random requests.
  initial begin
    wr_rst_n    = 1'b0;
    wr_en       = 1'($urandom);
    wr_addr     = ADDR_W'($urandom);
    wr_data     = random_word();
    writer_done = 1'b0;
    for (int unsigned i = 1; i < RESET_CYCLES; i++) begin
      @(negedge wr_clk);
      wr_en   = 1'($urandom);
      wr_addr = ADDR_W'($urandom);
      wr_data = random_word();
    end
    @(negedge wr_clk);
    wr_rst_n = 1'b1;
    wr_en    = 1'b0;
    for (int unsigned op = 0; op < NUM_OPS; op++) begin
      @(negedge wr_clk);
      wr_en   = ($urandom_range(99) < 60);
      wr_addr = pick_addr();
      wr_data = random_word();
      if (DUAL_CLOCK) begin
        for (int unsigned tries = 0; tries < 8 && recently(rd_touch, 32'(wr_addr)); tries++) begin
          wr_addr = pick_addr();
        end
        if (recently(rd_touch, 32'(wr_addr))) begin
          wr_en = 1'b0;
        end
        if (wr_en) begin
          wr_touch[32'(wr_addr)] = $time;
        end
      end
    end
    @(negedge wr_clk);
    wr_en       = 1'b0;
    writer_done = 1'b1;
  end

  // Reader (on the write clock when single-clock), after its reset cycles of random requests.
  initial begin
    rd_rst_n    = 1'b0;
    rd_en       = 1'($urandom);
    rd_addr     = ADDR_W'($urandom);
    reader_done = 1'b0;
    for (int unsigned i = 1; i < RESET_CYCLES; i++) begin
      if (DUAL_CLOCK) @(negedge rd_clk);
      else @(negedge wr_clk);
      rd_en   = 1'($urandom);
      rd_addr = ADDR_W'($urandom);
    end
    if (DUAL_CLOCK) @(negedge rd_clk);
    else @(negedge wr_clk);
    rd_rst_n = 1'b1;
    rd_en    = 1'b0;
    for (int unsigned op = 0; op < NUM_OPS; op++) begin
      if (DUAL_CLOCK) begin
        @(negedge rd_clk);
      end else begin
        @(negedge wr_clk);
        #1;
      end
      rd_en   = ($urandom_range(99) < 70);
      rd_addr = pick_addr();
      if (DUAL_CLOCK) begin
        for (int unsigned tries = 0; tries < 8 && recently(wr_touch, 32'(rd_addr)); tries++) begin
          rd_addr = pick_addr();
        end
        if (recently(wr_touch, 32'(rd_addr))) begin
          rd_en = 1'b0;
        end
        if (rd_en) begin
          rd_touch[32'(rd_addr)] = $time;
        end
      end else begin
        int unsigned pick;
        pick = $urandom_range(9);
        if (pick == 0 && wr_en) begin
          rd_addr = wr_addr;
          raw_reads[0] += 32'(rd_en);
        end else if (pick == 1 && prev_wr_en[0]) begin
          rd_addr = prev_wr_addr[0];
          raw_reads[1] += 32'(rd_en);
        end else if (pick == 2 && prev_wr_en[1]) begin
          rd_addr = prev_wr_addr[1];
          raw_reads[2] += 32'(rd_en);
        end
      end
    end
    if (DUAL_CLOCK) begin
      @(negedge rd_clk);
    end else begin
      @(negedge wr_clk);
      #1;
    end
    rd_en       = 1'b0;
    reader_done = 1'b1;
  end

  initial begin
    report          = new("ita_ram_1r1w");
    reads_checked   = 0;
    same_addr_reads = 0;
    raw_reads       = '{default: 0};
    prev_wr_en      = '{default: 1'b0};
    expect_valid    = 1'b0;
    report.check(dut.USE_MACROS == EXP_MACROS, $sformatf(
                 "macro mapping %0d, expected %0d", dut.USE_MACROS, EXP_MACROS));
    if (EXP_MACROS) begin
      ita_ram_tiling_t tiling;
      tiling = ita_regfile_tiling(DEPTH, WIDTH);
      report.check(
          tiling.macro == EXP_MACRO && tiling.cols == EXP_COLS
                   && tiling.rows == EXP_ROWS && tiling.pack_log2 == EXP_PACK_LOG2,
          $sformatf(
          "tiling macro %0d %0dx%0d pack 2**%0d, expected %0d %0dx%0d 2**%0d",
          tiling.macro,
          tiling.cols,
          tiling.rows,
          tiling.pack_log2,
          EXP_MACRO,
          EXP_COLS,
          EXP_ROWS,
          EXP_PACK_LOG2
          ));
    end
    wait (writer_done && reader_done);
    repeat (3) @(posedge wr_clk);
    if (DUAL_CLOCK) begin
      repeat (3) @(posedge rd_clk);
    end
    report.check(reads_checked > NUM_OPS / 5, $sformatf("only %0d reads checked", reads_checked));
    if (!DUAL_CLOCK) begin
      report.check(same_addr_reads > NUM_OPS / 100, $sformatf(
                   "only %0d same-address reads", same_addr_reads));
      for (int unsigned gap = 0; gap < 3; gap++) begin
        report.check(raw_reads[gap] > NUM_OPS / 100, $sformatf(
                     "only %0d reads at distance %0d after a write", raw_reads[gap], gap));
      end
    end
    report.finish();
  end

  initial begin
    #((longint'(NUM_OPS) + 1000) * SLOW_PS);
    report.fail("watchdog");
    report.finish();
  end

endmodule
