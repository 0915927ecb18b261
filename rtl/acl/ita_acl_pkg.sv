// ita_acl_pkg: definitions of the ternary ACL stage.
// The two lookup keys (IPv4 key of ACL_KEY4_W bits, IPv6 key of ACL_KEY6_W bits, the same
// fields in the same order with 32-bit or 128-bit addresses), the flag byte, the action
// profiles, the ACL registers as held in the core clock, the per-packet result handed to the
// action resolver, the table-entry word layout of TBL_ACL_RULE and the sizes derived from a
// configuration (rules, match structure, chunk width).
// No logic, no latency, no handshake: types, constants and constant functions only.
package ita_acl_pkg;
  import ita_pkg::*;

  localparam int unsigned ACL_KEY4_W = 184;  // IPv4 key, zero-padded to a multiple of 8
  localparam int unsigned ACL_KEY6_W = 368;  // IPv6 key, twice the IPv4 key
  localparam int unsigned ACL_RANGES = 8;  // L4 port range checkers, key bits
  localparam int unsigned ACL_PROFILES = 16;  // action profiles
  localparam int unsigned ACL_PROFILE_W = 4;
  localparam int unsigned ACL_RULE_W = 9;  // rule index, sized for 512 rules
  localparam int unsigned ACL_WORD_W = 3;  // TBL_ACL_RULE: index = rule * 8 + word
  localparam int unsigned ACL_WORDS = 7;  // words 0 (control), 1-3 (value), 4-6 (mask)
  localparam int unsigned ACL_CNT_ROW_W = 128;  // hit counter row: bytes 127:64, frames 63:0
  localparam int unsigned ACL_DIRECT_MAX_RULES = 64;  // largest table of the direct compare
  localparam int unsigned ACL_PROF_DELAY = 3;  // direct compare: rule write to profile write

  // Flag byte of the key.
  typedef struct packed {
    logic mpls;        // 7: an MPLS label was parsed
    logic malformed;   // 6
    logic fragmented;  // 5
    logic udp;         // 4
    logic tcp;         // 3
    logic ipv6;        // 2
    logic ipv4;        // 1
    logic vlan;        // 0: an outer VLAN tag was parsed
  } ita_acl_flags_t;

  // IPv6 key, bit 0 first: port, VID, EtherType, source and destination addresses, protocol,
  // traffic class, flags, L4 ports, TCP flags, range-checker bits.
  typedef struct packed {
    logic [7:0]            pad;        // 367:360, zero
    logic [ACL_RANGES-1:0] range;      // 359:352
    logic [7:0]            tcp_flags;  // 351:344
    logic [15:0]           l4_dst;     // 343:328
    logic [15:0]           l4_src;     // 327:312
    ita_acl_flags_t        flags;      // 311:304
    logic [7:0]            tos;        // 303:296, DSCP in 7:2, ECN in 1:0
    logic [7:0]            proto;      // 295:288
    logic [127:0]          dst_ip;     // 287:160
    logic [127:0]          src_ip;     // 159:32
    logic [15:0]           ethertype;  // 31:16
    ita_vid_t              vid;        // 15:4, outer tag, zero when untagged
    ita_port_t             port;       // 3:0, ingress port
  } ita_acl_key6_t;

  // IPv4 key: the same fields with 32-bit addresses (dst_ip[31:0], src_ip[31:0]).
  typedef struct packed {
    logic [15:0]           pad;        // 183:168, zero
    logic [ACL_RANGES-1:0] range;      // 167:160
    logic [7:0]            tcp_flags;  // 159:152
    logic [15:0]           l4_dst;     // 151:136
    logic [15:0]           l4_src;     // 135:120
    ita_acl_flags_t        flags;      // 119:112
    logic [7:0]            tos;        // 111:104
    logic [7:0]            proto;      // 103:96
    logic [31:0]           dst_ip;     // 95:64
    logic [31:0]           src_ip;     // 63:32
    logic [15:0]           ethertype;  // 31:16
    ita_vid_t              vid;        // 15:4
    ita_port_t             port;       // 3:0
  } ita_acl_key4_t;

  // Action kinds of a profile.
  typedef enum logic [1:0] {
    ACL_PERMIT  = 2'd0,
    ACL_DENY    = 2'd1,  // drop, DROP_ACL_DENY
    ACL_TRAP    = 2'd2,  // to the CPU port, TRAP_ACL
    ACL_PERMIT3 = 2'd3   // undefined, acts as ACL_PERMIT
  } ita_acl_kind_e;

  // One action profile (register ACL_PROFILE[n], bits 13:0).
  typedef struct packed {
    logic [5:0]    dscp;          // 13:8
    logic          dscp_set;      // 7: rewrite the DSCP of a forwarded IP frame
    ita_queue_t    egress_queue;  // 6:4
    logic          queue_set;     // 3: a forward takes this egress queue
    logic          mirror;        // 2: a forward also goes to the mirror port
    ita_acl_kind_e kind;          // 1:0
  } ita_acl_action_t;
  localparam int unsigned ACL_ACTION_W = $bits(ita_acl_action_t);

  // ACL registers (0x1100 - 0x11FF) as held in the core clock.
  typedef struct packed {
    logic                               enable;     // look up every packet
    logic                               ipv6_key;   // 1: IPv6 key, half the rules
    logic [ACL_RANGES-1:0]              range_dst;  // checker n compares the destination port
    logic [ACL_RANGES-1:0][15:0]        range_lo;
    logic [ACL_RANGES-1:0][15:0]        range_hi;
    ita_acl_action_t [ACL_PROFILES-1:0] profile;
  } ita_acl_cfg_t;

  // ACL state shown in ACL_STATUS.
  typedef struct packed {
    logic busy;   // a rule update is running
    logic ready;  // the clear sweep after reset has finished
  } ita_acl_status_t;

  // Result of one packet's lookup, one per parse result in packet order.
  typedef struct packed {
    ita_pkt_tag_t          tag;
    logic                  hit;          // a valid rule matched (lookup enabled)
    logic [ACL_RULE_W-1:0] rule;         // lowest matching rule, zero on a miss
    ita_acl_action_t       action;       // its profile, zero on a miss
    logic                  mirror_ok;    // mirror port enabled (cycle A, as rule 10 needs it)
    ita_port_t             mirror_port;  // MIRROR_CTRL.port (cycle A)
  } ita_acl_result_t;

  // Word 0 of a TBL_ACL_RULE entry.
  localparam int unsigned ACL_W0_VALID = 0;
  localparam int unsigned ACL_W0_PROFILE = 4;  // 7:4

  // ------------------------------------------------------------------------------------------
  // Sizes of a configuration
  // ------------------------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  // Rules on the IPv4 key; the IPv6 key has half as many.
  function automatic int unsigned acl_rules4(ita_cfg_t cfg);
    return cfg.acl_rules;
  endfunction

  // Key bits per chunk: each chunk of the key addresses one memory of 2**chunk rule vectors.
  function automatic int unsigned acl_chunk_w(ita_cfg_t cfg);
    return (cfg.acl_rules > ACL_DIRECT_MAX_RULES) ? 8 : 4;
  endfunction

  // Match structure: a direct compare of every rule (rule registers) up to
  // ACL_DIRECT_MAX_RULES rules, where chunk memories would be flops; chunk memories (macros)
  // above (ACL chapter, "Structure").
  function automatic bit acl_direct(ita_cfg_t cfg);
    return cfg.acl_rules <= ACL_DIRECT_MAX_RULES;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
