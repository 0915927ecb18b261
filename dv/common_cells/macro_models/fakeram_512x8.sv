// fakeram_512x8: simulation model of the ASAP7 platform's one-port SRAM macro of the same name
// (512 words of 8 bits), with the macro's pin names. See ita_sram_1p_model.
// Latency: one cycle from a read to rd_out. No handshake, no reset.
module fakeram_512x8 (
    input  logic       clk,
    input  logic       ce_in,
    input  logic       we_in,
    input  logic [8:0] addr_in,
    input  logic [7:0] wd_in,
    output logic [7:0] rd_out
);

  ita_sram_1p_model #(
      .DEPTH(512),
      .WIDTH(8)
  ) u_model (
      .i_clk  (clk),
      .i_ce   (ce_in),
      .i_we   (we_in),
      .i_addr (addr_in),
      .i_wdata(wd_in),
      .o_rdata(rd_out)
  );

endmodule
