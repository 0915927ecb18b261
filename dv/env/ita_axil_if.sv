// ita_axil_if: the AXI4-Lite control link (32-bit data, 16-bit byte address) and the level
// interrupt, in the control clock. The testbench is the master; rst_n mirrors the control
// reset. Clocking block cb samples one step before the edge and drives 1 ps after it.
`timescale 1ps / 1ps
interface ita_axil_if (
    input logic clk  // control clock
);
  logic [15:0] awaddr;
  logic [ 2:0] awprot;
  logic        awvalid;
  logic        awready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        wvalid;
  logic        wready;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;
  logic [15:0] araddr;
  logic [ 2:0] arprot;
  logic        arvalid;
  logic        arready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        rvalid;
  logic        rready;
  logic        irq;
  logic        rst_n;

  clocking cb @(posedge clk);
    default input #1step output #1;
    output awaddr, awprot, awvalid, wdata, wstrb, wvalid, bready;
    output araddr, arprot, arvalid, rready;
    input awready, wready, bresp, bvalid, arready, rdata, rresp, rvalid, irq, rst_n;
  endclocking
endinterface
