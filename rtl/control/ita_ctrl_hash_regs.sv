// ita_ctrl_hash_regs: the flow-hash registers of the control unit (0x1000 - 0x10FF), core
// clock: HASH_SEED at 0x00 (the CRC's starting value, reset 0), HASH_FIELDS at 0x04 (bits 7:0,
// the key's field select, reset 0xFF) and HASH_CTRL at 0x08 (bit 0 symmetric, reset 0). The
// ECMP tables are reached through the table access (TBL_ECMP_GROUP, TBL_ECMP_BUCKET). The
// register file decodes the range and drives one access at a time: o_mapped and o_rdata follow
// i_addr combinationally (the file registers them into its response), a write lands at the
// edge of i_write under the byte strobes.
// Latency: none for reads, one edge for writes. Handshakes: none.
module ita_ctrl_hash_regs
  import ita_lb_pkg::*;
(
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

  logic [       HASH_W-1:0] seed_r;
  logic [HASH_FIELDS_W-1:0] fields_r;
  logic                     symmetric_r;
  logic                     wr_seed;
  logic                     wr_fields;
  logic                     wr_ctrl;

  assign o_mapped  = (i_addr == OFS_HASH_SEED) || (i_addr == OFS_HASH_FIELDS)
                  || (i_addr == OFS_HASH_CTRL);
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

  assign o_hash_cfg.seed      = seed_r;
  assign o_hash_cfg.fields    = fields_r;
  assign o_hash_cfg.symmetric = symmetric_r;

endmodule
