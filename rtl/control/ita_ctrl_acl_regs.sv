// ita_ctrl_acl_regs: the ternary ACL's registers of the control unit (0x1100 - 0x11FF), core
// clock: ACL_CTRL (0x00: bit 0 enable, bit 1 IPv6 key), ACL_STATUS (0x04, read only: bit 0
// ready, bit 1 busy), ACL_RANGE_SEL (0x08: bit n, checker n compares the L4 destination port),
// ACL_RANGE[n] (0x40 + 4n: low bound in 15:0, high bound in 31:16) and ACL_PROFILE[n]
// (0x80 + 4n: ita_acl_action_t in 13:0). The register file decodes the range and drives one
// access at a time: o_mapped and o_rdata follow i_addr combinationally, a write lands at the
// edge of i_write under the byte strobes. Every field resets to 0.
// Latency: none for reads, one edge for writes. Handshakes: none.
module ita_ctrl_acl_regs
  import ita_pkg::*;
  import ita_acl_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // one register access of the range
    input  logic            [ 7:0] i_addr,     // byte address within 0x1100 - 0x11FF
    input  logic                   i_write,    // pulse: write i_wdata under i_wstrb
    input  logic            [31:0] i_wdata,
    input  logic            [ 3:0] i_wstrb,
    output logic                   o_mapped,   // i_addr names a register
    output logic            [31:0] o_rdata,
    // ACL settings and state
    output ita_acl_cfg_t           o_acl_cfg,
    input  ita_acl_status_t        i_status
);

  localparam logic [7:0] OFS_CTRL = 8'h00;
  localparam logic [7:0] OFS_STATUS = 8'h04;
  localparam logic [7:0] OFS_RANGE_SEL = 8'h08;
  localparam logic [7:0] OFS_RANGE = 8'h40;  // ACL_RANGES words
  localparam logic [7:0] OFS_PROFILE = 8'h80;  // ACL_PROFILES words

  logic         [31:0] wmask;
  logic                is_ctrl;
  logic                is_status;
  logic                is_range_sel;
  logic                is_range;
  logic                is_profile;
  logic         [ 3:0] word;
  ita_acl_cfg_t        cfg_r;

  assign word         = i_addr[5:2];
  assign is_ctrl      = (i_addr[7:2] == OFS_CTRL[7:2]);
  assign is_status    = (i_addr[7:2] == OFS_STATUS[7:2]);
  assign is_range_sel = (i_addr[7:2] == OFS_RANGE_SEL[7:2]);
  assign is_range     = (i_addr[7:6] == OFS_RANGE[7:6]) && (32'(word) < ACL_RANGES);
  assign is_profile   = (i_addr[7:6] == OFS_PROFILE[7:6]) && (32'(word) < ACL_PROFILES);
  assign o_mapped     = is_ctrl || is_status || is_range_sel || is_range || is_profile;

  for (genvar b = 0; b < 4; b++) begin : g_wmask
    assign wmask[8*b+:8] = {8{i_wstrb[b]}};
  end

  always_comb begin : p_rdata
    o_rdata = '0;
    if (is_ctrl) o_rdata[1:0] = {cfg_r.ipv6_key, cfg_r.enable};
    if (is_status) o_rdata[1:0] = {i_status.busy, i_status.ready};
    if (is_range_sel) o_rdata[ACL_RANGES-1:0] = cfg_r.range_dst;
    if (is_range) o_rdata = {cfg_r.range_hi[word[2:0]], cfg_r.range_lo[word[2:0]]};
    if (is_profile) o_rdata[ACL_ACTION_W-1:0] = cfg_r.profile[word];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= '0;
    end else if (i_write) begin
      if (is_ctrl) begin
        {cfg_r.ipv6_key, cfg_r.enable} <= ({cfg_r.ipv6_key, cfg_r.enable} & ~wmask[1:0])
                                         | (i_wdata[1:0] & wmask[1:0]);
      end
      if (is_range_sel) begin
        cfg_r.range_dst <= (cfg_r.range_dst & ~wmask[ACL_RANGES-1:0])
                         | (i_wdata[ACL_RANGES-1:0] & wmask[ACL_RANGES-1:0]);
      end
      if (is_range) begin
        {cfg_r.range_hi[word[2:0]], cfg_r.range_lo[word[2:0]]}
            <= ({cfg_r.range_hi[word[2:0]], cfg_r.range_lo[word[2:0]]} & ~wmask)
             | (i_wdata & wmask);
      end
      if (is_profile) begin
        cfg_r.profile[word] <= (cfg_r.profile[word] & ~wmask[ACL_ACTION_W-1:0])
                             | (i_wdata[ACL_ACTION_W-1:0] & wmask[ACL_ACTION_W-1:0]);
      end
    end
  end

  assign o_acl_cfg = cfg_r;

  logic unused_wdata;
  assign unused_wdata = ^{i_wdata, i_addr[1:0]};

endmodule
