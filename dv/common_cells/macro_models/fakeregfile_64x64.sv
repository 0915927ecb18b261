// fakeregfile_64x64: simulation model of the ASAP7 platform's 1R1W register-file macro of the
// same name (64 words of 64 bits, per-bit write mask), with the macro's pin names. See
// ita_regfile_model.
// Latency: one read-clock cycle from a read to rdata_out. No handshake, no reset.
module fakeregfile_64x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out
);

  ita_regfile_model #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_model (
      .i_wr_clk (wclk),
      .i_wr_en  (wen_in),
      .i_wr_addr(waddr_in),
      .i_wr_data(wdata_in),
      .i_wr_mask(wmask_in),
      .i_rd_clk (rclk),
      .i_rd_en  (ren_in),
      .i_rd_addr(raddr_in),
      .o_rdata  (rdata_out)
  );

endmodule
