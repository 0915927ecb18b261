// fakeram7_128x64: simulation model of the ASAP7 platform's one-port SRAM macro of the same name
// (128 words of 64 bits), with the macro's pin names. See ita_sram_1p_model.
// Latency: one cycle from a read to rd_out. No handshake, no reset.
module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  ita_sram_1p_model #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_model (
      .i_clk  (clk),
      .i_ce   (ce_in),
      .i_we   (we_in),
      .i_addr (addr_in),
      .i_wdata(wd_in),
      .o_rdata(rd_out)
  );

endmodule
