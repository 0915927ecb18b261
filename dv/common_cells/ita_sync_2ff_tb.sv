// ita_sync_2ff_tb: self-checking test of ita_sync_2ff with unrelated source and destination
// clocks. The source changes i_data at random source edges; the model records i_data at each
// destination edge, and o_data must equal the value recorded two destination edges earlier
// (the simulator has no metastability, so the delay is exact); a reset edge loads RESET_VALUE
// into both stages. The reset is applied twice, the second time under traffic.
module ita_sync_2ff_tb #(
    parameter int unsigned             WIDTH         = 4,
    parameter logic        [WIDTH-1:0] RESET_VALUE   = 4'b1010,
    parameter int unsigned             SRC_PERIOD_PS = 2560,
    parameter int unsigned             DST_PERIOD_PS = 1600,
    parameter int unsigned             NUM_CYCLES    = 20000
);
  import ita_cc_tb_pkg::*;

  logic                     src_clk;
  logic                     dst_clk;
  logic                     dst_rst_n;
  logic         [WIDTH-1:0] src_data;
  logic         [WIDTH-1:0] dst_data;

  ita_tb_report             report;
  logic         [WIDTH-1:0] model_meta;
  logic         [WIDTH-1:0] model_out;
  bit                       model_valid;

  ita_sync_2ff #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) dut (
      .i_clk  (dst_clk),
      .i_rst_n(dst_rst_n),
      .i_data (src_data),
      .o_data (dst_data)
  );

  // Edges of the two clocks never coincide (odd phase offset).
  initial begin
    src_clk = 1'b0;
    forever #(SRC_PERIOD_PS / 2) src_clk = !src_clk;
  end

  initial begin
    dst_clk = 1'b0;
    #333;
    forever #(DST_PERIOD_PS / 2) dst_clk = !dst_clk;
  end

  always @(posedge src_clk) begin
    if ($urandom_range(3) == 0) begin
      src_data <= WIDTH'($urandom);
    end
  end

  // Model of the two stages: reset loads RESET_VALUE, otherwise the input moves one stage per
  // destination edge. The first check follows the first edge in reset.
  always @(posedge dst_clk) begin
    if (model_valid) begin
      report.check(dst_data == model_out, $sformatf("o_data %b, expected %b", dst_data, model_out));
    end
    model_out  = dst_rst_n ? model_meta : RESET_VALUE;
    model_meta = dst_rst_n ? src_data : RESET_VALUE;
    if (!dst_rst_n) begin
      model_valid = 1'b1;
    end
  end

  initial begin
    report      = new("ita_sync_2ff");
    model_valid = 1'b0;
    src_data    = '0;
    dst_rst_n   = 1'b0;
    repeat (4) @(negedge dst_clk);
    dst_rst_n = 1'b1;
    repeat (NUM_CYCLES / 2) @(negedge dst_clk);
    dst_rst_n = 1'b0;
    repeat (3) @(negedge dst_clk);
    dst_rst_n = 1'b1;
    repeat (NUM_CYCLES / 2) @(negedge dst_clk);
    report.finish();
  end

  initial begin
    repeat (NUM_CYCLES + 1000) @(posedge dst_clk);
    report.fail("watchdog");
    report.finish();
  end

endmodule
