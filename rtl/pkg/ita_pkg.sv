// ita_pkg: shared definitions of Itasca-ESW.
// Holds the two shipped configuration records, the widths derived from them, the header-type,
// presence, drop-reason and trap-reason encodings, the records carried on every interface
// between units, and the constant functions that give the byte positions a header field can
// occupy in a core word. Metadata records are sized for the largest shipped configuration
// (Edge-switch); a smaller configuration leaves the upper bits of pointers and indices zero.
// Data words are not part of any record: they are ports of width ita_core_bits(CFG).
// No logic, no latency, no handshake: types, constants and constant functions only.
package ita_pkg;

  // ------------------------------------------------------------------------------------------
  // Configurations
  // ------------------------------------------------------------------------------------------

  // Selects one of the shipped configurations at the top level.
  typedef enum logic [0:0] {
    ITA_CONFIG_EDGE_SWITCH = 1'b0,
    ITA_CONFIG_LAB_MIN     = 1'b1
  } ita_config_e;

  // One configuration record; every unit takes it as its CFG parameter.
  typedef struct packed {
    int unsigned num_ports;        // MAC ports (the CPU port is one more, index num_ports)
    int unsigned core_bytes;       // core word width in bytes
    int unsigned queues_per_port;  // egress queues of every port, CPU port included
    int unsigned buffer_bytes;     // packet buffer size
    int unsigned mac_entries;      // MAC/VLAN table entries in the hashed buckets
    int unsigned mac_cam_entries;  // overflow CAM entries
    int unsigned ipv4_prefixes;    // prefix-match capacity, IPv4
    int unsigned ipv6_prefixes;    // prefix-match capacity, IPv6 (prefixes up to /64)
    int unsigned next_hops;        // next-hop table entries
    int unsigned mcast_groups;     // multicast groups
    int unsigned capture_entries;  // capture buffer records
    int unsigned parser_reg_mask;  // parser stage-boundary registers, bit i = after stage i
    int unsigned vlans;            // 802.1Q VLAN table entries (VIDs 0 to vlans - 1)
    int unsigned acl_rules;        // ternary ACL rules on the IPv4 key (half on the IPv6 key)
    int unsigned ecmp_groups;      // ECMP next-hop groups (next-hop indices 0 to ecmp_groups-1)
    int unsigned ecmp_members;     // members of one ECMP group, at most
    int unsigned lag_groups;       // link-aggregation groups
    int unsigned lag_members;      // member ports of one link-aggregation group, at most
  } ita_cfg_t;

  // Parser stage-boundary register masks of the shipped configurations. Bit i places a
  // register after parser stage i (stage order: see ita_parse_stage_e).
  localparam int unsigned PARSER_REG_MASK_EDGE = 32'h0000_00F5;
  localparam int unsigned PARSER_REG_MASK_LAB = 32'h0000_00F5;

  localparam ita_cfg_t ITA_CFG_EDGE_SWITCH = '{
      num_ports: 8,
      core_bytes: 64,
      queues_per_port: 8,
      buffer_bytes: 1048576,
      mac_entries: 16384,
      mac_cam_entries: 32,
      ipv4_prefixes: 4096,
      ipv6_prefixes: 1024,
      next_hops: 4096,
      mcast_groups: 1024,
      capture_entries: 256,
      parser_reg_mask: PARSER_REG_MASK_EDGE,
      vlans: 4096,
      acl_rules: 512,
      ecmp_groups: 512,
      ecmp_members: 16,
      lag_groups: 8,
      lag_members: 8
  };

  localparam ita_cfg_t ITA_CFG_LAB_MIN = '{
      num_ports: 4,
      core_bytes: 16,
      queues_per_port: 4,
      buffer_bytes: 16384,
      mac_entries: 64,
      mac_cam_entries: 4,
      ipv4_prefixes: 32,
      ipv6_prefixes: 8,
      next_hops: 16,
      mcast_groups: 8,
      capture_entries: 16,
      parser_reg_mask: PARSER_REG_MASK_LAB,
      vlans: 16,
      acl_rules: 16,
      ecmp_groups: 4,
      ecmp_members: 4,
      lag_groups: 2,
      lag_members: 4
  };

  function automatic ita_cfg_t ita_cfg_get(ita_config_e sel);
    return (sel == ITA_CONFIG_LAB_MIN) ? ITA_CFG_LAB_MIN : ITA_CFG_EDGE_SWITCH;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Fixed widths (sized for the largest shipped configuration)
  // ------------------------------------------------------------------------------------------

  localparam int unsigned MAX_PORTS = 8;  // MAC ports
  localparam int unsigned PORT_W = 4;  // MAC ports and the CPU port
  localparam int unsigned MAX_QUEUES_PER_PORT = 8;
  localparam int unsigned QUEUE_W = 3;  // queue within a port
  localparam int unsigned QID_W = 7;  // global queue index = port * QPP + queue
  localparam int unsigned LANE_BYTES = 8;  // packet start alignment on the core bus
  localparam int unsigned MAX_CORE_BYTES = 64;
  localparam int unsigned MAX_LANES = MAX_CORE_BYTES / LANE_BYTES;
  localparam int unsigned LANE_W = 3;  // lane index within the widest core word
  localparam int unsigned BYTE_IDX_W = 6;  // byte index within the widest core word
  localparam int unsigned CELL_BYTES = 64;  // packet buffer cell
  localparam int unsigned CELL_PTR_W = 14;  // cell pointer (16384 cells in 1 MiB)
  localparam int unsigned CELL_CNT_W = 5;  // cells of one frame (at most 24)
  localparam int unsigned DESC_PTR_W = 14;  // packet descriptor pointer (one per cell)
  localparam int unsigned FRAME_MIN_BYTES = 60;  // stream bytes, FCS not carried
  localparam int unsigned FRAME_MAX_BYTES = 1522;
  localparam int unsigned LEN_W = 11;  // frame length in bytes
  localparam int unsigned PARSE_DEPTH_BYTES = 128;
  localparam int unsigned OFFSET_W = 8;  // header offset from the first frame byte
  localparam int unsigned MAC_W = 48;
  localparam int unsigned VID_W = 12;
  localparam int unsigned ETHERTYPE_W = 16;
  localparam int unsigned IP_ADDR_W = 128;  // IPv4 addresses use bits 31:0
  localparam int unsigned L4_PORT_W = 16;
  localparam int unsigned MPLS_LABEL_W = 20;
  localparam int unsigned MAC_INDEX_W = 15;  // bucket entries, then CAM entries
  localparam int unsigned NEXTHOP_W = 12;
  localparam int unsigned MCAST_GROUP_W = 10;
  localparam int unsigned TIMESTAMP_W = 24;  // core-clock cycles, wraps
  localparam int unsigned TBL_INDEX_W = 24;
  localparam int unsigned TBL_DATA_W = 128;
  // Fewest core cycles from one dequeue request of a queue to the next request of the same
  // queue: the egress scheduler keeps this distance, and the queue manager's head prefetch
  // relies on it (a 64-byte frame at 25G lasts about 17 core cycles, so no port needs less).
  localparam int unsigned DEQ_MIN_GAP = 4;
  // Core cycles from a dequeue request to its response (ita_queue_manager, registered output).
  localparam int unsigned DEQ_LATENCY = 3;
  // Most copies of one stored packet: every MAC port, the CPU port and a mirror copy.
  localparam int unsigned MAX_COPIES = MAX_PORTS + 2;
  localparam int unsigned EDIT_IDX_W = NEXTHOP_W;  // packet editor's next-hop or edit index
  localparam int unsigned ALPHA_W = 4;  // admission alpha code, 2 ** (code - 6); 10..15 off
  localparam int unsigned ADM_DESC_W = 12;  // copy descriptor counts and limits, up to 4095
  localparam int unsigned TBL_TAG_W = 4;  // table access tag, echoed in the response
  localparam int unsigned PKT_TAG_W = 12;  // bus packet tag, assigned by the ingress aggregator
  localparam int unsigned STAT_BYTES_W = LEN_W;
  localparam int unsigned INJECT_HDR_BYTES = 8;
  localparam int unsigned TRAP_HDR_BYTES = 8;

  typedef logic [PORT_W-1:0] ita_port_t;
  typedef logic [QUEUE_W-1:0] ita_queue_t;
  typedef logic [QID_W-1:0] ita_qid_t;
  typedef logic [CELL_PTR_W-1:0] ita_cell_ptr_t;
  typedef logic [DESC_PTR_W-1:0] ita_desc_ptr_t;
  typedef logic [LEN_W-1:0] ita_len_t;
  typedef logic [OFFSET_W-1:0] ita_offset_t;
  typedef logic [MAC_W-1:0] ita_mac_t;
  typedef logic [VID_W-1:0] ita_vid_t;
  typedef logic [IP_ADDR_W-1:0] ita_ip_addr_t;
  typedef logic [TIMESTAMP_W-1:0] ita_timestamp_t;
  typedef logic [PKT_TAG_W-1:0] ita_pkt_tag_t;

  // ------------------------------------------------------------------------------------------
  // Derived values of a configuration
  // ------------------------------------------------------------------------------------------

  // Each function reads only the record fields it needs.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned ita_core_bits(ita_cfg_t cfg);
    return cfg.core_bytes * 8;
  endfunction

  function automatic int unsigned ita_num_lanes(ita_cfg_t cfg);
    return cfg.core_bytes / LANE_BYTES;
  endfunction

  // Index of the CPU port: one past the last MAC port.
  function automatic int unsigned ita_cpu_port(ita_cfg_t cfg);
    return cfg.num_ports;
  endfunction

  // Ingress inputs and egress outputs of the core: the MAC ports and the CPU port.
  function automatic int unsigned ita_num_all_ports(ita_cfg_t cfg);
    return cfg.num_ports + 1;
  endfunction

  function automatic int unsigned ita_num_queues(ita_cfg_t cfg);
    return (cfg.num_ports + 1) * cfg.queues_per_port;
  endfunction

  function automatic int unsigned ita_num_cells(ita_cfg_t cfg);
    return cfg.buffer_bytes / CELL_BYTES;
  endfunction

  // Core words per cell (1 at 64 bytes, 4 at 16 bytes).
  function automatic int unsigned ita_cell_words(ita_cfg_t cfg);
    return CELL_BYTES / cfg.core_bytes;
  endfunction

  // Packet descriptors: one per cell, so that a buffer full of minimum frames never runs out.
  function automatic int unsigned ita_num_descs(ita_cfg_t cfg);
    return ita_num_cells(cfg);
  endfunction

  // Per-copy descriptors of replicated copies (queue manager): one per eight cells.
  function automatic int unsigned ita_num_copy_descs(ita_cfg_t cfg);
    return ita_num_cells(cfg) / 8;
  endfunction

  function automatic bit ita_is_pow2(int unsigned value);
    return (value != 0) && ((value & (value - 1)) == 0);
  endfunction

  // Legality of a configuration record; the top level stops elaboration when this is 0.
  function automatic bit ita_cfg_legal(ita_cfg_t cfg);
    bit legal;
    legal = 1'b1;
    if (cfg.num_ports < 1 || cfg.num_ports > MAX_PORTS) legal = 1'b0;
    if (!(cfg.core_bytes inside {16, 32, 64})) legal = 1'b0;
    if (!ita_is_pow2(cfg.queues_per_port)) legal = 1'b0;
    if (cfg.queues_per_port > MAX_QUEUES_PER_PORT) legal = 1'b0;
    if (!ita_is_pow2(cfg.buffer_bytes)) legal = 1'b0;
    if (cfg.buffer_bytes < 16384 || cfg.buffer_bytes > 1048576) legal = 1'b0;
    if (!ita_is_pow2(cfg.mac_entries) || cfg.mac_entries < 64) legal = 1'b0;
    if (cfg.mac_entries > 16384) legal = 1'b0;
    if (cfg.mac_cam_entries < 1 || cfg.mac_cam_entries > 32) legal = 1'b0;
    if (cfg.next_hops < 1 || cfg.next_hops > (1 << NEXTHOP_W)) legal = 1'b0;
    if (cfg.mcast_groups < 1 || cfg.mcast_groups > (1 << MCAST_GROUP_W)) legal = 1'b0;
    if (cfg.capture_entries < 1) legal = 1'b0;
    if (!ita_is_pow2(cfg.vlans) || cfg.vlans < 2 || cfg.vlans > 4096) legal = 1'b0;
    if (!ita_is_pow2(cfg.acl_rules) || cfg.acl_rules < 4 || cfg.acl_rules > 512) legal = 1'b0;
    if (!ita_is_pow2(cfg.ecmp_groups) || cfg.ecmp_groups > cfg.next_hops) legal = 1'b0;
    if (!ita_is_pow2(cfg.ecmp_members) || cfg.ecmp_members < 2) legal = 1'b0;
    if (cfg.ecmp_members > 16) legal = 1'b0;
    if (!ita_is_pow2(cfg.lag_groups) || cfg.lag_groups > 8) legal = 1'b0;
    if (!ita_is_pow2(cfg.lag_members) || cfg.lag_members < 2) legal = 1'b0;
    if (cfg.lag_members > 8) legal = 1'b0;
    return legal;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ------------------------------------------------------------------------------------------
  // Header types, parser stages and presence
  // ------------------------------------------------------------------------------------------

  // Next-header type passed from one parser stage to the next.
  typedef enum logic [3:0] {
    HDR_NONE     = 4'd0,  // payload, or a protocol the parser does not decode
    HDR_ETH      = 4'd1,
    HDR_VLAN     = 4'd2,  // TPID 0x8100 or 0x88A8
    HDR_MPLS     = 4'd3,  // ethertype 0x8847 or 0x8848
    HDR_IPV4     = 4'd4,
    HDR_IPV6     = 4'd5,
    HDR_IPV6_EXT = 4'd6,  // hop-by-hop, routing, fragment or destination options
    HDR_TCP      = 4'd7,
    HDR_UDP      = 4'd8
  } ita_hdr_e;

  // Parser stages in chain order; also the bit order of the stage-register mask.
  typedef enum logic [3:0] {
    STAGE_ETH   = 4'd0,
    STAGE_VLAN0 = 4'd1,
    STAGE_VLAN1 = 4'd2,
    STAGE_MPLS0 = 4'd3,
    STAGE_MPLS1 = 4'd4,
    STAGE_L3    = 4'd5,  // IPv4 or IPv6
    STAGE_EXT0  = 4'd6,
    STAGE_EXT1  = 4'd7,
    STAGE_L4    = 4'd8   // TCP or UDP
  } ita_parse_stage_e;
  localparam int unsigned PARSE_STAGES = 9;

  // Presence vector bit positions; also the index of the header offset array.
  typedef enum int unsigned {
    PRES_ETH   = 0,
    PRES_VLAN0 = 1,
    PRES_VLAN1 = 2,
    PRES_MPLS0 = 3,
    PRES_MPLS1 = 4,
    PRES_IPV4  = 5,
    PRES_IPV6  = 6,
    PRES_EXT0  = 7,
    PRES_EXT1  = 8,
    PRES_TCP   = 9,
    PRES_UDP   = 10
  } ita_pres_e;
  localparam int unsigned PRES_W = 11;

  // Ethertypes, IP protocol numbers and header sizes the parser decodes.
  localparam logic [15:0] ETYPE_VLAN = 16'h8100;
  localparam logic [15:0] ETYPE_QINQ = 16'h88A8;
  localparam logic [15:0] ETYPE_MPLS_UC = 16'h8847;
  localparam logic [15:0] ETYPE_MPLS_MC = 16'h8848;
  localparam logic [15:0] ETYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETYPE_IPV6 = 16'h86DD;
  localparam logic [7:0] IPPROTO_HOPOPT = 8'd0;
  localparam logic [7:0] IPPROTO_TCP = 8'd6;
  localparam logic [7:0] IPPROTO_UDP = 8'd17;
  localparam logic [7:0] IPPROTO_ROUTING = 8'd43;
  localparam logic [7:0] IPPROTO_FRAGMENT = 8'd44;
  localparam logic [7:0] IPPROTO_DSTOPTS = 8'd60;
  localparam int unsigned ETH_HDR_BYTES = 14;
  localparam int unsigned VLAN_TAG_BYTES = 4;
  localparam int unsigned MPLS_LABEL_BYTES = 4;
  localparam int unsigned IPV4_MIN_BYTES = 20;
  localparam int unsigned IPV4_MAX_BYTES = 60;
  localparam int unsigned IPV6_HDR_BYTES = 40;
  localparam int unsigned IPV6_EXT_MIN_BYTES = 8;
  localparam int unsigned IPV6_EXT_MAX_BYTES = 2048;  // (Hdr Ext Len + 1) * 8, Hdr Ext Len 255
  localparam int unsigned TCP_MIN_BYTES = 20;
  localparam int unsigned UDP_HDR_BYTES = 8;

  // Malformed causes; a packet carries the first cause found in chain order.
  typedef enum logic [3:0] {
    MAL_NONE         = 4'd0,
    MAL_TRUNCATED    = 4'd1,  // a header's fixed part extends past the last frame byte
    MAL_IP_VERSION   = 4'd2,  // version field disagrees with the ethertype
    MAL_IPV4_IHL     = 4'd3,  // IPv4 IHL below 5
    MAL_IP_LENGTH    = 4'd4,  // IP length field inconsistent with the frame length
    MAL_L4_LENGTH    = 4'd5,  // TCP data offset or UDP length past the IP payload
    MAL_IPV6_EXT_LEN = 4'd6,  // an IPv6 extension header past the IPv6 payload
    MAL_L4_HEADER    = 4'd7   // TCP data offset below 5, or UDP length below 8
  } ita_malformed_e;

  // ------------------------------------------------------------------------------------------
  // Drop and trap reasons
  // ------------------------------------------------------------------------------------------

  // Every dropped frame carries exactly one of these; one drop counter per code.
  typedef enum logic [4:0] {
    DROP_NONE             = 5'd0,
    DROP_INGRESS_OVERFLOW = 5'd1,   // ingress FIFO could not take the frame
    DROP_RUNT             = 5'd2,   // fewer than FRAME_MIN_BYTES
    DROP_OVERSIZE         = 5'd3,   // more than FRAME_MAX_BYTES
    DROP_RX_ERROR         = 5'd4,   // tuser error on the last beat
    DROP_MALFORMED        = 5'd5,
    DROP_PORT_DISABLED    = 5'd6,   // ingress port disabled
    DROP_DMAC_MISS        = 5'd7,   // destination miss with the drop miss policy
    DROP_SAME_PORT        = 5'd8,   // destination is the ingress port
    DROP_TTL_EXPIRED      = 5'd9,
    DROP_NO_ROUTE         = 5'd10,
    DROP_BUFFER_FULL      = 5'd11,  // no free cell or descriptor at the frame's start
    DROP_ADMISSION        = 5'd12,  // queue or port over its admission threshold
    DROP_ABORT_EXHAUSTED  = 5'd13,  // buffer exhausted in the middle of the frame
    DROP_INJECT_INVALID   = 5'd14,  // CPU inject header names a port or queue that is absent
    DROP_EGRESS_DISABLED  = 5'd15,  // destination port disabled
    DROP_SMAC_INVALID     = 5'd16,  // multicast or zero source MAC address
    DROP_MCAST_EMPTY      = 5'd17,  // multicast group with no member left
    DROP_TRAP_OVERFLOW    = 5'd18,  // CPU trap queue over its threshold
    DROP_NEXTHOP          = 5'd19,  // routed to a next hop whose action is drop
    DROP_QUEUE_FLUSH      = 5'd20,  // released by a queue's stop-and-flush command
    DROP_VLAN_FILTER      = 5'd21,  // ingress port not a member of the frame's VLAN
    DROP_ACL_DENY         = 5'd22,  // matched an ACL rule whose action is deny
    DROP_IPV4_CHECKSUM    = 5'd23,  // routed IPv4 frame with a bad header checksum
    DROP_PARSE_DEPTH      = 5'd24,  // routed frame past the parse depth, policy drop
    DROP_COPY_ADMISSION   = 5'd25,  // copy descriptors of the queue or port over threshold
    DROP_GROUP_EMPTY      = 5'd26   // ECMP or link-aggregation group with no enabled member
  } ita_drop_reason_e;
  localparam int unsigned NUM_DROP_REASONS = 32;

  typedef enum logic [3:0] {
    TRAP_NONE         = 4'd0,
    TRAP_DMAC_MISS    = 4'd1,   // destination miss with the trap miss policy
    TRAP_DMAC_CPU     = 4'd2,   // destination entry names the CPU port
    TRAP_INJECT_PIPE  = 4'd3,   // reserved for a CPU-injected frame returned to the CPU
    TRAP_TTL_EXPIRED  = 4'd4,
    TRAP_NO_ROUTE     = 4'd5,
    TRAP_MIRROR       = 4'd6,   // mirror copy to the CPU
    TRAP_CAPTURE      = 4'd7,   // capture-match copy to the CPU
    TRAP_STATION_MOVE = 4'd8,   // source entry moved between ports, static entry
    TRAP_IP_OPTIONS   = 4'd9,   // routed IPv4 frame with options
    TRAP_ROUTER_IP    = 4'd10,  // routed frame addressed to the router's own IP address
    TRAP_NEXTHOP      = 4'd11,  // routed to a next hop whose action is trap, or to the CPU
    TRAP_PARSE_DEPTH  = 4'd12,  // routed frame past the parse depth, policy trap
    TRAP_ACL          = 4'd13   // matched an ACL rule whose action is trap
  } ita_trap_reason_e;

  // Destination-miss policy of the action resolver.
  typedef enum logic [1:0] {
    MISS_TRAP  = 2'd0,
    MISS_DROP  = 2'd1,
    MISS_FLOOD = 2'd2   // flood as FLOOD_CTRL says (3 drops like MISS_DROP)
  } ita_miss_policy_e;

  // Flood target of a broadcast or an unknown destination (FLOOD_CTRL.mode).
  typedef enum logic [1:0] {
    FLOOD_ALL  = 2'd0,  // every enabled MAC port but the ingress port (3 acts the same)
    FLOOD_PORT = 2'd1,  // the ingress port's flood group when enabled, else FLOOD_ALL
    FLOOD_VLAN = 2'd2   // the VLAN table's member set of the frame's VLAN
  } ita_flood_mode_e;

  typedef struct packed {
    logic                     enable;
    logic [MCAST_GROUP_W-1:0] group;
  } ita_flood_group_t;

  // Multicast, flooding and mirroring registers (0x0700 - 0x07FF) as held in the core clock.
  typedef struct packed {
    ita_flood_mode_e                flood_mode;
    logic                           bcast_flood;     // broadcast floods on a miss
    ita_flood_group_t [MAX_PORTS:0] flood_group;     // per ingress port, CPU port last
    logic [MAX_PORTS:0]             mirror_ingress;  // mirror forwards received on port p
    logic                           mirror_enable;
    logic [PORT_W-1:0]              mirror_port;     // mirror destination
    logic [QUEUE_W-1:0]             mirror_queue;    // its queue (replicator)
  } ita_mcast_cfg_t;

  // ------------------------------------------------------------------------------------------
  // CPU port metadata
  // ------------------------------------------------------------------------------------------

  // First 8 bytes of every frame on the CPU inject stream (byte 0 in bits 7:0).
  typedef struct packed {
    logic [50:0] reserved;  // 63:13, zero
    logic        trace;     // 12: record every stage's decision for this frame
    ita_port_t   src_port;  // 11:8: logical ingress port when not bypassed
    logic        bypass;    // 7: skip lookup, go straight to dst_port/queue
    ita_queue_t  queue_id;  // 6:4
    ita_port_t   dst_port;  // 3:0
  } ita_inject_hdr_t;

  // Inject metadata as carried with a frame through the core.
  typedef struct packed {
    logic       injected;          // frame came from the CPU port
    logic       bypass;
    logic       trace;
    ita_port_t  dst_port;
    ita_queue_t queue_id;
    logic       src_port_invalid;  // pipeline frame whose header named a port past the CPU port
  } ita_inject_meta_t;

  // First 8 bytes of every frame on the CPU trap stream (byte 0 in bits 7:0).
  typedef struct packed {
    logic [7:0]     reserved_hi;   // 63:56, zero
    ita_timestamp_t timestamp;     // 55:32: enqueue time in core cycles
    logic [4:0]     reserved_len;  // 31:27, zero
    ita_len_t       frame_len;     // 26:16: frame bytes after this header
    logic           reserved_b15;  // 15
    logic           trace;         // 14
    logic           mirror;        // 13: a mirror copy, the frame was also forwarded
    logic [4:0]     trap_reason;   // 12:8: ita_trap_reason_e, zero extended
    logic [3:0]     reserved_b4;   // 7:4
    ita_port_t      src_port;      // 3:0
  } ita_trap_hdr_t;

  // ------------------------------------------------------------------------------------------
  // Core packet bus: sideband of one core word (data is a separate port)
  // ------------------------------------------------------------------------------------------

  // A word carries at most one packet start and at most one packet end (frames are at least
  // FRAME_MIN_BYTES = 7.5 lanes). With sop and eop both set, eop_byte < 8 * sop_lane means the
  // word holds the tail of one packet and the head of the next; otherwise it holds one whole
  // packet. Lanes outside any packet carry no data (don't care).
  typedef struct packed {
    logic                  sop;         // a packet starts in this word
    logic [LANE_W-1:0]     sop_lane;    // its first lane (byte 8 * sop_lane)
    ita_port_t             sop_port;    // its ingress port (CPU port for injected frames)
    ita_len_t              sop_len;     // its length in bytes (inject header removed)
    ita_inject_meta_t      sop_inject;  // its inject metadata
    ita_pkt_tag_t          sop_tag;     // its bus packet tag (one more per packet, wraps)
    logic                  sop_err;     // it will end with a tuser error (known at the start)
    logic                  eop;         // a packet ends in this word
    logic [BYTE_IDX_W-1:0] eop_byte;    // index of its last byte in the word
    logic                  eop_err;     // it ended with a tuser error: the buffer manager aborts it
  } ita_bus_side_t;

  // ------------------------------------------------------------------------------------------
  // Parse result: one per packet, in packet order
  // ------------------------------------------------------------------------------------------

  typedef struct packed {
    logic [2:0] pcp;
    logic       dei;
    ita_vid_t   vid;
    logic       qinq;  // TPID was 0x88A8
  } ita_vlan_tag_t;

  typedef struct packed {
    logic [MPLS_LABEL_W-1:0] label;
    logic [2:0]              tc;
    logic                    bos;
    logic [7:0]              ttl;
  } ita_mpls_label_t;

  typedef struct packed {
    ita_pkt_tag_t             tag;              // bus packet tag of the packet (sop_tag)
    logic                     rx_error;         // the frame ended with a tuser error
    ita_port_t                src_port;
    ita_len_t                 frame_len;
    ita_inject_meta_t         inject;
    logic [PRES_W-1:0]        presence;         // bit ita_pres_e set when that header was parsed
    ita_offset_t [PRES_W-1:0] hdr_offset;       // offset of each present header (0 when absent)
    ita_offset_t              payload_offset;   // first byte after the last parsed header
    ita_mac_t                 dmac;
    ita_mac_t                 smac;
    logic [ETHERTYPE_W-1:0]   ethertype;        // type after the VLAN tags
    ita_vlan_tag_t [1:0]      vlan;             // [0] outer
    ita_mpls_label_t [1:0]    mpls;             // [0] top
    ita_ip_addr_t             src_ip;
    ita_ip_addr_t             dst_ip;
    logic [7:0]               ip_proto;         // IPv4 protocol or last IPv6 next header
    logic [7:0]               ip_ttl;           // IPv4 TTL or IPv6 hop limit
    logic [7:0]               ip_tos;           // IPv4 DSCP/ECN or IPv6 traffic class
    logic [15:0]              ipv4_checksum;
    logic [15:0]              ip_length;        // IPv4 total length or IPv6 payload length
    logic [L4_PORT_W-1:0]     l4_src_port;
    logic [L4_PORT_W-1:0]     l4_dst_port;
    logic [7:0]               tcp_flags;
    logic                     malformed;
    ita_malformed_e           malformed_cause;
    logic                     fragmented;       // IPv4 MF or offset, or an IPv6 fragment header
    logic                     depth_exceeded;   // a header past the parse depth was not parsed
    logic                     ipv4_cksum_bad;   // parsed IPv4 header with a bad checksum
  } ita_parse_result_t;

  // ------------------------------------------------------------------------------------------
  // Exact-match (MAC/VLAN) lookup
  // ------------------------------------------------------------------------------------------

  typedef struct packed {
    ita_vid_t vid;
    ita_mac_t mac;
  } ita_mac_key_t;

  // One MAC table entry as stored in a bucket way or a CAM entry. The age state lives in a
  // separate hit-bit memory so that source hits never take table write slots.
  typedef struct packed {
    logic                     mirror;     // mirror the frames forwarded by this entry
    logic [MCAST_GROUP_W-1:0] group;      // with mcast: the destination group
    logic                     mcast;      // the entry names group, not port (destination)
    logic                     valid;
    logic                     is_static;  // never aged, never moved by learning
    ita_mac_key_t             key;
    ita_port_t                port;       // destination port or the CPU port
  } ita_mac_entry_t;

  // One request per packet: a destination and a source lookup.
  typedef struct packed {
    ita_mac_key_t dst_key;
    ita_mac_key_t src_key;
    ita_port_t    src_port;
  } ita_em_req_t;

  typedef struct packed {
    logic                     dst_hit;
    ita_port_t                dst_port;
    logic                     dst_mcast;   // the destination entry names a group
    logic [MCAST_GROUP_W-1:0] dst_group;
    logic                     dst_mirror;  // the destination entry mirrors
    logic                     src_hit;
    ita_port_t                src_port;    // port stored in the source entry
    logic                     src_static;
    logic [MAC_INDEX_W-1:0]   src_index;   // entry index of the source hit
    logic [MAC_INDEX_W-1:0]   dst_index;   // entry index of the destination hit
  } ita_em_rsp_t;

  // Learned entries of one port, and the learn limit (exact-match chapter).
  localparam int unsigned LEARN_COUNT_W = 16;
  typedef logic [LEARN_COUNT_W-1:0] ita_learn_count_t;

  // Hardware learn request from the action resolver to the exact-match engine.
  typedef struct packed {
    ita_mac_key_t key;
    ita_port_t    port;
  } ita_learn_req_t;

  // Aging configuration from the register file (AGE_CTRL, AGE_TIME).
  localparam int unsigned AGE_TIME_W = 32;  // units of 2**AGE_TICK_W core cycles
  localparam int unsigned AGE_TICK_W = 10;
  typedef struct packed {
    logic                  enable;
    logic [AGE_TIME_W-1:0] time_units;
  } ita_age_cfg_t;

  // Learn and age event counters and the learned entries per port, read by the register file.
  localparam int unsigned LEARN_EVT_W = 32;
  typedef enum int unsigned {
    LEARN_EVT_NEW        = 0,  // entry created by learning
    LEARN_EVT_MOVE       = 1,  // station move learned
    LEARN_EVT_FILTERED   = 2,  // learn discarded by the duplicate filter
    LEARN_EVT_LOST_QUEUE = 3,  // learn lost at the full learn queue
    LEARN_EVT_LOST_LIMIT = 4,  // learn refused by the port's learn limit
    LEARN_EVT_LOST_FULL  = 5,  // learn that found no room in the table
    LEARN_EVT_AGE_DEL    = 6,  // entry deleted by the aging sweeper
    LEARN_EVT_AGE_SWEEP  = 7   // sweep completed
  } ita_learn_evt_e;
  localparam int unsigned LEARN_EVTS = 8;
  typedef struct packed {
    logic [LEARN_EVTS-1:0][LEARN_EVT_W-1:0] events;    // indexed by ita_learn_evt_e
    ita_learn_count_t [MAX_PORTS:0]         learned;   // valid non-static entries per port
    logic                                   age_busy;
  } ita_learn_stats_t;

  // ------------------------------------------------------------------------------------------
  // Forwarding decision: one per packet, in packet order
  // ------------------------------------------------------------------------------------------

  typedef enum logic [1:0] {
    ACT_FORWARD = 2'd0,  // to dst_port (or multicast group) and queue
    ACT_TRAP    = 2'd1,  // to the CPU port, with trap_reason
    ACT_DROP    = 2'd2   // with drop_reason
  } ita_action_e;

  typedef enum logic [1:0] {
    VLAN_OP_NONE    = 2'd0,
    VLAN_OP_PUSH    = 2'd1,
    VLAN_OP_POP     = 2'd2,
    VLAN_OP_REWRITE = 2'd3
  } ita_vlan_op_e;

  typedef enum logic [1:0] {
    MPLS_OP_NONE = 2'd0,
    MPLS_OP_PUSH = 2'd1,
    MPLS_OP_POP  = 2'd2,
    MPLS_OP_SWAP = 2'd3
  } ita_mpls_op_e;

  // DSCP rewrite of a forwarded packet by its ternary ACL rule's profile (packet editor
  // chapter, rule 7): the IP header's DSCP becomes dscp, the ECN bits are kept.
  localparam int unsigned DSCP_W = 6;
  typedef struct packed {
    logic              set;
    logic [DSCP_W-1:0] dscp;
  } ita_dscp_edit_t;

  // Edit instructions for the packet editor, carried with the packet to egress.
  typedef struct packed {
    logic                    l3_routed;     // MAC rewrite and TTL/hop-limit decrement
    logic [NEXTHOP_W-1:0]    nexthop;
    ita_vlan_op_e            vlan_op;
    ita_vid_t                vlan_vid;
    ita_mpls_op_e            mpls_op;
    logic [MPLS_LABEL_W-1:0] mpls_label;
    logic [PRES_W-1:0]       presence;
    ita_offset_t             off_l3;        // offset of the IPv4/IPv6 header
    ita_offset_t             off_after_l2;  // offset of the first byte after the Ethernet/VLAN tags
    logic                    bridged;       // a forward of the bridging rules: vlan_vid is the
                                            // frame's VLAN, tagged per egress port by the table
    // ternary ACL
    ita_dscp_edit_t          dscp;          // DSCP rewrite of a forward
  } ita_edit_t;

  typedef struct packed {
    ita_pkt_tag_t             tag;          // bus packet tag of the parse result
    ita_action_e              action;
    ita_port_t                src_port;
    ita_len_t                 frame_len;
    ita_port_t                dst_port;     // forward: egress port; trap: the CPU port
    ita_queue_t               queue_id;
    logic                     mcast;        // forward to every member of mcast_group
    logic [MCAST_GROUP_W-1:0] mcast_group;
    logic                     flood;        // forward to every enabled MAC port but src_port
    logic [MAX_PORTS:0]       flood_ports;  // flood: the flood domain (the VLAN's members)
    logic                     mirror;       // also send a copy to mirror_port
    ita_port_t                mirror_port;
    ita_drop_reason_e         drop_reason;  // DROP_NONE unless action is ACT_DROP
    ita_trap_reason_e         trap_reason;  // TRAP_NONE unless trapped or mirrored to the CPU
    logic                     trace;
    ita_edit_t                edit;
  } ita_decision_t;

  // ------------------------------------------------------------------------------------------
  // Buffer manager and queue manager
  // ------------------------------------------------------------------------------------------

  // A packet whose cells are all written (or that was aborted), in bus order.
  typedef struct packed {
    ita_pkt_tag_t          tag;           // bus packet tag (sop_tag); the join checks it
    ita_cell_ptr_t         head_cell;
    logic [CELL_CNT_W-1:0] cell_count;    // cells holding the frame (0 if none allocated)
    ita_len_t              frame_len;
    ita_port_t             src_port;
    logic                  aborted;       // cells (if any) must be released, not queued
    ita_drop_reason_e      abort_reason;  // RX_ERROR, BUFFER_FULL, ABORT_EXHAUSTED, ADMISSION
  } ita_pkt_stored_t;

  // Sets the number of transmissions that will read a stored packet (0 frees it at once).
  typedef struct packed {
    ita_cell_ptr_t         head_cell;
    logic [CELL_CNT_W-1:0] cell_count;
    logic [PORT_W:0]       copies;
  } ita_refset_t;

  // One transmission of a stored packet has read its last cell.
  typedef struct packed {
    ita_cell_ptr_t         head_cell;
    logic [CELL_CNT_W-1:0] cell_count;
  } ita_tx_done_t;

  // Header summary of a stored packet for the packet editor; the L3 header starts at byte
  // ETH_HDR_BYTES + 4 * (vlan_tags + mpls_labels).
  typedef enum logic [1:0] {
    L3_NONE = 2'd0,
    L3_IPV4 = 2'd1,
    L3_IPV6 = 2'd2
  } ita_l3_kind_e;

  typedef struct packed {
    logic [1:0]   vlan_tags;    // 0 to 2
    logic [1:0]   mpls_labels;  // 0 to 2
    ita_l3_kind_e l3;
  } ita_hdr_sum_t;

  // A queue entry: a unicast packet named by its head cell, or a replicated copy named by its
  // per-copy descriptor.
  typedef struct packed {
    logic          copy;   // 1: index is a copy descriptor; 0: index is the head cell
    ita_cell_ptr_t index;
  } ita_entry_t;

  // Per-packet information, indexed by the packet's head cell (queue manager's info RAM).
  typedef struct packed {
    // ternary ACL (above the 64 bits of the other fields)
    ita_dscp_edit_t        dscp;         // DSCP rewrite of the packet's copies
    logic                  bridged;      // edit_idx holds the frame's VID (802.1Q tagging)
    ita_len_t              frame_len;
    ita_port_t             src_port;
    ita_timestamp_t        timestamp;    // core cycle of the join
    logic                  trap;         // ACT_TRAP, else ACT_FORWARD
    ita_trap_reason_e      trap_reason;
    logic                  trace;
    logic [EDIT_IDX_W-1:0] edit_idx;     // 0: no edit
    ita_hdr_sum_t          hdr;
  } ita_pkt_info_t;

  // Per-copy descriptor of a replicated copy.
  typedef struct packed {
    logic                  mirror;    // a mirror copy
    logic [EDIT_IDX_W-1:0] edit_idx;
  } ita_copy_info_t;

  // A copy descriptor as the copy RAM holds it: the copy's information and its enqueue time.
  typedef struct packed {
    ita_timestamp_t timestamp;  // core cycle of the copy's enqueue
    ita_copy_info_t info;
  } ita_copy_desc_t;

  // Queue link word of an entry: the queue's next entry, with its head cell and cell count.
  typedef struct packed {
    ita_entry_t            next;
    ita_cell_ptr_t         next_cell;
    logic [CELL_CNT_W-1:0] next_cells;
  } ita_qlink_t;

  // A replicated packet (group, flood or mirror) handed from the join to the multicast
  // replicator.
  typedef struct packed {
    ita_pkt_tag_t             tag;
    ita_cell_ptr_t            head_cell;
    logic [CELL_CNT_W-1:0]    cell_count;
    ita_len_t                 frame_len;
    ita_port_t                src_port;
    logic                     mcast;        // copies to the nodes of mcast_group
    logic [MCAST_GROUP_W-1:0] mcast_group;
    logic                     flood;        // copies to every enabled MAC port but src_port
    logic [MAX_PORTS:0]       flood_ports;  // flood: only to these ports (the VLAN's members)
    ita_qid_t                 qid;          // unicast copy's queue; flood: queue in low bits
    logic [EDIT_IDX_W-1:0]    edit_idx;     // unicast copy's edit index
    logic                     mirror;       // one more copy to mirror_port
    ita_port_t                mirror_port;
    logic                     trace;
  } ita_rep_req_t;

  // One copy of a stored packet, from the multicast replicator to the queue manager. The first
  // copy of a packet carries the packet's number of copies (0: free the packet, no enqueue).
  typedef struct packed {
    ita_cell_ptr_t         head_cell;
    logic [CELL_CNT_W-1:0] cell_count;
    ita_len_t              frame_len;
    ita_port_t             src_port;
    ita_qid_t              qid;
    logic [EDIT_IDX_W-1:0] edit_idx;
    logic                  mirror;
    logic                  first;
    logic [PORT_W:0]       copies;      // with first: copies of the packet, up to MAX_COPIES
  } ita_copy_req_t;

  // A packet copy as dequeued by the egress side.
  typedef struct packed {
    ita_qid_t              qid;
    ita_cell_ptr_t         head_cell;
    logic [CELL_CNT_W-1:0] cell_count;
    ita_len_t              frame_len;
    ita_port_t             src_port;
    ita_timestamp_t        timestamp;    // enqueue time
    ita_action_e           action;       // ACT_FORWARD or ACT_TRAP
    ita_trap_reason_e      trap_reason;
    logic                  mirror;
    logic                  trace;
    logic                  copy;         // a replicated copy
    logic [EDIT_IDX_W-1:0] edit_idx;     // next-hop or edit index, 0: no edit
    ita_hdr_sum_t          hdr;
    logic                  bridged;      // the packet was bridged: vid is its VLAN
    ita_vid_t              vid;
    // ternary ACL
    ita_dscp_edit_t        dscp;         // the packet's DSCP rewrite
  } ita_deq_desc_t;

  // Admission registers as sent by the control unit (quasi-static, core clock).
  typedef struct packed {
    logic [CELL_PTR_W:0]                            global_limit;
    logic [CELL_PTR_W:0]                            trap_limit;
    logic [MAX_PORTS-1:0][CELL_PTR_W:0]             port_limit;       // MAC ports
    logic [MAX_QUEUES_PER_PORT-1:0][ALPHA_W-1:0]    alpha;            // per queue index in a port
    logic [MAX_QUEUES_PER_PORT-1:0][CELL_PTR_W:0]   min_cells;        // per queue index in a port
    // copy descriptors: per port (the CPU port last), per queue index in a port
    logic [MAX_PORTS:0][ADM_DESC_W-1:0]             desc_port_limit;
    logic [MAX_QUEUES_PER_PORT-1:0][ALPHA_W-1:0]    desc_alpha;
    logic [MAX_QUEUES_PER_PORT-1:0][ADM_DESC_W-1:0] desc_min;
  } ita_adm_cfg_t;

  // Cell read request (one core word of one cell) from the egress side.
  typedef struct packed {
    ita_cell_ptr_t cell_ptr;
    logic [1:0]    word;      // core word within the cell (0 at a 64-byte core)
    ita_port_t     tag;       // returned with the data
  } ita_cell_rd_req_t;

  typedef struct packed {
    ita_cell_ptr_t next_cell;  // valid with the last word of a cell: the packet's next cell
    ita_port_t     tag;
  } ita_cell_rd_rsp_t;

  // ------------------------------------------------------------------------------------------
  // Trace taps: registered reports of the units to the packet tracer (observability chapter,
  // "Packet tracer"); each is valid for one cycle and carries what identifies the frame.
  // ------------------------------------------------------------------------------------------

  localparam int unsigned ADM_OCC_W = CELL_PTR_W + 4;  // admission cell counts

  // Exact-match response at the resolver's bridged merge, for a frame with the trace flag.
  typedef struct packed {
    logic         valid;
    ita_pkt_tag_t tag;
    ita_em_rsp_t  rsp;
  } ita_trace_em_t;

  // Route response and next-hop entry at the routed path's stage F, for a frame with the trace
  // flag whose route was looked up.
  typedef struct packed {
    logic                 valid;
    ita_pkt_tag_t         tag;
    logic                 hit;
    logic [NEXTHOP_W-1:0] nexthop;    // zero on a miss
    logic [1:0]           nh_action;  // next-hop entry's action, zero on a miss
    ita_port_t            nh_port;    // next-hop entry's port, zero on a miss
  } ita_trace_lpm_t;

  // Load-balancing choices of a traced frame's decision (load-balancing chapter, "Trace"),
  // registered with the decision's push; widths of the largest legal configuration.
  localparam int unsigned TRACE_HASH_W = 32;
  localparam int unsigned TRACE_ECMP_MEMBER_W = 4;
  localparam int unsigned TRACE_LAG_GROUP_W = 3;
  localparam int unsigned TRACE_LAG_MEMBER_W = 3;
  typedef struct packed {
    logic                           valid;
    ita_pkt_tag_t                   tag;
    logic [TRACE_HASH_W-1:0]        hash;         // the frame's flow hash
    logic                           ecmp;         // rule 5e2 reached
    logic                           ecmp_chosen;  // a member of the group was chosen
    logic [TRACE_ECMP_MEMBER_W-1:0] ecmp_member;  // zero unless ecmp_chosen
    logic [NEXTHOP_W-1:0]           ecmp_group;   // the ECMP next hop's index, zero unless ecmp
    logic                           lag;          // the destination port names a LAG group
    logic                           lag_chosen;   // the group had an enabled member
    logic [TRACE_LAG_GROUP_W-1:0]   lag_group;    // zero unless lag
    logic [TRACE_LAG_MEMBER_W-1:0]  lag_member;   // zero unless lag_chosen
  } ita_trace_lb_t;

  // Admission outcome of the queue manager's J stage (a pair or a copy).
  typedef struct packed {
    logic                 valid;
    logic                 copy;       // a copy from the replicator (tag zero)
    ita_pkt_tag_t         tag;
    ita_cell_ptr_t        head_cell;
    ita_qid_t             qid;
    logic [ADM_OCC_W-1:0] occupancy;  // Q[q] as the rule compares it
    logic [ADM_OCC_W-1:0] threshold;  // alpha * F
    logic                 dyn_off;    // the dynamic threshold is off
    logic                 kept;
    ita_drop_reason_e     reason;     // DROP_NONE when kept
  } ita_trace_adm_t;

  // Edits of a frame copy at the packet editor's step 0 (effective operations).
  typedef struct packed {
    logic          valid;
    ita_port_t     port;
    ita_cell_ptr_t head_cell;
    logic          mac;           // MAC rewrite
    logic          ttl;           // TTL or hop-limit decrement
    logic          cksum;         // IPv4 checksum update
    logic          vlan_push;
    logic          vlan_pop;      // a pop, or the untag of an outer tag not pushed
    logic          vlan_rewrite;  // not cancelled by the untag
    logic          untag;
    ita_mpls_op_e  mpls_op;
    logic [1:0]    mpls_push;     // labels pushed
    ita_len_t      len;           // edited length
  } ita_trace_edit_t;

  // ------------------------------------------------------------------------------------------
  // Statistics events
  // ------------------------------------------------------------------------------------------

  // One event per source per cycle at most; a source drives valid for one cycle per event.
  // Which counters an event updates depends on the source port of the counter engine.
  typedef struct packed {
    logic                    valid;
    ita_port_t               port;     // ingress port (rx, ingress drop, drop) or egress port (tx)
    ita_qid_t                qid;      // enqueue, dequeue, or drop after a queue was chosen
    logic                    has_qid;  // qid is meaningful
    ita_drop_reason_e        reason;   // drop events
    logic [STAT_BYTES_W-1:0] bytes;
  } ita_stat_evt_t;

  // ------------------------------------------------------------------------------------------
  // Table access from the control unit (core clock)
  // ------------------------------------------------------------------------------------------

  typedef enum logic [4:0] {
    TBL_PORT_CFG    = 5'd0,   // per-port configuration record
    TBL_MAC         = 5'd1,   // exact-match MAC/VLAN table
    TBL_MAC_HIT     = 5'd2,   // exact-match age/hit bits
    TBL_BUFFER_CELL = 5'd3,   // packet buffer, 16 bytes per index
    TBL_CELL_LINK   = 5'd4,   // cell link memory
    TBL_FREE_LIST   = 5'd5,   // free-list state of both banks
    TBL_QUEUE       = 5'd6,   // queue head, tail and length
    TBL_DESC        = 5'd7,   // packet descriptors
    TBL_COUNTER     = 5'd8,   // statistics counters (live)
    TBL_SNAPSHOT    = 5'd9,   // statistics counters (snapshot)
    TBL_ROUTE_V4    = 5'd10,  // prefix-match, IPv4
    TBL_ROUTE_V6    = 5'd11,  // prefix-match, IPv6
    TBL_NEXTHOP     = 5'd12,
    TBL_MCAST       = 5'd13,  // multicast groups
    TBL_CAPTURE     = 5'd14,
    TBL_TRACE       = 5'd15,
    TBL_SCHED       = 5'd16,  // scheduler weights, priorities and shapers
    TBL_MCAST_LIST  = 5'd17,  // multicast replication-list nodes
    TBL_WATERMARK   = 5'd18,  // queue, port and buffer watermarks (read and clear)
    TBL_HIST        = 5'd19,  // latency histogram bins per queue
    TBL_VLAN        = 5'd20,  // 802.1Q VLAN table: members, untagged set, learning
    TBL_ACL_RULE    = 5'd21,  // ternary ACL rules: value, mask, action
    TBL_ACL_COUNTER = 5'd22,  // ternary ACL hit counters
    TBL_ECMP_GROUP  = 5'd23,  // ECMP groups: members
    TBL_ECMP_BUCKET = 5'd24,  // ECMP resilient-hash bucket tables
    TBL_LAG_GROUP   = 5'd25,  // link-aggregation groups: member ports
    TBL_LAG_BUCKET  = 5'd26   // link-aggregation resilient-hash bucket tables
  } ita_table_e;

  typedef enum logic [2:0] {
    TBL_OP_READ   = 3'd0,  // read by index
    TBL_OP_WRITE  = 3'd1,  // write by index
    TBL_OP_INSERT = 3'd2,  // insert by key (hashed tables)
    TBL_OP_DELETE = 3'd3,  // delete by key
    TBL_OP_SEARCH = 3'd4,  // read by key
    TBL_OP_ABORT  = 3'd5   // control unit only: drop the timed-out access, answer once
  } ita_tbl_op_e;

  typedef enum logic [2:0] {
    TBL_OK          = 3'd0,
    TBL_ERR_RANGE   = 3'd1,  // index outside the table
    TBL_ERR_FULL    = 3'd2,  // insert found no free place; nothing was overwritten
    TBL_ERR_MISS    = 3'd3,  // delete or search found no entry
    TBL_ERR_OP      = 3'd4,  // operation not supported by the table
    TBL_ERR_TIMEOUT = 3'd5,  // set by the control unit only
    TBL_ERR_BUSY    = 3'd6   // a snapshot read while a snapshot is being taken
  } ita_tbl_status_e;

  // One access at a time is outstanding at each owner; the addressed unit answers with exactly
  // one response (to TBL_OP_ABORT: one, or the aborted access's own, which has the same tag).
  typedef struct packed {
    logic                   valid;     // one-cycle request pulse
    logic [TBL_TAG_W-1:0]   tag;       // one more per access, echoed in the response
    ita_table_e             table_id;
    ita_tbl_op_e            op;
    logic [TBL_INDEX_W-1:0] index;
    logic [TBL_DATA_W-1:0]  wdata;     // entry or key, table-specific layout
  } ita_tbl_req_t;

  typedef struct packed {
    logic                   valid;   // one-cycle response pulse
    logic [TBL_TAG_W-1:0]   tag;     // the request's tag
    ita_tbl_status_e        status;
    logic [TBL_INDEX_W-1:0] index;   // index found by insert or search
    logic [TBL_DATA_W-1:0]  rdata;
  } ita_tbl_rsp_t;

  // Status of a table port's answer from its error path: a malformed request (err) is out of
  // range for READ and WRITE, else an unsupported operation; an abort taken there is TBL_OK.
  // A read-only table (read_only) takes no WRITE: a refused WRITE there is TBL_ERR_OP.
  function automatic ita_tbl_status_e tbl_err_status(logic err, ita_tbl_op_e op,
                                                     logic read_only = 1'b0);
    if (!err || (op == TBL_OP_ABORT)) return TBL_OK;
    if (op == TBL_OP_READ) return TBL_ERR_RANGE;
    return (op == TBL_OP_WRITE && !read_only) ? TBL_ERR_RANGE : TBL_ERR_OP;
  endfunction

  // Routing configuration of the action resolver (registers 0x0500 - 0x05FF).
  typedef struct packed {
    logic                 v4_enable;          // route IPv4 frames sent to a router MAC
    logic                 v6_enable;          // route IPv6 frames sent to a router MAC
    logic                 trap_ipv4_options;  // trap routed IPv4 frames with options
    logic                 trap_router_ipv4;   // trap routed frames to router_ipv4
    logic                 trap_router_ipv6;   // trap routed frames to router_ipv6
    logic                 miss_trap;          // a route miss traps (else drops)
    logic                 parse_depth_drop;   // drop a routed frame past the parse depth
                                              // (PARSE_CTRL; else trap it)
    logic [31:0]          router_ipv4;
    logic [IP_ADDR_W-1:0] router_ipv6;
  } ita_l3_cfg_t;

  // Per-port configuration as held in the core clock domain.
  typedef struct packed {
    ita_learn_count_t learn_limit;   // learning adds no entry of the port at this count
    logic             move_trap;     // trap a frame whose source entry is on another port
    logic             enable;        // ingress and egress enabled
    ita_vid_t         default_vid;   // VLAN of untagged frames
    logic             learn_enable;  // hardware learning on this port's source addresses
  } ita_port_cfg_t;

  // Egress scheduler registers (0x0600-0x06FF) as held in the core clock domain.
  localparam int unsigned SCHED_TIMEBASE_W = 10;
  localparam int unsigned SCHED_OVERHEAD_W = 8;
  localparam int unsigned SCHED_QSHIFT_W = 3;

  typedef struct packed {
    logic [SCHED_TIMEBASE_W-1:0] timebase;         // shaper refill period in core cycles
    logic [SCHED_OVERHEAD_W-1:0] shaper_overhead;  // bytes added to frame_len for the shapers
    logic [SCHED_OVERHEAD_W-1:0] dwrr_overhead;    // bytes added to frame_len for DWRR
    logic [SCHED_QSHIFT_W-1:0]   quantum_shift;    // DWRR quantum = weight << quantum_shift
  } ita_sched_cfg_t;

  // VLAN table entry (TBL_VLAN data bits 18:0): bit p of a port set is port p, the CPU port
  // bit NP; bits past the CPU port are zero.
  typedef struct packed {
    logic               learn;     // 18 hardware learning of frames of this VLAN
    logic [MAX_PORTS:0] untagged;  // 17:9 ports that send this VLAN untagged
    logic [MAX_PORTS:0] member;    // 8:0 member ports: ingress filter, flood domain
  } ita_vlan_entry_t;

  // 802.1Q bridging registers (0x0E00-0x0EFF) as held in the core clock domain.
  typedef struct packed {
    logic enable;  // ingress filtering, per-VLAN learning and flooding, egress tagging
  } ita_vlan_cfg_t;

  // Packet editor registers (0x0A00-0x0AFF: EDIT_PORT[p], EDIT_CTRL) as held in the core clock
  // domain.
  typedef struct packed {
    logic [MAX_PORTS:0] untag_default;     // port p sends its default VLAN untagged
    logic               mpls_ttl_uniform;  // MPLS pop: uniform TTL model (0: pipe)
  } ita_edit_cfg_t;

  // ------------------------------------------------------------------------------------------
  // Field positions (the reference parser design's reduced-multiplexer getbyte)
  // ------------------------------------------------------------------------------------------

  typedef logic [PARSE_DEPTH_BYTES-1:0] ita_offset_set_t;  // bit k: packet offset k possible
  typedef logic [MAX_CORE_BYTES-1:0] ita_pos_mask_t;  // bit p: word byte p possible

  // Adds every size in {min_size, min_size + step, ..., max_size} to every offset in the set.
  function automatic ita_offset_set_t ita_offsets_add(
      ita_offset_set_t offsets, int unsigned min_size, int unsigned max_size, int unsigned step);
    ita_offset_set_t result;
    result = '0;
    for (int unsigned off = 0; off < PARSE_DEPTH_BYTES; off++) begin
      if (offsets[off]) begin
        for (int unsigned size = min_size; size <= max_size; size += step) begin
          if (off + size < PARSE_DEPTH_BYTES) result[off+size] = 1'b1;
        end
      end
    end
    return result;
  endfunction

  // Packet offsets at which the header handled by a parser stage can start, derived from
  // the header sizes that can come before it.
  function automatic ita_offset_set_t ita_stage_offsets(ita_parse_stage_e stage);
    ita_offset_set_t eth_set;
    ita_offset_set_t vlan0_set;
    ita_offset_set_t vlan1_set;
    ita_offset_set_t mpls0_set;
    ita_offset_set_t mpls1_set;
    ita_offset_set_t l3_set;
    ita_offset_set_t ext0_set;
    ita_offset_set_t ext1_set;
    ita_offset_set_t l4_set;
    eth_set = ita_offset_set_t'(1);
    vlan0_set = ita_offsets_add(eth_set, ETH_HDR_BYTES, ETH_HDR_BYTES, 1);
    vlan1_set = ita_offsets_add(vlan0_set, VLAN_TAG_BYTES, VLAN_TAG_BYTES, 1);
    mpls0_set = vlan0_set |
        ita_offsets_add(vlan0_set, VLAN_TAG_BYTES, 2 * VLAN_TAG_BYTES, VLAN_TAG_BYTES);
    mpls1_set = ita_offsets_add(mpls0_set, MPLS_LABEL_BYTES, MPLS_LABEL_BYTES, 1);
    l3_set = mpls0_set |
        ita_offsets_add(mpls0_set, MPLS_LABEL_BYTES, 2 * MPLS_LABEL_BYTES, MPLS_LABEL_BYTES);
    ext0_set = ita_offsets_add(l3_set, IPV6_HDR_BYTES, IPV6_HDR_BYTES, 1);
    ext1_set =
        ita_offsets_add(ext0_set, IPV6_EXT_MIN_BYTES, IPV6_EXT_MAX_BYTES, IPV6_EXT_MIN_BYTES);
    l4_set = ita_offsets_add(l3_set, IPV4_MIN_BYTES, IPV4_MAX_BYTES, 4) | ext0_set | ext1_set |
        ita_offsets_add(ext1_set, IPV6_EXT_MIN_BYTES, IPV6_EXT_MAX_BYTES, IPV6_EXT_MIN_BYTES);
    unique case (stage)
      STAGE_ETH:   return eth_set;
      STAGE_VLAN0: return vlan0_set;
      STAGE_VLAN1: return vlan1_set;
      STAGE_MPLS0: return mpls0_set;
      STAGE_MPLS1: return mpls1_set;
      STAGE_L3:    return l3_set;
      STAGE_EXT0:  return ext0_set;
      STAGE_EXT1:  return ext1_set;
      default:     return l4_set;
    endcase
  endfunction

  // Byte positions in a core word of core_bytes bytes at which the byte at field_offset of a
  // header can appear, given the header's possible packet offsets and that a packet starts on
  // any 8-byte lane. The extractor multiplexes only these positions.
  function automatic ita_pos_mask_t ita_field_positions(
      int unsigned core_bytes, ita_offset_set_t hdr_offsets, int unsigned field_offset);
    ita_pos_mask_t mask;
    mask = '0;
    for (int unsigned off = 0; off < PARSE_DEPTH_BYTES; off++) begin
      if (hdr_offsets[off]) begin
        for (int unsigned lane = 0; lane < core_bytes / LANE_BYTES; lane++) begin
          mask[(lane*LANE_BYTES+off+field_offset)%core_bytes] = 1'b1;
        end
      end
    end
    return mask;
  endfunction

  // Number of set bits of a position mask: the width of the extractor's multiplexer.
  function automatic int unsigned ita_pos_count(ita_pos_mask_t mask);
    int unsigned count;
    count = 0;
    for (int unsigned pos = 0; pos < MAX_CORE_BYTES; pos++) begin
      if (mask[pos]) count++;
    end
    return count;
  endfunction

endpackage
