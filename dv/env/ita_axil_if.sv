// ita_axil_if: the AXI4-Lite control link (32-bit data, 16-bit byte address) and the level
// interrupt, in the control clock. The testbench is the master; rst_n mirrors the control
// reset. Clocking block cb samples one step before the edge and drives 1 ps after it.
// Also counts the control cycles and, since the last reset, the handshakes of each channel
// and the cycles without a response while an access is outstanding (for protocol assertions
// and watchdogs of a bench).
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

  longint unsigned cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  int unsigned n_aw = 0;
  int unsigned n_w = 0;
  int unsigned n_b = 0;
  int unsigned n_ar = 0;
  int unsigned n_r = 0;
  int unsigned idle_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      n_aw        <= 0;
      n_w         <= 0;
      n_b         <= 0;
      n_ar        <= 0;
      n_r         <= 0;
      idle_cycles <= 0;
    end else begin
      if (awvalid && awready) n_aw <= n_aw + 1;
      if (wvalid && wready) n_w <= n_w + 1;
      if (bvalid && bready) n_b <= n_b + 1;
      if (arvalid && arready) n_ar <= n_ar + 1;
      if (rvalid && rready) n_r <= n_r + 1;
      if ((bvalid && bready) || (rvalid && rready) || (n_aw == n_b && n_w == n_b && n_ar == n_r))
        idle_cycles <= 0;
      else idle_cycles <= idle_cycles + 1;
    end
  end
endinterface
