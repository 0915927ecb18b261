// ita_ctrl_vlan_regs: the 802.1Q bridging registers of the control unit (0x0E00 - 0x0EFF),
// core clock: VLAN_CTRL at 0x00, bit 0 enable (ingress filtering, per-VLAN learning and
// flooding, egress tagging by the VLAN table). The VLAN table itself is reached through the
// table access (TBL_VLAN). The register file decodes the range and drives one access at a
// time: o_mapped and o_rdata follow i_addr combinationally (the file registers them into its
// response), a write lands at the edge of i_write under the byte strobe of lane 0. Every field
// resets to 0.
// Latency: none for reads, one edge for writes. Handshakes: none.
module ita_ctrl_vlan_regs
  import ita_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // one register access of the range
    input  logic          [ 7:0] i_addr,     // byte address within 0x0E00 - 0x0EFF
    input  logic                 i_write,    // pulse: write i_wdata under i_wstrb
    input  logic          [31:0] i_wdata,
    input  logic          [ 3:0] i_wstrb,
    output logic                 o_mapped,   // i_addr names a register
    output logic          [31:0] o_rdata,
    // bridging settings, to the action resolver and the packet editor
    output ita_vlan_cfg_t        o_vlan_cfg
);

  localparam logic [7:0] OFS_VLAN_CTRL = 8'h00;
  localparam int unsigned ENABLE_BIT = 0;

  logic enable_r;

  assign o_mapped = (i_addr == OFS_VLAN_CTRL);

  always_comb begin
    o_rdata             = '0;
    o_rdata[ENABLE_BIT] = o_mapped && enable_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
    end else if (i_write && o_mapped && i_wstrb[0]) begin
      enable_r <= i_wdata[ENABLE_BIT];
    end
  end

  assign o_vlan_cfg.enable = enable_r;

  logic unused_wdata;
  assign unused_wdata = ^{i_wdata[31:1], i_wstrb[3:1]};

endmodule
