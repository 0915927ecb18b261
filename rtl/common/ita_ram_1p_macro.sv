// ita_ram_1p_macro: one ASAP7 one-port SRAM macro, selected by MACRO, behind generic ports.
// Used only by ita_ram_1p when ITA_USE_ASAP7_MACROS is defined; the tiling and the address
// decode stay in ita_ram_1p. The macro's pins map one to one: i_ce enables the access, i_we
// selects a write of i_wdata (else a read), o_rdata holds the word read at the previous clock
// edge and is undefined after a write or a cycle without access.
// Latency: one cycle from a read to o_rdata. No handshake.
module ita_ram_1p_macro
  import ita_ram_pkg::*;
#(
    parameter  ita_sram_1p_e MACRO  = SRAM_FAKERAM7_64X21,
    localparam int unsigned  DEPTH  = SRAM_1P_MACROS     [MACRO].depth,
    localparam int unsigned  WIDTH  = SRAM_1P_MACROS     [MACRO].width,
    localparam int unsigned  ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    // access port
    input  logic              i_ce,     // access this cycle
    input  logic              i_we,     // 1: write, 0: read
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata   // word read at the previous edge
);

`ifdef ITA_USE_ASAP7_MACROS
  case (MACRO)
    SRAM_FAKERAM7_64X21: begin : g_fakeram7_64x21
      fakeram7_64x21 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    SRAM_FAKERAM7_64X25: begin : g_fakeram7_64x25
      fakeram7_64x25 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    SRAM_FAKERAM7_64X28: begin : g_fakeram7_64x28
      fakeram7_64x28 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    SRAM_FAKERAM7_64X256: begin : g_fakeram7_64x256
      fakeram7_64x256 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    SRAM_FAKERAM7_128X64: begin : g_fakeram7_128x64
      fakeram7_128x64 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    SRAM_FAKERAM7_256X32: begin : g_fakeram7_256x32
      fakeram7_256x32 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    SRAM_FAKERAM7_256X34: begin : g_fakeram7_256x34
      fakeram7_256x34 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    SRAM_FAKERAM7_256X256: begin : g_fakeram7_256x256
      fakeram7_256x256 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    SRAM_FAKERAM7_2048X39: begin : g_fakeram7_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    SRAM_FAKERAM_256X64: begin : g_fakeram_256x64
      fakeram_256x64 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    SRAM_FAKERAM_256X128: begin : g_fakeram_256x128
      fakeram_256x128 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    SRAM_FAKERAM_512X8: begin : g_fakeram_512x8
      fakeram_512x8 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    SRAM_FAKERAM_64X20: begin : g_fakeram_64x20
      fakeram_64x20 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    SRAM_FAKERAM_64X22: begin : g_fakeram_64x22
      fakeram_64x22 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    SRAM_FAKERAM_32X46: begin : g_fakeram_32x46
      fakeram_32x46 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    default:
    begin : g_unknown
      $error("%m: MACRO %0d is not a one-port SRAM macro", MACRO);
    end
  endcase
`else
  $error("%m: ita_ram_1p_macro needs ITA_USE_ASAP7_MACROS");
`endif

endmodule
