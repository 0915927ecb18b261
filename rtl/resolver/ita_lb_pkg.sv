// ita_lb_pkg: definitions of the flow hash, ECMP and link aggregation (load-balancing chapter):
// the hash register record, the key layout, the constant functions that give each CRC bit's
// subset of key and starting-value bits, the group sizes and the bucket and member records.
// No logic, no latency, no handshake.
package ita_lb_pkg;

  // ------------------------------------------------------------------------------------------
  // Flow hash
  // ------------------------------------------------------------------------------------------

  localparam int unsigned HASH_W = 32;
  localparam int unsigned HASH_KEY_BYTES = 40;
  localparam int unsigned HASH_KEY_BITS = 8 * HASH_KEY_BYTES;
  // CRC-32 of the IEEE 802.3 frame check sequence in its reflected form (0x04C11DB7 with each
  // byte fed least significant bit first).
  localparam logic [HASH_W-1:0] HASH_POLY_REFLECTED = 32'hEDB8_8320;

  typedef logic [HASH_W-1:0] ita_hash_t;

  // Field-select bits of HASH_FIELDS.
  typedef enum int unsigned {
    HF_SRC_ADDR  = 0,  // source IP address, or source MAC of a frame that is not IP
    HF_DST_ADDR  = 1,  // destination IP address, or destination MAC
    HF_PROTO     = 2,  // IP protocol
    HF_L4_SRC    = 3,  // L4 source port (IP frames)
    HF_L4_DST    = 4,  // L4 destination port
    HF_PORT      = 5,  // ingress port (IP frames)
    HF_VID       = 6,  // the frame's VLAN
    HF_ETHERTYPE = 7   // EtherType (frames that are not IP)
  } ita_hash_field_e;
  localparam int unsigned HASH_FIELDS_W = 8;

  // Largest link-aggregation sizes of a legal configuration (ita_cfg_legal).
  localparam int unsigned LAG_GROUPS_MAX = 8;
  localparam int unsigned LAG_MEMBERS_MAX = 8;

  // Load-balancing registers (0x1000 - 0x10FF) as held in the core clock domain.
  typedef struct packed {
    ita_hash_t seed;  // HASH_SEED: starting value of the CRC
    logic [HASH_FIELDS_W-1:0] fields;  // HASH_FIELDS: field select, reset all ones
    logic symmetric;  // HASH_CTRL[0]: both directions hash alike
    // LAG_MEMBER_DISABLE[k]: member m of LAG group k is never chosen (zero past the sizes)
    logic [LAG_GROUPS_MAX-1:0][LAG_MEMBERS_MAX-1:0] lag_disable;
  } ita_hash_cfg_t;

  // Key byte positions (byte 0 is fed first).
  localparam int unsigned HK_SRC = 0;  // 16 bytes
  localparam int unsigned HK_DST = 16;  // 16 bytes
  localparam int unsigned HK_PROTO = 32;  // 1 byte
  localparam int unsigned HK_L4_SRC = 33;  // 2 bytes (EtherType of a frame that is not IP)
  localparam int unsigned HK_L4_DST = 35;  // 2 bytes
  localparam int unsigned HK_PORT = 37;  // 1 byte
  localparam int unsigned HK_VID = 38;  // 2 bytes

  // Key byte i in bits [8i+7:8i]; bit 8i+b is the b-th bit fed of byte i.
  typedef logic [HASH_KEY_BYTES-1:0][7:0] ita_hash_key_t;

  // One step of the reflected CRC register with a zero input bit.
  function automatic ita_hash_t lb_crc_step(ita_hash_t crc);
    return (crc >> 1) ^ (crc[0] ? HASH_POLY_REFLECTED : '0);
  endfunction

  // Key bits that hash bit k XORs, one mask per hash bit (the register started at zero). A one
  // fed last leaves the polynomial in the register; every later zero bit is one step, so key bit
  // j contributes the polynomial stepped HASH_KEY_BITS - 1 - j times.
  typedef logic [HASH_W-1:0][HASH_KEY_BITS-1:0] lb_data_masks_t;
  function automatic lb_data_masks_t lb_crc_data_mask();
    lb_data_masks_t t;
    ita_hash_t      v;
    v = HASH_POLY_REFLECTED;
    for (int j = HASH_KEY_BITS - 1; j >= 0; j--) begin
      for (int unsigned k = 0; k < HASH_W; k++) t[k][j] = v[k];
      v = lb_crc_step(v);
    end
    return t;
  endfunction

  // Starting-value bits that hash bit k XORs: bit i of the starting value, stepped through the
  // whole key.
  typedef logic [HASH_W-1:0][HASH_W-1:0] lb_init_masks_t;
  function automatic lb_init_masks_t lb_crc_init_mask();
    lb_init_masks_t t;
    ita_hash_t      v;
    for (int unsigned i = 0; i < HASH_W; i++) begin
      v = ita_hash_t'(1) << i;
      repeat (HASH_KEY_BITS) v = lb_crc_step(v);
      for (int unsigned k = 0; k < HASH_W; k++) t[k][i] = v[k];
    end
    return t;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Groups
  // ------------------------------------------------------------------------------------------

  localparam int unsigned BUCKETS_PER_MEMBER = 4;

  // ECMP member (TBL_ECMP_GROUP data bits 16:0).
  typedef struct packed {
    logic                          enable;   // 16 the member may be chosen
    ita_pkg::ita_port_t            port;     // 15:12 egress port of the member's next hop
    logic [ita_pkg::NEXTHOP_W-1:0] nexthop;  // 11:0 the member's next hop
  } ita_ecmp_member_t;

  // A next-hop entry with action NH_GROUP names an ECMP group (its own index) when this bit of
  // the entry is set (inside the destination-MAC field, unused by a group next hop).
  localparam int unsigned NH_ECMP_BIT = 74;

  // LAG member (TBL_LAG_GROUP data bits 4:0).
  typedef struct packed {
    logic               enable;  // 4 the entry is a member: its port is a member port
    ita_pkg::ita_port_t port;    // 3:0 the member's MAC port
  } ita_lag_member_t;

  // Bucket bits of the flow hash for a LAG group: above the ECMP bucket bits.
  localparam int unsigned LAG_HASH_LSB = 16;

  // Destination ports resolved through the LAG groups for one frame, indexed by the port value
  // of a MAC entry, a next hop or an ECMP member (every value of the port field).
  localparam int unsigned PORT_VALUES = 1 << ita_pkg::PORT_W;
  typedef struct packed {
    ita_pkg::ita_port_t [PORT_VALUES-1:0] port;      // egress port: the chosen member, or itself
    logic [PORT_VALUES-1:0]               enabled;   // egress enable of that port
    logic [PORT_VALUES-1:0]               empty;     // names a group with no enabled member
    logic [PORT_VALUES-1:0]               same_src;  // the ingress port itself or of its group
    logic [PORT_VALUES-1:0]               flood_ok;  // a flood without a group may copy here
  } ita_lag_map_t;

  // For the packet trace ("Trace"): the LAG group of a MAC port and its chosen member's index
  // for one frame, one entry per MAC port (all zero for a port that is no member port).
  localparam int unsigned LAG_GROUP_W = $clog2(LAG_GROUPS_MAX);
  localparam int unsigned LAG_MEMBER_W = $clog2(LAG_MEMBERS_MAX);
  typedef struct packed {
    logic                    named;   // a member port: it names its group
    logic [LAG_GROUP_W-1:0]  group;
    logic [LAG_MEMBER_W-1:0] member;  // the group's chosen member (zero when it has none)
  } ita_lag_trace_entry_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned lb_ecmp_buckets(ita_pkg::ita_cfg_t cfg);
    return BUCKETS_PER_MEMBER * cfg.ecmp_members;
  endfunction

  function automatic int unsigned lb_lag_buckets(ita_pkg::ita_cfg_t cfg);
    return BUCKETS_PER_MEMBER * cfg.lag_members;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
