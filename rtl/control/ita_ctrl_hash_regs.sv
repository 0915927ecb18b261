// ita_ctrl_hash_regs: the load-balancing registers of the control unit (0x1000 - 0x10FF), core
// clock: HASH_SEED at 0x00 (the CRC's starting value, reset 0), HASH_FIELDS at 0x04 (bits 7:0,
// the key's field select, reset 0xFF), HASH_CTRL at 0x08 (bit 0 symmetric, reset 0) and
// LAG_MEMBER_DISABLE[k] at 0x10 + 4k (k below LAG_GROUPS, bits LAG_MEMBERS-1:0, reset 0). The
// ECMP and LAG tables are reached through the table access (TBL_ECMP_*, TBL_LAG_*). The
// register file decodes the range and drives one access at a time: o_mapped and o_rdata follow
// i_addr combinationally (the file registers them into its response), a write lands at the
// edge of i_write under the byte strobes.
// Latency: none for reads, one edge for writes. Handshakes: none.
module ita_ctrl_hash_regs
  import ita_lb_pkg::*;
#(
    parameter int unsigned LAG_GROUPS  = 8,
    parameter int unsigned LAG_MEMBERS = 8
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // one register access of the range
    input  logic          [ 7:0] i_addr,     // byte address within 0x1000 - 0x10FF
    input  logic                 i_write,    // pulse: write i_wdata under i_wstrb
    input  logic          [31:0] i_wdata,
    input  logic          [ 3:0] i_wstrb,
    output logic                 o_mapped,   // i_addr names a register
    output logic          [31:0] o_rdata,
    // hash settings, to the action resolver
    output ita_hash_cfg_t        o_hash_cfg
);

  localparam logic [7:0] OFS_HASH_SEED = 8'h00;
  localparam logic [7:0] OFS_HASH_FIELDS = 8'h04;
  localparam logic [7:0] OFS_HASH_CTRL = 8'h08;
  localparam int unsigned SYMMETRIC_BIT = 0;
  localparam logic [7:0] OFS_LAG_DISABLE = 8'h10;  // LAG_MEMBER_DISABLE[0], one word per group

  if (LAG_GROUPS < 1 || LAG_GROUPS > LAG_GROUPS_MAX || LAG_MEMBERS > LAG_MEMBERS_MAX)
  begin : g_check_lag
    $error("%m: %0d LAG groups of %0d members past the register layout", LAG_GROUPS, LAG_MEMBERS);
  end

  logic [        LAG_GROUPS_MAX-1:0][LAG_MEMBERS_MAX-1:0] lag_disable_r;
  logic                                                   lag_sel;  // i_addr names a LAG register
  logic [$clog2(LAG_GROUPS_MAX)-1:0]                      lag_group;

  // Group k's register is at byte offset 4k from LAG_MEMBER_DISABLE[0].
  assign lag_group = $clog2(LAG_GROUPS_MAX)'((i_addr - OFS_LAG_DISABLE) >> 2);
  assign lag_sel   = (i_addr >= OFS_LAG_DISABLE) && (i_addr < OFS_LAG_DISABLE + 8'(4 * LAG_GROUPS))
                  && (i_addr[1:0] == 2'b00);

  logic [       HASH_W-1:0] seed_r;
  logic [HASH_FIELDS_W-1:0] fields_r;
  logic                     symmetric_r;
  logic                     wr_seed;
  logic                     wr_fields;
  logic                     wr_ctrl;

  assign o_mapped  = (i_addr == OFS_HASH_SEED) || (i_addr == OFS_HASH_FIELDS)
                  || (i_addr == OFS_HASH_CTRL) || lag_sel;
  assign wr_seed = i_write && (i_addr == OFS_HASH_SEED);
  assign wr_fields = i_write && (i_addr == OFS_HASH_FIELDS) && i_wstrb[0];
  assign wr_ctrl = i_write && (i_addr == OFS_HASH_CTRL) && i_wstrb[0];

  always_comb begin
    o_rdata = '0;
    unique case (i_addr)
      OFS_HASH_SEED:   o_rdata = seed_r;
      OFS_HASH_FIELDS: o_rdata[HASH_FIELDS_W-1:0] = fields_r;
      OFS_HASH_CTRL:   o_rdata[SYMMETRIC_BIT] = symmetric_r;
      default:         o_rdata = '0;
    endcase
    if (lag_sel) o_rdata[LAG_MEMBERS_MAX-1:0] = lag_disable_r[lag_group];
  end

  // Bits past the configuration's groups and members stay zero.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lag_disable_r <= '0;
    end else if (i_write && lag_sel && i_wstrb[0]) begin
      lag_disable_r[lag_group] <= LAG_MEMBERS_MAX'(i_wdata[LAG_MEMBERS-1:0]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seed_r      <= '0;
      fields_r    <= '1;
      symmetric_r <= 1'b0;
    end else begin
      for (int unsigned b = 0; b < 4; b++) begin
        if (wr_seed && i_wstrb[b]) seed_r[8*b+:8] <= i_wdata[8*b+:8];
      end
      if (wr_fields) fields_r <= i_wdata[HASH_FIELDS_W-1:0];
      if (wr_ctrl) symmetric_r <= i_wdata[SYMMETRIC_BIT];
    end
  end

  assign o_hash_cfg.seed        = seed_r;
  assign o_hash_cfg.fields      = fields_r;
  assign o_hash_cfg.symmetric   = symmetric_r;
  assign o_hash_cfg.lag_disable = lag_disable_r;

endmodule
