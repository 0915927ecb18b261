`timescale 1ns / 10ps
// ita_xreset_fifo_tb: ita_async_fifo out of reset from X in a four-state simulator (Icarus),
// on the RTL: every register and memory starts at X, as at gate level. Holds both resets low
// for RESET_CYCLES write-clock cycles, releases them and runs IDLE_CYCLES read-clock cycles
// with no write and no read, then writes and commits one entry and reads it.
// Check: from the release on, o_rd_valid, o_wr_ready, o_rd_count, o_wr_free and the in-reset
// flags are 0 or 1 at every fall of their clock; the written entry is read back with its data.
// A control decision taken from a register without reset (or from a memory) shows as an X.
// Ends with "ita_xreset_fifo_tb PASS" or "ita_xreset_fifo_tb FAIL: <reason>" ($fatal).
module ita_xreset_fifo_tb #(
    parameter bit          PACKET_MODE  = 1'b1,
    parameter bit          OUT_REG      = 1'b1,
    parameter int unsigned RESET_CYCLES = 4,
    parameter int unsigned IDLE_CYCLES  = 200
);

  localparam int unsigned Width = 16;
  localparam int unsigned Depth = 16;
  localparam int unsigned CountW = $clog2(Depth) + 1;
  localparam logic [Width-1:0] Word = 16'h5a3c;
  // Reported unknown samples before the report is cut short.
  localparam int unsigned MaxReports = 4;

  logic              wr_clk = 1'b0;
  logic              rd_clk = 1'b0;
  logic              rst_n = 1'b0;
  logic              wr_valid = 1'b0;
  logic              wr_commit = 1'b0;
  logic              rd_ready = 1'b0;
  logic              wr_ready;
  logic [CountW-1:0] wr_free;
  logic              wr_in_reset;
  logic              rd_valid;
  logic [ Width-1:0] rd_data;
  logic [CountW-1:0] rd_count;
  logic              rd_in_reset;

  // Write clock 390.625 MHz, read clock 625 MHz, unrelated phases.
  always #(1.28) wr_clk = !wr_clk;
  initial begin
    #0.37;
    forever #(0.8) rd_clk = !rd_clk;
  end

  // The netlist of ita_async_fifo with WIDTH 16, DEPTH 16 and this bench's PACKET_MODE and
  // OUT_REG (dv/gate/xreset_check.sh).
  ita_async_fifo u_dut (
      .i_wr_clk     (wr_clk),
      .i_wr_rst_n   (rst_n),
      .i_wr_valid   (wr_valid),
      .o_wr_ready   (wr_ready),
      .i_wr_data    (Word),
      .i_wr_commit  (wr_commit),
      .i_wr_drop    (1'b0),
      .o_wr_free    (wr_free),
      .o_wr_in_reset(wr_in_reset),
      .i_rd_clk     (rd_clk),
      .i_rd_rst_n   (rst_n),
      .o_rd_valid   (rd_valid),
      .i_rd_ready   (rd_ready),
      .o_rd_data    (rd_data),
      .o_rd_count   (rd_count),
      .o_rd_in_reset(rd_in_reset)
  );

  int unsigned              errors = 0;
  int unsigned              reports = 0;
  logic                     released = 1'b0;

  // Icarus's $isunknown of a concatenation is unreliable: the bits are gathered in a vector.
  logic        [CountW+1:0] rd_ctrl;
  logic        [CountW+1:0] wr_ctrl;
  assign rd_ctrl = {rd_valid, rd_in_reset, rd_count};
  assign wr_ctrl = {wr_ready, wr_in_reset, wr_free};

  always @(negedge rd_clk) begin
    if (released && $isunknown(rd_ctrl)) begin
      errors++;
      if (reports < MaxReports) begin
        reports++;
        $display("ita_xreset_fifo_tb: read side unknown at %0.2f ns: valid %b in_reset %b count %b",
                 $realtime, rd_valid, rd_in_reset, rd_count);
      end
    end
  end

  always @(negedge wr_clk) begin
    if (released && $isunknown(wr_ctrl)) begin
      errors++;
      if (reports < MaxReports) begin
        reports++;
        $display("ita_xreset_fifo_tb: write side unknown at %0.2f ns: ready %b in_reset %b free %b",
                 $realtime, wr_ready, wr_in_reset, wr_free);
      end
    end
  end

  initial begin : b_main
    int unsigned waited;
    repeat (RESET_CYCLES) @(posedge wr_clk);
    #0.1 rst_n = 1'b1;
    released = 1'b1;
    repeat (IDLE_CYCLES) @(posedge rd_clk);
    // One entry, written and committed in one cycle, once the write side is ready.
    waited = 0;
    while (wr_ready !== 1'b1 && waited < 100) begin
      @(posedge wr_clk);
      waited++;
    end
    #0.1 wr_valid = 1'b1;
    wr_commit = PACKET_MODE;
    @(posedge wr_clk);
    #0.1 wr_valid = 1'b0;
    wr_commit = 1'b0;
    waited    = 0;
    while (rd_valid !== 1'b1 && waited < 100) begin
      @(posedge rd_clk);
      waited++;
    end
    if (rd_valid !== 1'b1) begin
      $display("ita_xreset_fifo_tb: the written entry was not offered in 100 read cycles");
      errors++;
    end else if (rd_data !== Word) begin
      $display("ita_xreset_fifo_tb: read data %h, written %h", rd_data, Word);
      errors++;
    end
    #0.1 rd_ready = 1'b1;
    @(posedge rd_clk);
    #0.1 rd_ready = 1'b0;
    repeat (20) @(posedge rd_clk);
    if (errors != 0) begin
      $display("ita_xreset_fifo_tb FAIL: %0d errors (PACKET_MODE %0d, OUT_REG %0d)", errors,
               PACKET_MODE, OUT_REG);
      $fatal(1);
    end
    $display("ita_xreset_fifo_tb PASS (PACKET_MODE %0d, OUT_REG %0d)", PACKET_MODE, OUT_REG);
    $finish;
  end

endmodule
