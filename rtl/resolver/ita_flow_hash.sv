// ita_flow_hash: the per-frame flow hash of the load-balancing chapter. In the accept cycle the
// 40-byte key is built from the parse result (IP 5-tuple, ingress port and VLAN, or the MAC
// addresses, VLAN and EtherType of another frame), masked by the field select, folded by the
// symmetric option and registered with the CRC's starting value (HASH_SEED inverted). The
// next stage is the CRC-32 of the key (polynomial 0x04C11DB7, reflected): 32 XOR trees over
// constant subsets of the key and starting-value bits, registered and inverted. Further
// registers delay the hash to the stage that uses it.
// Latency: o_valid and o_hash LATENCY cycles after i_valid (at least 2). One frame per cycle.
// Handshakes: valid only, never stalled.
module ita_flow_hash
  import ita_pkg::*;
  import ita_lb_pkg::*;
#(
    parameter int unsigned LATENCY = 2
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    // frame in its accept cycle
    input  logic              i_valid,
    input  ita_parse_result_t i_parse,
    input  ita_vid_t          i_vid,    // the frame's VLAN (outer tag or port default)
    input  ita_hash_cfg_t     i_cfg,    // hash registers, sampled with the frame
    // hash, LATENCY cycles later
    output logic              o_valid,
    output ita_hash_t         o_hash
);

  if (LATENCY < 2) begin : g_check_latency
    $error("%m: LATENCY (%0d) below the two hash stages", LATENCY);
  end

  localparam lb_data_masks_t DATA_MASK = lb_crc_data_mask();
  localparam lb_init_masks_t INIT_MASK = lb_crc_init_mask();

  // ------------------------------------------------------------------------------------------
  // Key
  // ------------------------------------------------------------------------------------------

  logic                          is_ip;
  logic                          has_ports;
  logic          [IP_ADDR_W-1:0] src_field;
  logic          [IP_ADDR_W-1:0] dst_field;
  logic          [L4_PORT_W-1:0] sport_field;
  logic          [L4_PORT_W-1:0] dport_field;
  logic          [IP_ADDR_W-1:0] addr_a;
  logic          [IP_ADDR_W-1:0] addr_b;
  logic          [L4_PORT_W-1:0] port_a;
  logic          [L4_PORT_W-1:0] port_b;
  logic          [          7:0] proto_field;
  logic          [          7:0] ingress_field;
  logic          [         15:0] vid_field;
  ita_hash_key_t                 key;

  assign is_ip = i_parse.presence[PRES_IPV4] || i_parse.presence[PRES_IPV6];
  assign has_ports = (i_parse.presence[PRES_TCP] || i_parse.presence[PRES_UDP])
                  && !i_parse.fragmented;

  // Fields by frame kind, each zero when its select bit is clear.
  always_comb begin
    src_field     = is_ip ? i_parse.src_ip : IP_ADDR_W'(i_parse.smac);
    dst_field     = is_ip ? i_parse.dst_ip : IP_ADDR_W'(i_parse.dmac);
    sport_field   = '0;
    dport_field   = '0;
    proto_field   = '0;
    ingress_field = '0;
    if (is_ip) begin
      if (has_ports && i_cfg.fields[HF_L4_SRC]) sport_field = i_parse.l4_src_port;
      if (has_ports && i_cfg.fields[HF_L4_DST]) dport_field = i_parse.l4_dst_port;
      if (i_cfg.fields[HF_PROTO]) proto_field = i_parse.ip_proto;
      if (i_cfg.fields[HF_PORT]) ingress_field = 8'(i_parse.src_port);
    end else if (i_cfg.fields[HF_ETHERTYPE]) begin
      sport_field = i_parse.ethertype;
    end
    if (!i_cfg.fields[HF_SRC_ADDR]) src_field = '0;
    if (!i_cfg.fields[HF_DST_ADDR]) dst_field = '0;
    vid_field = i_cfg.fields[HF_VID] ? 16'(i_vid) : '0;
  end

  // Symmetric option: the XOR of the two directions' fields, the second field zero.
  always_comb begin
    addr_a = i_cfg.symmetric ? (src_field ^ dst_field) : src_field;
    addr_b = i_cfg.symmetric ? '0 : dst_field;
    port_a = i_cfg.symmetric ? (sport_field ^ dport_field) : sport_field;
    port_b = i_cfg.symmetric ? '0 : dport_field;
  end

  // Byte 0 of the key is fed first; fields in network order.
  always_comb begin
    key = '0;
    for (int unsigned b = 0; b < 16; b++) begin
      key[HK_SRC+b] = addr_a[8*(15-b)+:8];
      key[HK_DST+b] = addr_b[8*(15-b)+:8];
    end
    key[HK_PROTO]    = proto_field;
    key[HK_L4_SRC]   = port_a[15:8];
    key[HK_L4_SRC+1] = port_a[7:0];
    key[HK_L4_DST]   = port_b[15:8];
    key[HK_L4_DST+1] = port_b[7:0];
    key[HK_PORT]     = ingress_field;
    key[HK_VID]      = vid_field[15:8];
    key[HK_VID+1]    = vid_field[7:0];
  end

  // ------------------------------------------------------------------------------------------
  // Stage 1: key and starting value registered
  // ------------------------------------------------------------------------------------------

  logic          key_valid_r;
  ita_hash_key_t key_r;
  ita_hash_t     init_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_valid_r <= 1'b0;
    end else begin
      key_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      key_r  <= key;
      init_r <= ~i_cfg.seed;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 2: the XOR trees
  // ------------------------------------------------------------------------------------------

  logic      [HASH_KEY_BITS-1:0] key_bits;
  ita_hash_t                     crc;

  assign key_bits = key_r;

  always_comb begin
    for (int unsigned k = 0; k < HASH_W; k++) begin
      crc[k] = ^{key_bits & DATA_MASK[k], init_r & INIT_MASK[k]};
    end
  end

  logic      [LATENCY-2:0] valid_r;
  ita_hash_t [LATENCY-2:0] hash_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r[0] <= key_valid_r;
      for (int unsigned s = 1; s < LATENCY - 1; s++) begin
        valid_r[s] <= valid_r[s-1];
      end
    end
  end

  // The hash is the inverted register, as the frame check sequence is.
  always_ff @(posedge i_clk) begin
    if (key_valid_r) begin
      hash_r[0] <= ~crc;
    end
    for (int unsigned s = 1; s < LATENCY - 1; s++) begin
      if (valid_r[s-1]) begin
        hash_r[s] <= hash_r[s-1];
      end
    end
  end

  assign o_valid = valid_r[LATENCY-2];
  assign o_hash  = hash_r[LATENCY-2];

  // The hash reads only these fields of the parse result.
  logic unused_parse;
  assign unused_parse = ^{i_parse.tag, i_parse.rx_error, i_parse.frame_len, i_parse.inject,
                          i_parse.hdr_offset, i_parse.payload_offset, i_parse.vlan, i_parse.mpls,
                          i_parse.ip_ttl, i_parse.ip_tos, i_parse.ipv4_checksum,
                          i_parse.ip_length, i_parse.tcp_flags, i_parse.malformed,
                          i_parse.malformed_cause, i_parse.depth_exceeded,
                          i_parse.ipv4_cksum_bad, i_parse.presence};

  // The LAG member disables of the same register record are the member choice's.
  logic unused_lag_cfg;
  assign unused_lag_cfg = ^i_cfg.lag_disable;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // One hash per frame, LATENCY cycles after it.
  property p_one_hash;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LATENCY o_valid;
  endproperty
  a_one_hash :
  assert property (p_one_hash)
  else $error("%m: frame without its hash");

  property p_no_extra_hash;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(
        i_valid, LATENCY
    );
  endproperty
  a_no_extra_hash :
  assert property (p_no_extra_hash)
  else $error("%m: hash without a frame");
`endif

endmodule
