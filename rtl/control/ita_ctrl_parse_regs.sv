// ita_ctrl_parse_regs: the header parser's registers of the control unit (0x0F00 - 0x0F7F),
// core clock: PARSE_CTRL (0x00, bit 0 depth_drop: the action resolver's policy for a routed
// frame past the parse depth), PARSE_DEPTH_COUNT (0x04) and PARSE_CKSUM_COUNT (0x08), read-only
// counts of the parse results with depth_exceeded and with ipv4_cksum_bad, wrapping.
// The register file decodes the range and drives one access at a time: o_mapped and o_rdata
// follow i_addr combinationally (the file registers them into its response), a write lands at
// the edge of i_write under the byte strobe of lane 0. Every field resets to 0.
// Latency: none for reads, one edge for writes; an event is counted two edges after its
// cycle (input register, then the counter). Handshakes: none.
module ita_ctrl_parse_regs (
    input  logic        i_clk,
    input  logic        i_rst_n,
    // one register access of the range
    input  logic [ 7:0] i_addr,       // byte address within 0x0F00 - 0x0FFF
    input  logic        i_write,      // pulse: write i_wdata under i_wstrb
    input  logic [31:0] i_wdata,
    input  logic [ 3:0] i_wstrb,
    output logic        o_mapped,     // i_addr names a register
    output logic [31:0] o_rdata,
    // parse-result events (pulses, one per accepted parse result with the flag)
    input  logic        i_depth_evt,  // depth_exceeded
    input  logic        i_cksum_evt,  // ipv4_cksum_bad
    // policy, to the action resolver
    output logic        o_depth_drop  // 1 drops a routed frame past the depth, 0 traps it
);

  localparam logic [7:0] OFS_PARSE_CTRL = 8'h00;
  localparam logic [7:0] OFS_DEPTH_COUNT = 8'h04;
  localparam logic [7:0] OFS_CKSUM_COUNT = 8'h08;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned DEPTH_DROP_BIT = 0;

  logic               depth_drop_r;
  logic               depth_evt_r;
  logic               cksum_evt_r;
  logic [COUNT_W-1:0] depth_count_r;
  logic [COUNT_W-1:0] cksum_count_r;

  always_comb begin
    o_mapped = 1'b1;
    o_rdata  = '0;
    unique case (i_addr)
      OFS_PARSE_CTRL:  o_rdata[DEPTH_DROP_BIT] = depth_drop_r;
      OFS_DEPTH_COUNT: o_rdata = depth_count_r;
      OFS_CKSUM_COUNT: o_rdata = cksum_count_r;
      default:         o_mapped = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      depth_drop_r <= 1'b0;
    end else if (i_write && i_wstrb[0] && (i_addr == OFS_PARSE_CTRL)) begin
      depth_drop_r <= i_wdata[DEPTH_DROP_BIT];
    end
  end

  // The events come from the parser's result interface across the chip: registered first.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      depth_evt_r   <= 1'b0;
      cksum_evt_r   <= 1'b0;
      depth_count_r <= '0;
      cksum_count_r <= '0;
    end else begin
      depth_evt_r <= i_depth_evt;
      cksum_evt_r <= i_cksum_evt;
      if (depth_evt_r) depth_count_r <= depth_count_r + 1'b1;
      if (cksum_evt_r) cksum_count_r <= cksum_count_r + 1'b1;
    end
  end

  assign o_depth_drop = depth_drop_r;

  // The counts are read only: a write to them is ignored.
  logic unused_wdata;
  assign unused_wdata = ^{i_wdata[31:1], i_wstrb[3:1]};

endmodule
