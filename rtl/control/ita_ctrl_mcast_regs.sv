// ita_ctrl_mcast_regs: the multicast, flooding and mirroring registers of the control unit
// (0x0700 - 0x07FF), core clock: FLOOD_CTRL, MIRROR_CTRL, MIRROR_INGRESS, FLOOD_GROUP[p] per
// port (CPU port last), and the read-only MCAST_STATUS and MCAST_INFO. The register file
// decodes the range and drives one access at a time: o_mapped and o_rdata follow i_addr
// combinationally (the file registers them into its response), a write lands at the edge of
// i_write under the byte strobes. Every field resets to 0: no flooding, no mirroring.
// Latency: none for reads, one edge for writes. Handshakes: none.
module ita_ctrl_mcast_regs
  import ita_pkg::*;
#(
    parameter  ita_cfg_t    CFG = ITA_CFG_EDGE_SWITCH,
    localparam int unsigned NA  = ita_num_all_ports(CFG)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // one register access of the range
    input  logic           [ 7:0] i_addr,       // byte address within 0x0700 - 0x07FF
    input  logic                  i_write,      // pulse: write i_wdata under i_wstrb
    input  logic           [31:0] i_wdata,
    input  logic           [ 3:0] i_wstrb,
    output logic                  o_mapped,     // i_addr names a register
    output logic           [31:0] o_rdata,
    // multicast configuration, to the action resolver and the replicator
    output ita_mcast_cfg_t        o_mcast_cfg,
    // group and list tables cleared after reset (replicator)
    input  logic                  i_ready
);

  localparam logic [7:0] OFS_FLOOD_CTRL = 8'h00;
  localparam logic [7:0] OFS_MIRROR_CTRL = 8'h04;
  localparam logic [7:0] OFS_MIRROR_INGRESS = 8'h08;
  localparam logic [7:0] OFS_MCAST_STATUS = 8'h0C;
  localparam logic [7:0] OFS_MCAST_INFO = 8'h10;
  localparam logic [7:0] OFS_FLOOD_GROUP = 8'h40;  // FLOOD_GROUP[p] at 0x40 + 4p
  localparam logic [7:0] OFS_FLOOD_GROUP_END = 8'(8'h40 + 4 * NA);
  localparam int unsigned PORT_IDX_W = 4;
  localparam int unsigned FLOOD_GROUP_EN_BIT = 16;
  localparam int unsigned BCAST_FLOOD_BIT = 4;
  localparam int unsigned MIRROR_QUEUE_LSB = 4;
  localparam int unsigned MIRROR_ENABLE_BIT = 8;
  localparam int unsigned MAX_NODES_LSB = 16;
  localparam int unsigned LIST_NODES = ita_rep_pkg::ita_rep_list_nodes(CFG);

  if (NA > 16) begin : g_check_ports
    $error("%m: %0d ports do not fit the flood-group block", NA);
  end

  ita_mcast_cfg_t                  cfg_r;
  logic                            is_group;
  logic           [PORT_IDX_W-1:0] port;
  logic           [          31:0] merged;

  assign is_group = (i_addr >= OFS_FLOOD_GROUP) && (i_addr < OFS_FLOOD_GROUP_END);
  assign port     = PORT_IDX_W'((i_addr - OFS_FLOOD_GROUP) >> 2);
  assign merged   = ita_ctrl_pkg::ita_strobe_merge(o_rdata, i_wdata, i_wstrb);

  // ------------------------------------------------------------------------------------------
  // Read decode
  // ------------------------------------------------------------------------------------------

  always_comb begin
    ita_flood_group_t group;
    group = '0;
    for (int unsigned p = 0; p < NA; p++) begin
      if (32'(port) == p) group = cfg_r.flood_group[p];
    end
    o_mapped = 1'b1;
    o_rdata  = '0;
    if (is_group) begin
      o_rdata[MCAST_GROUP_W-1:0]  = group.group;
      o_rdata[FLOOD_GROUP_EN_BIT] = group.enable;
    end else begin
      unique case (i_addr)
        OFS_FLOOD_CTRL: begin
          o_rdata[1:0]             = cfg_r.flood_mode;
          o_rdata[BCAST_FLOOD_BIT] = cfg_r.bcast_flood;
        end
        OFS_MIRROR_CTRL: begin
          o_rdata[PORT_W-1:0]                = cfg_r.mirror_port;
          o_rdata[MIRROR_QUEUE_LSB+:QUEUE_W] = cfg_r.mirror_queue;
          o_rdata[MIRROR_ENABLE_BIT]         = cfg_r.mirror_enable;
        end
        OFS_MIRROR_INGRESS: o_rdata[NA-1:0] = cfg_r.mirror_ingress[NA-1:0];
        OFS_MCAST_STATUS:   o_rdata[0] = i_ready;
        OFS_MCAST_INFO: begin
          o_rdata[15:0]             = 16'(LIST_NODES);
          o_rdata[MAX_NODES_LSB+:4] = 4'(NA);
        end
        default:            o_mapped = 1'b0;
      endcase
    end
  end

  // ------------------------------------------------------------------------------------------
  // Writes (the status and information registers are read only)
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= '0;
    end else if (i_write && o_mapped) begin
      if (is_group) begin
        for (int unsigned p = 0; p < NA; p++) begin
          if (32'(port) == p) begin
            cfg_r.flood_group[p].group  <= merged[MCAST_GROUP_W-1:0];
            cfg_r.flood_group[p].enable <= merged[FLOOD_GROUP_EN_BIT];
          end
        end
      end else if (i_addr == OFS_FLOOD_CTRL) begin
        cfg_r.flood_mode  <= ita_flood_mode_e'(merged[1:0]);
        cfg_r.bcast_flood <= merged[BCAST_FLOOD_BIT];
      end else if (i_addr == OFS_MIRROR_CTRL) begin
        cfg_r.mirror_port   <= merged[PORT_W-1:0];
        cfg_r.mirror_queue  <= merged[MIRROR_QUEUE_LSB+:QUEUE_W];
        cfg_r.mirror_enable <= merged[MIRROR_ENABLE_BIT];
      end else if (i_addr == OFS_MIRROR_INGRESS) begin
        cfg_r.mirror_ingress[NA-1:0] <= merged[NA-1:0];
      end
    end
  end

  assign o_mcast_cfg = cfg_r;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Fields of ports past the CPU port stay zero.
  property p_absent_ports_zero;
    @(posedge i_clk) disable iff (!i_rst_n) (32'(cfg_r.mirror_ingress) >> NA) == 0;
  endproperty
  a_absent_ports_zero :
  assert property (p_absent_ports_zero)
  else $error("%m: mirror bit set for a port past the CPU port");
`endif

endmodule
