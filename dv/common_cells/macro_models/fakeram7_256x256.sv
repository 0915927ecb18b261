// fakeram7_256x256: simulation model of the ASAP7 platform's one-port SRAM macro of the same name
// (256 words of 256 bits), with the macro's pin names. See ita_sram_1p_model.
// Latency: one cycle from a read to rd_out. No handshake, no reset.
module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  ita_sram_1p_model #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_model (
      .i_clk  (clk),
      .i_ce   (ce_in),
      .i_we   (we_in),
      .i_addr (addr_in),
      .i_wdata(wd_in),
      .o_rdata(rd_out)
  );

endmodule
