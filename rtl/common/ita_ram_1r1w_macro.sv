// ita_ram_1r1w_macro: one ASAP7 1R1W register-file macro, selected by MACRO, behind generic
// ports. Used only by ita_ram_1r1w when ITA_USE_ASAP7_MACROS is defined; the tiling, packing
// and address decode stay in ita_ram_1r1w. The write port stores the bits of i_wr_data whose
// i_wr_mask bit is set; the read port drives o_rd_data with the word read at the previous edge
// of i_rd_clk (undefined after a cycle without a read). The two clocks may be unrelated.
// Latency: one read-clock cycle from a read to o_rd_data. No handshake.
module ita_ram_1r1w_macro
  import ita_ram_pkg::*;
#(
    parameter  ita_regfile_e MACRO  = REGFILE_128X64,
    localparam int unsigned  DEPTH  = REGFILE_MACROS[MACRO].depth,
    localparam int unsigned  WIDTH  = REGFILE_MACROS[MACRO].width,
    localparam int unsigned  ADDR_W = $clog2(DEPTH)
) (
    // write port
    input  logic              i_wr_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic [ WIDTH-1:0] i_wr_mask,  // per-bit write enable
    // read port
    input  logic              i_rd_clk,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data   // word read at the previous read-clock edge
);

`ifdef ITA_USE_ASAP7_MACROS
  case (MACRO)
    REGFILE_32X46: begin : g_fakeregfile_32x46
      fakeregfile_32x46 u_macro (
          .wclk     (i_wr_clk),
          .wen_in   (i_wr_en),
          .waddr_in (i_wr_addr),
          .wdata_in (i_wr_data),
          .wmask_in (i_wr_mask),
          .rclk     (i_rd_clk),
          .ren_in   (i_rd_en),
          .raddr_in (i_rd_addr),
          .rdata_out(o_rd_data)
      );
    end
    REGFILE_64X64: begin : g_fakeregfile_64x64
      fakeregfile_64x64 u_macro (
          .wclk     (i_wr_clk),
          .wen_in   (i_wr_en),
          .waddr_in (i_wr_addr),
          .wdata_in (i_wr_data),
          .wmask_in (i_wr_mask),
          .rclk     (i_rd_clk),
          .ren_in   (i_rd_en),
          .raddr_in (i_rd_addr),
          .rdata_out(o_rd_data)
      );
    end
    REGFILE_128X64: begin : g_fakeregfile_128x64
      fakeregfile_128x64 u_macro (
          .wclk     (i_wr_clk),
          .wen_in   (i_wr_en),
          .waddr_in (i_wr_addr),
          .wdata_in (i_wr_data),
          .wmask_in (i_wr_mask),
          .rclk     (i_rd_clk),
          .ren_in   (i_rd_en),
          .raddr_in (i_rd_addr),
          .rdata_out(o_rd_data)
      );
    end
    default:
    begin : g_unknown
      $error("%m: MACRO %0d is not a register-file macro", MACRO);
    end
  endcase
`else
  $error("%m: ita_ram_1r1w_macro needs ITA_USE_ASAP7_MACROS");
`endif

endmodule
