// ita_res_pkg: constants and types of the action resolver: the decision FIFO depth, the
// outcome of the rules that need no lookup, and the per-packet context carried from the
// parse result to the merge with the lookup response (with the configuration it is decided
// under, sampled when the parse result is taken).
// No logic, no latency, no handshake.
package ita_res_pkg;

  // Cycles from an exact-match request to its response: the exact-match engine's
  // EM_LATENCY, repeated here so that the resolver compiles on its own; an assertion checks
  // every response against the context delay line.
  localparam int unsigned RES_EM_LATENCY = 4;

  // Decision FIFO entries. The credit loop (accept, six pipeline cycles, pop, credit back)
  // is seven cycles, so eight entries sustain one packet per cycle with a ready consumer.
  localparam int unsigned DEC_FIFO_DEPTH = 8;

  // Outcome of the rules evaluated before the lookup.
  typedef enum logic [1:0] {
    RES_PRE_LOOKUP = 2'd0,  // decided by the destination lookup
    RES_PRE_BYPASS = 2'd1,  // CPU inject bypass: forward to the header's port and queue
    RES_PRE_DROP   = 2'd2   // dropped before the lookup with pre_drop
  } res_pre_e;

  // What the merge stage needs of a parse result.
  typedef struct packed {
    ita_pkg::ita_port_t                src_port;
    ita_pkg::ita_len_t                 frame_len;
    logic                              trace;
    res_pre_e                          pre;
    ita_pkg::ita_drop_reason_e         pre_drop;       // DROP_NONE unless pre is RES_PRE_DROP
    ita_pkg::ita_port_t                bypass_port;
    ita_pkg::ita_queue_t               bypass_queue;
    ita_pkg::ita_queue_t               vlan_queue;     // queue from the outer tag's PCP
    logic                              learn_enable;   // looked up, and learning on for the port
    logic                              move_trap;      // trap a station move (port configuration)
    logic                              miss_trap;      // miss policy at the accept: trap to the CPU
    logic [(1 << ita_pkg::PORT_W)-1:0] egress_enable;  // port enables at the accept (zero
                                                       // past the CPU port)
    ita_pkg::ita_mac_key_t             learn_key;      // {VID, source MAC}
    logic [ita_pkg::PRES_W-1:0]        presence;
    ita_pkg::ita_offset_t              off_l3;
    ita_pkg::ita_offset_t              off_after_l2;
    ita_pkg::ita_pkt_tag_t             tag;
  } res_ctx_t;

endpackage
