// ita_ctrl_edit_regs: the packet editor's registers of the control unit (0x0A00 - 0x0AFF),
// core clock: EDIT_PORT[p] at 4p for p = 0 .. NP (the CPU port last), bit 0 untag_default;
// EDIT_CTRL at 0x40, bit 0 mpls_ttl_uniform.
// The register file decodes the range and drives one access at a time: o_mapped and o_rdata
// follow i_addr combinationally (the file registers them into its response), a write lands at
// the edge of i_write under the byte strobe of lane 0. Every field resets to 0.
// Latency: none for reads, one edge for writes. Handshakes: none.
module ita_ctrl_edit_regs
  import ita_pkg::*;
#(
    parameter  ita_cfg_t    CFG = ITA_CFG_EDGE_SWITCH,
    localparam int unsigned NA  = ita_num_all_ports(CFG)
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // one register access of the range
    input  logic          [ 7:0] i_addr,     // byte address within 0x0A00 - 0x0AFF
    input  logic                 i_write,    // pulse: write i_wdata under i_wstrb
    input  logic          [31:0] i_wdata,
    input  logic          [ 3:0] i_wstrb,
    output logic                 o_mapped,   // i_addr names a register
    output logic          [31:0] o_rdata,
    // editor settings, to the egress dispatcher
    output ita_edit_cfg_t        o_edit_cfg
);

  localparam int unsigned PORT_IDX_W = 6;  // word index within the range
  localparam int unsigned UNTAG_BIT = 0;
  localparam logic [7:0] CTRL_ADDR = 8'h40;  // EDIT_CTRL
  localparam int unsigned UNIFORM_BIT = 0;

  if (NA > MAX_PORTS + 1) begin : g_check_ports
    $error("%m: %0d ports do not fit the editor settings", NA);
  end

  logic [PORT_IDX_W-1:0] port;
  logic                  port_sel;  // i_addr names EDIT_PORT[port]
  logic                  ctrl_sel;  // i_addr names EDIT_CTRL
  logic [        NA-1:0] untag_r;
  logic                  uniform_r;

  assign port     = i_addr[2+:PORT_IDX_W];
  assign port_sel = (32'(port) < NA);
  assign ctrl_sel = ({i_addr[7:2], 2'b00} == CTRL_ADDR);
  assign o_mapped = port_sel || ctrl_sel;

  // The two selects never hold together (EDIT_CTRL lies past the last port's register).
  always_comb begin
    o_rdata = '0;
    if (ctrl_sel) begin
      o_rdata[UNIFORM_BIT] = uniform_r;
    end else begin
      o_rdata[UNTAG_BIT] = port_sel && untag_r[port[$clog2(NA)-1:0]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      uniform_r <= 1'b0;
    end else if (i_write && i_wstrb[0] && ctrl_sel) begin
      uniform_r <= i_wdata[UNIFORM_BIT];
    end
  end

  for (genvar p = 0; p < NA; p++) begin : g_port
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        untag_r[p] <= 1'b0;
      end else if (i_write && i_wstrb[0] && (port == PORT_IDX_W'(p))) begin
        untag_r[p] <= i_wdata[UNTAG_BIT];
      end
    end
  end

  always_comb begin
    o_edit_cfg                  = '0;
    o_edit_cfg.untag_default    = (MAX_PORTS + 1)'(untag_r);
    o_edit_cfg.mpls_ttl_uniform = uniform_r;
  end

  logic unused_wdata;
  assign unused_wdata = ^{i_wdata[31:1], i_wstrb[3:1], i_addr[1:0]};

endmodule
