// ita_obs_pkg: definitions of the observability unit (watermarks, latency histogram, capture
// buffer, packet tracer, freeze). The capture trigger key, the capture metadata record and the
// trace record words are laid out as the observability chapter gives them (every struct lists
// its fields from the most significant bit down), with the register word offsets of the range
// 0x0B00 - 0x0CFF and the sizes that depend on the configuration.
// No logic, no latency, no handshake: types, constants and constant functions only.
package ita_obs_pkg;

  import ita_pkg::*;

  // ------------------------------------------------------------------------------------------
  // Sizes
  // ------------------------------------------------------------------------------------------

  localparam int unsigned WM_CELLS_W = CELL_PTR_W + 4;  // queue manager's cell counters
  localparam int unsigned HIST_BINS = 8;
  localparam int unsigned HIST_BIN_W = 3;
  localparam int unsigned HIST_SHIFT_W = 5;
  localparam int unsigned HIST_SHIFT_MAX = TIMESTAMP_W - 1;
  localparam logic [TIMESTAMP_W-1:0] HIST_BASE_RESET = 24'd64;
  localparam logic [HIST_SHIFT_W-1:0] HIST_SHIFT_RESET = 5'd6;
  localparam int unsigned HDR_BYTES = 128;  // header bytes of a capture record
  localparam int unsigned HDR_LANES = HDR_BYTES / LANE_BYTES;  // staging columns
  localparam int unsigned CAP_WORD_W = 128;  // one TBL_CAPTURE / TBL_TRACE read
  localparam int unsigned CAP_HDR_WORDS = HDR_BYTES * 8 / CAP_WORD_W;  // 8
  localparam int unsigned CAP_KEY_W = 512;
  localparam int unsigned CAP_KEY_WORDS = CAP_KEY_W / 32;
  localparam int unsigned CAP_KEY_PARSE_W = 448;  // key bits 447:0 come from the parse result
  localparam int unsigned CAP_IDX_W = 9;  // capture entry index, up to 512 entries
  localparam int unsigned TRACE_RECORDS = 4;
  localparam int unsigned TRACE_WORDS = 8;
  localparam int unsigned TRACE_TIMEOUT_W = 24;
  localparam logic [TRACE_TIMEOUT_W-1:0] TRACE_TIMEOUT_RESET = 24'h10_0000;

  // Header staging rows: more than the frames between the core bus and the decision.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned cap_stage_rows(ita_cfg_t cfg);
    return (cfg.core_bytes >= 64) ? 128 : 64;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ------------------------------------------------------------------------------------------
  // Register word offsets in 0x0B00 - 0x0CFF
  // ------------------------------------------------------------------------------------------

  localparam int unsigned OBS_ADDR_W = 7;
  localparam logic [OBS_ADDR_W-1:0] OBS_FREEZE = 7'h00;  // 0x0B00
  localparam logic [OBS_ADDR_W-1:0] OBS_HIST_CFG = 7'h01;  // 0x0B04
  localparam logic [OBS_ADDR_W-1:0] OBS_CAP_CTRL = 7'h04;  // 0x0B10
  localparam logic [OBS_ADDR_W-1:0] OBS_CAP_POST = 7'h05;  // 0x0B14
  localparam logic [OBS_ADDR_W-1:0] OBS_CAP_STATUS = 7'h06;  // 0x0B18
  localparam logic [OBS_ADDR_W-1:0] OBS_CAP_INDEX = 7'h07;  // 0x0B1C
  localparam logic [OBS_ADDR_W-1:0] OBS_CAP_MATCHES = 7'h08;  // 0x0B20
  localparam logic [OBS_ADDR_W-1:0] OBS_CAP_MATCH = 7'h10;  // 0x0B40, 16 words
  localparam logic [OBS_ADDR_W-1:0] OBS_CAP_MASK = 7'h20;  // 0x0B80, 16 words
  localparam logic [OBS_ADDR_W-1:0] OBS_TRACE_CTRL = 7'h40;  // 0x0C00
  localparam logic [OBS_ADDR_W-1:0] OBS_TRACE_STATUS = 7'h41;  // 0x0C04
  localparam logic [OBS_ADDR_W-1:0] OBS_TRACE_TIMEOUT = 7'h42;  // 0x0C08

  // Field positions.
  localparam int unsigned FREEZE_FROZEN_BIT = 0;
  localparam int unsigned FREEZE_RELEASE_BIT = 1;
  localparam int unsigned FREEZE_SET_BIT = 2;
  localparam int unsigned CAP_ARM_BIT = 0;
  localparam int unsigned CAP_STOP_BIT = 1;
  localparam int unsigned CAP_MODE_BIT = 4;
  localparam int unsigned CAP_FREEZE_BIT = 5;
  localparam int unsigned CAP_TRACE_BIT = 6;
  localparam int unsigned TRACE_ENABLE_BIT = 0;
  localparam int unsigned TRACE_CLEAR_BIT = 1;

  // Capture modes (CAP_CTRL.mode).
  typedef enum logic {
    CAP_MODE_UNTIL_FULL = 1'b0,
    CAP_MODE_RING       = 1'b1
  } ita_cap_mode_e;

  // Interrupt pulses of the unit, in the order of the control unit's bits 6, 7, 8.
  typedef enum int unsigned {
    OBS_IRQ_CAP_TRIGGER = 0,
    OBS_IRQ_CAP_DONE    = 1,
    OBS_IRQ_TRACE_DONE  = 2
  } ita_obs_irq_e;
  localparam int unsigned OBS_IRQS = 3;

  // ------------------------------------------------------------------------------------------
  // Configuration from the registers
  // ------------------------------------------------------------------------------------------

  typedef struct packed {
    logic [TIMESTAMP_W-1:0]  base;
    logic [HIST_SHIFT_W-1:0] shift;  // values above HIST_SHIFT_MAX act as HIST_SHIFT_MAX
  } ita_hist_cfg_t;

  typedef struct packed {
    ita_cap_mode_e        mode;
    logic                 freeze;  // the trigger freezes the counters
    logic                 trace;   // the trigger frame is traced
    logic [CAP_IDX_W-1:0] post;    // ring mode: frames recorded after the trigger
  } ita_cap_cfg_t;

  typedef struct packed {
    logic                 running;
    logic                 triggered;
    logic                 done;
    logic                 wrapped;
    logic [CAP_IDX_W:0]   count;        // records held, 0 to CAP_ENTRIES
    logic [CAP_IDX_W-1:0] wr_index;     // next entry
    logic [CAP_IDX_W-1:0] trig_index;   // the trigger frame's entry
    logic [31:0]          match_count;  // matching frames since arm
  } ita_cap_status_t;

  typedef struct packed {
    logic        busy;
    logic [2:0]  held;        // records held, 0 to TRACE_RECORDS
    logic [7:0]  done_count;
    logic [15:0] missed;      // saturating
  } ita_trace_status_t;

  // ------------------------------------------------------------------------------------------
  // Capture trigger key (CAP_MATCH / CAP_MASK layout)
  // ------------------------------------------------------------------------------------------

  typedef struct packed {
    logic [47:0]            reserved_hi;
    logic                   mirror;
    logic                   mcast;
    ita_queue_t             queue_id;
    ita_port_t              dst_port;
    logic [4:0]             reason;          // drop reason for a drop, else the trap reason
    ita_action_e            action;
    logic [8:0]             reserved_mid;
    logic                   ipv4_cksum_bad;
    logic                   depth_exceeded;
    logic                   fragmented;
    logic                   malformed;
    logic [PRES_W-1:0]      presence;
    logic [L4_PORT_W-1:0]   l4_dst_port;
    logic [L4_PORT_W-1:0]   l4_src_port;
    logic [7:0]             ip_proto;
    ita_ip_addr_t           dst_ip;
    ita_ip_addr_t           src_ip;
    ita_port_t              src_port;
    logic [ETHERTYPE_W-1:0] ethertype;
    ita_vid_t               vid;             // outer tag's VID, 0 when untagged
    ita_mac_t               smac;
    ita_mac_t               dmac;
  } ita_cap_key_t;

  // ------------------------------------------------------------------------------------------
  // Capture metadata record (TBL_CAPTURE word 8)
  // ------------------------------------------------------------------------------------------

  typedef struct packed {
    logic [9:0]               reserved_hi;
    logic                     ipv4_cksum_bad;
    logic                     depth_exceeded;
    logic                     match;
    logic                     trigger;
    ita_trap_reason_e         trap_reason;
    ita_drop_reason_e         drop_reason;
    logic                     mirror;
    logic [MCAST_GROUP_W-1:0] mcast_group;
    logic                     mcast;
    ita_queue_t               queue_id;
    ita_port_t                dst_port;
    ita_action_e              action;
    logic                     hdr_lost;
    logic                     injected;
    logic                     rx_error;
    logic                     fragmented;
    ita_malformed_e           malformed_cause;
    logic                     malformed;
    logic [PRES_W-1:0]        presence;
    logic [7:0]               hdr_bytes;
    ita_timestamp_t           cycle;
    logic [4:0]               reserved_lo;
    ita_len_t                 frame_len;
    ita_port_t                src_port;
    ita_pkt_tag_t             tag;
  } ita_cap_meta_t;

  // Parse-side part of a capture: what the decision needs from the parse result.
  typedef struct packed {
    ita_pkt_tag_t      tag;
    logic              match;            // key bits 447:0 match
    ita_port_t         src_port;
    ita_len_t          frame_len;
    logic [PRES_W-1:0] presence;
    logic              malformed;
    ita_malformed_e    malformed_cause;
    logic              fragmented;
    logic              depth_exceeded;
    logic              ipv4_cksum_bad;
    logic              rx_error;
    logic              injected;
  } ita_cap_parse_t;

  // ------------------------------------------------------------------------------------------
  // Trace record (TBL_TRACE words 0 to 7)
  // ------------------------------------------------------------------------------------------

  // Stage bits of the record's stage mask.
  typedef enum int unsigned {
    TR_STAGE_AGG     = 0,
    TR_STAGE_PARSE   = 1,
    TR_STAGE_EM      = 2,
    TR_STAGE_LPM     = 3,
    TR_STAGE_RESOLVE = 4,
    TR_STAGE_BUFFER  = 5,
    TR_STAGE_ADM     = 6,
    TR_STAGE_DEQ     = 7,
    TR_STAGE_REPL    = 8,
    TR_STAGE_EDIT    = 9,
    TR_STAGE_EGRESS  = 10
  } ita_trace_stage_e;
  localparam int unsigned TR_STAGES = 11;

  typedef enum logic [2:0] {
    TR_VERDICT_NONE        = 3'd0,
    TR_VERDICT_SENT        = 3'd1,  // the dequeued copy's egress report
    TR_VERDICT_DROPPED     = 3'd2,  // resolver decision drop
    TR_VERDICT_ABORTED     = 3'd3,  // buffer abort
    TR_VERDICT_TIMEOUT     = 3'd4,  // not transmitted within TRACE_TIMEOUT
    TR_VERDICT_ADM_REFUSED = 3'd5,  // the pair refused at admission
    TR_VERDICT_NO_COPY     = 3'd6   // the replicator made no copy
  } ita_trace_verdict_e;

  typedef struct packed {
    // load-balancing tap (the resolver's report)
    logic [NEXTHOP_W-1:0]           ecmp_group;
    logic [TRACE_ECMP_MEMBER_W-1:0] ecmp_member;
    logic                           ecmp_chosen;
    logic                           ecmp;
    logic                           lb_seen;
    logic [TRACE_HASH_W-1:0]        flow_hash;
    ita_len_t                       frame_len;
    ita_timestamp_t                 agg_cycle;
    logic [LANE_W-1:0]              agg_lane;
    ita_port_t                      agg_port;
    ita_trace_verdict_e             verdict;
    logic                           by_trigger;
    logic [TR_STAGES-1:0]           stages;
    logic [7:0]                     seq;
    ita_pkt_tag_t                   tag;
  } ita_trace_w0_t;

  typedef struct packed {
    logic [4:0]               reserved;
    logic                     ipv4_cksum_bad;
    logic                     depth_exceeded;
    logic [7:0]               ip_proto;
    ita_offset_t [PRES_W-1:0] hdr_offset;
    ita_offset_t              payload_offset;
    logic                     fragmented;
    ita_malformed_e           malformed_cause;
    logic                     malformed;
    logic [PRES_W-1:0]        presence;
  } ita_trace_w1_t;

  typedef struct packed {
    logic [1:0]               reserved;
    ita_port_t                nh_port;
    logic [1:0]               nh_action;
    logic [MCAST_GROUP_W-1:0] em_dst_group;
    logic                     em_dst_mcast;
    logic [MAC_INDEX_W-1:0]   em_dst_index;
    logic [NEXTHOP_W-1:0]     lpm_nexthop;
    logic                     lpm_hit;
    logic [MAC_INDEX_W-1:0]   em_src_index;
    ita_port_t                em_src_port;
    logic                     em_src_hit;
    ita_port_t                em_dst_port;
    logic                     em_dst_hit;
    ita_timestamp_t           parse_cycle;
    logic [L4_PORT_W-1:0]     l4_dst_port;
    logic [L4_PORT_W-1:0]     l4_src_port;
  } ita_trace_w4_t;

  typedef struct packed {
    // load-balancing tap: the LAG choice
    logic [TRACE_LAG_MEMBER_W-1:0] lag_member;
    logic [TRACE_LAG_GROUP_W-1:0]  lag_group;
    logic                          lag_chosen;
    logic                          lag;
    ita_timestamp_t                stored_cycle;
    ita_drop_reason_e              abort_reason;
    logic                          aborted;
    logic [CELL_CNT_W-1:0]         cells;
    ita_cell_ptr_t                 head_cell;
    ita_timestamp_t                dec_cycle;
    logic [NEXTHOP_W-1:0]          nexthop;
    logic                          l3_routed;
    ita_trap_reason_e              trap_reason;
    ita_drop_reason_e              drop_reason;
    ita_port_t                     mirror_port;
    logic                          mirror;
    logic [MCAST_GROUP_W-1:0]      mcast_group;
    logic                          mcast;
    ita_queue_t                    queue_id;
    ita_port_t                     dst_port;
    ita_action_e                   action;
  } ita_trace_w5_t;

  // The ternary ACL's result of the traced packet (word 6, bits 55:31).
  typedef struct packed {
    ita_acl_pkg::ita_acl_action_t       action;  // the matched rule's profile
    logic [ita_acl_pkg::ACL_RULE_W-1:0] rule;    // lowest matching rule
    logic                               hit;
    logic                               seen;    // the ACL result was recorded
  } ita_trace_acl_t;

  typedef struct packed {
    logic [1:0]     reserved_hi;
    logic [5:0]     refused;      // copies of the packet refused at admission
    logic [5:0]     copies;       // replication: copies of the packet
    logic           deq_mirror;
    logic           copy;
    ita_timestamp_t latency;
    ita_timestamp_t deq_cycle;
    logic [7:0]     reserved_lo;
    ita_trace_acl_t acl;          // ternary ACL
    ita_timestamp_t enq_cycle;
    ita_qid_t       qid;
  } ita_trace_w6_t;

  typedef struct packed {
    logic [16:0]          reserved;
    ita_drop_reason_e     adm_reason;
    logic                 adm_kept;
    logic                 adm_dyn_off;
    logic [ADM_OCC_W-1:0] adm_threshold;
    logic [ADM_OCC_W-1:0] adm_occupancy;
    ita_qid_t             adm_qid;
    ita_len_t             ed_len;
    logic [1:0]           ed_mpls_push;
    ita_mpls_op_e         ed_mpls_op;
    logic                 ed_untag;
    logic                 ed_vlan_rewrite;
    logic                 ed_vlan_pop;
    logic                 ed_vlan_push;
    logic                 ed_cksum;
    logic                 ed_ttl;
    logic                 ed_mac;
    ita_len_t             tx_len;
    ita_timestamp_t       tx_cycle;
    ita_port_t            egress_port;
  } ita_trace_w7_t;

endpackage
