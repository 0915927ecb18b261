// ita_ctrl_l3_regs: the routing registers of the control unit (0x0500 - 0x05FF), core clock:
// ROUTER_MAC_LO/HI per port (CPU port last), L3_CTRL, ROUTER_IPV4, ROUTER_IPV6_0..3 and the
// read-only L3_STATUS. The register file decodes the range and drives one access at a time:
// o_mapped and o_rdata follow i_addr combinationally (the file registers them into its
// response), a write lands at the edge of i_write under the byte strobes.
// Every field resets to 0: the block bridges until software enables routing.
// Latency: none for reads, one edge for writes. Handshakes: none.
module ita_ctrl_l3_regs
  import ita_pkg::*;
#(
    parameter  ita_cfg_t    CFG = ITA_CFG_EDGE_SWITCH,
    localparam int unsigned NA  = ita_num_all_ports(CFG)
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // one register access of the range
    input  logic        [   7:0] i_addr,        // byte address within 0x0500 - 0x05FF
    input  logic                 i_write,       // pulse: write i_wdata under i_wstrb
    input  logic        [  31:0] i_wdata,
    input  logic        [   3:0] i_wstrb,
    output logic                 o_mapped,      // i_addr names a register
    output logic        [  31:0] o_rdata,
    // routing configuration, to the action resolver
    output ita_mac_t    [NA-1:0] o_router_mac,
    output ita_l3_cfg_t          o_l3_cfg,
    // table readiness after the clear sweeps: [0] IPv4, [1] IPv6, [2] next hops
    input  logic        [   2:0] i_ready
);

  localparam logic [7:0] OFS_MAC_END = 8'(8 * NA);  // ROUTER_MAC_LO/HI[p] at 8p, 8p + 4
  localparam logic [7:0] OFS_L3_CTRL = 8'h80;
  localparam logic [7:0] OFS_ROUTER_IPV4 = 8'h84;
  localparam logic [7:0] OFS_ROUTER_IPV6 = 8'h90;  // words 0 to 3
  localparam logic [7:0] OFS_L3_STATUS = 8'hA0;
  localparam int unsigned L3_CTRL_W = 6;
  localparam int unsigned PORT_IDX_W = 4;

  if (NA > 16) begin : g_check_ports
    $error("%m: %0d ports do not fit the router-MAC block", NA);
  end

  ita_mac_t    [        NA-1:0] mac_r;
  ita_l3_cfg_t                  cfg_r;
  logic                         is_mac;
  logic                         is_ipv6;
  logic        [PORT_IDX_W-1:0] port;
  logic        [           1:0] ipv6_word;

  assign is_mac    = (i_addr < OFS_MAC_END);
  assign is_ipv6   = (i_addr[7:4] == OFS_ROUTER_IPV6[7:4]);
  assign port      = i_addr[3+:PORT_IDX_W];
  assign ipv6_word = i_addr[3:2];

  // ------------------------------------------------------------------------------------------
  // Read decode
  // ------------------------------------------------------------------------------------------

  always_comb begin
    ita_mac_t mac;
    mac = '0;
    for (int unsigned p = 0; p < NA; p++) begin
      if (32'(port) == p) mac = mac_r[p];
    end
    o_mapped = 1'b1;
    o_rdata  = '0;
    if (is_mac) begin
      o_rdata = i_addr[2] ? 32'(mac[47:32]) : mac[31:0];
    end else if (is_ipv6) begin
      o_rdata = cfg_r.router_ipv6[32*ipv6_word+:32];
    end else begin
      unique case (i_addr)
        OFS_L3_CTRL: begin
          o_rdata = 32'({
            cfg_r.miss_trap,
            cfg_r.trap_router_ipv6,
            cfg_r.trap_router_ipv4,
            cfg_r.trap_ipv4_options,
            cfg_r.v6_enable,
            cfg_r.v4_enable
          });
        end
        OFS_ROUTER_IPV4: o_rdata = cfg_r.router_ipv4;
        OFS_L3_STATUS:   o_rdata = 32'(i_ready);
        default:         o_mapped = 1'b0;
      endcase
    end
  end

  // ------------------------------------------------------------------------------------------
  // Writes
  // ------------------------------------------------------------------------------------------

  logic [L3_CTRL_W-1:0] ctrl_merged;

  assign ctrl_merged = L3_CTRL_W'(ita_ctrl_pkg::ita_strobe_merge(o_rdata, i_wdata, i_wstrb));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mac_r <= '0;
      cfg_r <= '0;
    end else if (i_write && o_mapped) begin
      if (is_mac) begin
        for (int unsigned p = 0; p < NA; p++) begin
          if (32'(port) == p) begin
            if (i_addr[2]) begin
              mac_r[p][47:32] <= 16'(ita_ctrl_pkg::ita_strobe_merge(o_rdata, i_wdata, i_wstrb));
            end else begin
              mac_r[p][31:0] <= ita_ctrl_pkg::ita_strobe_merge(o_rdata, i_wdata, i_wstrb);
            end
          end
        end
      end else if (is_ipv6) begin
        cfg_r.router_ipv6[32*ipv6_word+:32] <=
            ita_ctrl_pkg::ita_strobe_merge(o_rdata, i_wdata, i_wstrb);
      end else if (i_addr == OFS_L3_CTRL) begin
        {cfg_r.miss_trap, cfg_r.trap_router_ipv6, cfg_r.trap_router_ipv4,
         cfg_r.trap_ipv4_options, cfg_r.v6_enable, cfg_r.v4_enable} <= ctrl_merged;
      end else if (i_addr == OFS_ROUTER_IPV4) begin
        cfg_r.router_ipv4 <= ita_ctrl_pkg::ita_strobe_merge(o_rdata, i_wdata, i_wstrb);
      end
    end
  end

  assign o_router_mac = mac_r;
  assign o_l3_cfg     = cfg_r;

  // L3_STATUS is read only: a write to it is ignored.

endmodule
