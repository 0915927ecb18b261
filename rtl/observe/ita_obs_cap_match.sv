// ita_obs_cap_match: capture trigger key and match of the observability unit, core clock.
// The parse result of every frame (taken at the parse-result handshake) is compared with key
// bits 447:0 of CAP_MATCH under CAP_MASK, sixteen 32-bit word compares in one stage and their
// reduction in the next, and queued with the fields a capture record needs in a FIFO; every
// decision (taken at the decision handshake) pops the FIFO's head, which carries the same tag
// (asserted: both streams have one record per frame, in bus order), compares key bits 511:448
// and presents the frame's metadata and match as one event.
// Latency: event two cycles after the decision handshake; the parse side needs two cycles
// from its handshake to the FIFO, far less than the resolver's latency.
// Handshakes: both inputs are observed only (valid and ready); the event is a pulse.
module ita_obs_cap_match (
    input logic i_clk,  // core clock
    input logic i_rst_n,  // core reset
    // parse results and decisions, observed
    input logic i_parse_valid,
    input logic i_parse_ready,
    input ita_pkg::ita_parse_result_t i_parse,
    input logic i_dec_valid,
    input logic i_dec_ready,
    input ita_pkg::ita_decision_t i_dec,
    input ita_pkg::ita_timestamp_t i_now,
    // trigger (CAP_MATCH, CAP_MASK)
    input logic [ita_obs_pkg::CAP_KEY_W-1:0] i_match,
    input logic [ita_obs_pkg::CAP_KEY_W-1:0] i_mask,
    // one event per decision
    output logic o_ev_valid,  // pulse
    output ita_obs_pkg::ita_cap_meta_t o_ev_meta,  // hdr_lost, trigger 0
    output logic o_ev_match
);

  import ita_pkg::*;
  import ita_obs_pkg::*;

  localparam int unsigned FIFO_DEPTH = 2 * ita_res_pkg::DEC_FIFO_DEPTH;
  localparam int unsigned PWORDS = CAP_KEY_PARSE_W / 32;  // parse-side key words
  localparam int unsigned CP_W = $bits(ita_cap_parse_t);

  // ------------------------------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------------------------------

  logic                                         p1_v_r;
  ita_parse_result_t                            p1_r;
  ita_cap_key_t                                 p1_key;
  logic              [              PWORDS-1:0] p1_word_ok;
  logic                                         p2_v_r;
  logic              [              PWORDS-1:0] p2_word_ok_r;
  ita_cap_parse_t                               p2_r;
  ita_cap_parse_t                               push_data;
  logic                                         fifo_full;
  logic                                         fifo_valid;
  logic                                         fifo_almost_full;
  logic                                         fifo_empty;
  logic              [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;
  ita_cap_parse_t                               fifo_head;
  logic              [                CP_W-1:0] fifo_head_bits;
  logic                                         d1_v_r;
  ita_decision_t                                d1_r;
  ita_timestamp_t                               d1_now_r;
  ita_cap_key_t                                 d1_key;
  logic                                         d1_match;
  logic                                         ev_v_r;
  ita_cap_meta_t                                ev_meta_r;
  logic                                         ev_match_r;

  // ------------------------------------------------------------------------------------------
  // Parse side: key, word compares, reduction, FIFO
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_v_r <= 1'b0;
      p2_v_r <= 1'b0;
    end else begin
      p1_v_r <= i_parse_valid && i_parse_ready;
      p2_v_r <= p1_v_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_parse_valid && i_parse_ready) p1_r <= i_parse;
  end

  always_comb begin
    p1_key                = '0;
    p1_key.dmac           = p1_r.dmac;
    p1_key.smac           = p1_r.smac;
    p1_key.vid            = p1_r.presence[PRES_VLAN0] ? p1_r.vlan[0].vid : '0;
    p1_key.ethertype      = p1_r.ethertype;
    p1_key.src_port       = p1_r.src_port;
    p1_key.src_ip         = p1_r.src_ip;
    p1_key.dst_ip         = p1_r.dst_ip;
    p1_key.ip_proto       = p1_r.ip_proto;
    p1_key.l4_src_port    = p1_r.l4_src_port;
    p1_key.l4_dst_port    = p1_r.l4_dst_port;
    p1_key.presence       = p1_r.presence;
    p1_key.malformed      = p1_r.malformed;
    p1_key.fragmented     = p1_r.fragmented;
    // The parse-depth and IPv4 checksum flags (key bits 437 and 438).
    p1_key.depth_exceeded = p1_r.depth_exceeded;
    p1_key.ipv4_cksum_bad = p1_r.ipv4_cksum_bad;
  end

  for (genvar w = 0; w < PWORDS; w++) begin : g_pword
    assign p1_word_ok[w] = (((p1_key[32*w+:32] ^ i_match[32*w+:32]) & i_mask[32*w+:32]) == '0);
  end

  always_ff @(posedge i_clk) begin
    if (p1_v_r) begin
      p2_word_ok_r         <= p1_word_ok;
      p2_r.tag             <= p1_r.tag;
      p2_r.match           <= 1'b0;
      p2_r.src_port        <= p1_r.src_port;
      p2_r.frame_len       <= p1_r.frame_len;
      p2_r.presence        <= p1_r.presence;
      p2_r.malformed       <= p1_r.malformed;
      p2_r.malformed_cause <= p1_r.malformed_cause;
      p2_r.fragmented      <= p1_r.fragmented;
      p2_r.depth_exceeded  <= p1_r.depth_exceeded;
      p2_r.ipv4_cksum_bad  <= p1_r.ipv4_cksum_bad;
      p2_r.rx_error        <= p1_r.rx_error;
      p2_r.injected        <= p1_r.inject.injected;
    end
  end

  always_comb begin
    push_data       = p2_r;
    push_data.match = &p2_word_ok_r;
  end

  ita_fifo_sync #(
      .WIDTH(CP_W),
      .DEPTH(FIFO_DEPTH)
  ) u_parse_fifo (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (p2_v_r),
      .i_data       (push_data),
      .o_full       (fifo_full),
      .o_almost_full(fifo_almost_full),
      .o_valid      (fifo_valid),
      .o_data       (fifo_head_bits),
      .i_pop        (d1_v_r),
      .o_empty      (fifo_empty),
      .o_count      (fifo_count)
  );

  assign fifo_head = ita_cap_parse_t'(fifo_head_bits);

  // ------------------------------------------------------------------------------------------
  // Decision side: pop, decision compare, event
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_v_r <= 1'b0;
      ev_v_r <= 1'b0;
    end else begin
      d1_v_r <= i_dec_valid && i_dec_ready;
      ev_v_r <= d1_v_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_dec_valid && i_dec_ready) begin
      d1_r     <= i_dec;
      d1_now_r <= i_now;
    end
  end

  always_comb begin
    d1_key          = '0;
    d1_key.action   = d1_r.action;
    d1_key.reason   = (d1_r.action == ACT_DROP) ? 5'(d1_r.drop_reason) : 5'(d1_r.trap_reason);
    d1_key.dst_port = d1_r.dst_port;
    d1_key.queue_id = d1_r.queue_id;
    d1_key.mcast    = d1_r.mcast;
    d1_key.mirror   = d1_r.mirror;
  end

  assign d1_match = fifo_head.match && ((((d1_key ^ i_match) & i_mask) >> CAP_KEY_PARSE_W) == '0);

  always_ff @(posedge i_clk) begin
    if (d1_v_r) begin
      ev_match_r <= d1_match;
      ev_meta_r <= '0;
      ev_meta_r.match <= d1_match;
      ev_meta_r.trap_reason <= d1_r.trap_reason;
      ev_meta_r.drop_reason <= d1_r.drop_reason;
      ev_meta_r.mirror <= d1_r.mirror;
      ev_meta_r.mcast_group <= d1_r.mcast_group;
      ev_meta_r.mcast <= d1_r.mcast;
      ev_meta_r.queue_id <= d1_r.queue_id;
      ev_meta_r.dst_port <= d1_r.dst_port;
      ev_meta_r.action <= d1_r.action;
      ev_meta_r.injected <= fifo_head.injected;
      ev_meta_r.rx_error <= fifo_head.rx_error;
      ev_meta_r.fragmented <= fifo_head.fragmented;
      ev_meta_r.depth_exceeded <= fifo_head.depth_exceeded;
      ev_meta_r.ipv4_cksum_bad <= fifo_head.ipv4_cksum_bad;
      ev_meta_r.malformed_cause <= fifo_head.malformed_cause;
      ev_meta_r.malformed <= fifo_head.malformed;
      ev_meta_r.presence <= fifo_head.presence;
      ev_meta_r.hdr_bytes       <= (32'(fifo_head.frame_len) >= HDR_BYTES) ? 8'(HDR_BYTES)
                                                                          : 8'(fifo_head.frame_len);
      ev_meta_r.cycle <= d1_now_r;
      ev_meta_r.frame_len <= fifo_head.frame_len;
      ev_meta_r.src_port <= fifo_head.src_port;
      ev_meta_r.tag <= d1_r.tag;
    end
  end

  assign o_ev_valid = ev_v_r;
  assign o_ev_meta  = ev_meta_r;
  assign o_ev_match = ev_match_r;

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------

  if ($bits(ita_cap_key_t) != CAP_KEY_W) begin : g_check_key
    $error("%m: the trigger key is %0d bits, not %0d", $bits(ita_cap_key_t), CAP_KEY_W);
  end
  if ($bits(ita_cap_meta_t) != CAP_WORD_W) begin : g_check_meta
    $error("%m: the capture metadata record is not %0d bits", CAP_WORD_W);
  end

  // Parse and decision fields that no key or record field takes.
  logic unused_fields;
  assign unused_fields = ^{p1_r.inject, p1_r.hdr_offset, p1_r.payload_offset, p1_r.vlan,
                           p1_r.mpls, p1_r.ip_ttl, p1_r.ip_tos, p1_r.ipv4_checksum,
                           p1_r.ip_length, p1_r.tcp_flags, p1_r.frame_len, d1_r.src_port,
                           d1_r.frame_len, d1_r.mirror_port, d1_r.trace, d1_r.edit, d1_r.flood,
                           d1_r.flood_ports,
                           p2_r.match, fifo_head.tag, p1_key[CAP_KEY_W-1:CAP_KEY_PARSE_W],
                           fifo_almost_full, fifo_empty, fifo_count};

`ifndef SYNTHESIS
  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) p2_v_r |-> !fifo_full;
  endproperty
  a_no_overflow :
  assert property (p_no_overflow)
  else $error("%m: capture parse FIFO overflow");

  property p_head_present;
    @(posedge i_clk) disable iff (!i_rst_n) d1_v_r |-> fifo_valid;
  endproperty
  a_head_present :
  assert property (p_head_present)
  else $error("%m: a decision without its parse result");

  property p_tag_pair;
    @(posedge i_clk) disable iff (!i_rst_n) d1_v_r |-> (fifo_head.tag == d1_r.tag);
  endproperty
  a_tag_pair :
  assert property (p_tag_pair)
  else $error("%m: decision tag differs from the parse result's");
`endif

endmodule
