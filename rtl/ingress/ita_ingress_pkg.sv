// ita_ingress_pkg: types and sizing functions of the ingress aggregator.
// Holds the frame descriptor written into each port's descriptor FIFO at commit, the CPU
// inject metadata that travels with it, the drop record of the drop-event FIFOs, the record
// of the candidate frame picked by the round robin, the per-word slot record that the
// scheduler hands to the packing datapath, and the constant functions that size the FIFOs.
// Records are sized for the largest shipped configuration, as in ita_pkg.
// No logic, no latency, no handshake: types, constants and constant functions only.
package ita_ingress_pkg;

  import ita_pkg::*;

  // ------------------------------------------------------------------------------------------
  // Widths
  // ------------------------------------------------------------------------------------------

  // 8-byte lanes of one frame: up to ceil(FRAME_MAX_BYTES / 8) = 191.
  localparam int unsigned FRAME_LANES_W = 8;
  // A lane boundary within a core word, 0 to MAX_LANES inclusive.
  localparam int unsigned LANE_BOUND_W = LANE_W + 1;
  // Stream beats of one frame, saturating: more than FRAME_MAX_BYTES / 8 + 1.
  localparam int unsigned BEATS_W = 8;

  // Depth of the per-port descriptor FIFO and of the per-port drop-event FIFO.
  localparam int unsigned DESC_FIFO_DEPTH = 32;
  // Drop counts crossed from each port clock (ita_ingress_drop_count): the counted reasons, and
  // running counts wide enough that one transfer never sees them wrap.
  localparam int unsigned DROP_COUNT_REASONS = 3;
  localparam int unsigned DROP_FRAMES_W = 16;
  localparam int unsigned DROP_BYTES_W = DROP_FRAMES_W + STAT_BYTES_W;

  // Bytes a 25G port delivers per core cycle: 64 bits at 390.625 MHz over 625 MHz.
  localparam int unsigned PORT_BYTES_PER_CORE_CYCLE = 5;
  // Core cycles from the last stream beat to the frame's words leaving its FIFO, rounded up
  // (port side, pointer publication, round robin); words the port receives meanwhile.
  localparam int unsigned FIFO_LATENCY_CYCLES = 16;

  // Free FIFO entries, beyond a maximum frame, that the CPU port needs before it accepts the
  // next frame: the previous frame's last word may still be in flight to the FIFO.
  localparam int unsigned CPU_READY_MARGIN_WORDS = 2;

  typedef logic [FRAME_LANES_W-1:0] ita_frame_lanes_t;
  typedef logic [LANE_BOUND_W-1:0] ita_lane_bound_t;

  // ------------------------------------------------------------------------------------------
  // Records
  // ------------------------------------------------------------------------------------------

  // Written into the port's descriptor FIFO when the frame is committed to its data FIFO.
  typedef struct packed {
    ita_len_t         len;       // frame bytes (inject header removed)
    ita_frame_lanes_t lanes;     // 8-byte lanes = stream data beats
    logic             one_word;  // the frame fits one core word (lanes <= core lanes)
    logic             err;       // tuser error on the last beat or a tkeep violation
  } ita_ingress_desc_t;

  // Carried with the descriptor of the CPU inject port only (constant on MAC ports).
  typedef struct packed {
    ita_port_t        sop_port;  // CPU port when bypassed, the header's src_port otherwise
    ita_inject_meta_t inject;
  } ita_ingress_meta_t;

  // One dropped frame, written into the port's drop-event FIFO.
  typedef struct packed {
    ita_drop_reason_e        reason;
    logic [STAT_BYTES_W-1:0] bytes;   // frame bytes, saturated at the field's maximum
  } ita_ingress_drop_t;

  // A complete frame at the head of a port's FIFOs, as offered to the round robin.
  typedef struct packed {
    ita_port_t         rx_port;  // physical ingress port (the CPU port for injected frames)
    ita_ingress_desc_t desc;
    ita_ingress_meta_t meta;
  } ita_ingress_cand_t;

  // One core word as planned by the scheduler. The word is built from three sources, lane by
  // lane: lanes [0, carry_end) from the carry (the previous word's rotated data), lanes
  // [carry_end, cur_end) from the current path (a word of the packet in progress, rotated by
  // cur_rot) and, when head is set, lanes [cur_end, lanes) from the head path (the first word
  // of the next packet, rotated by head_rot). Lanes outside the three ranges are empty.
  typedef struct packed {
    logic              valid;      // the word goes onto the bus
    logic              head;       // a packet starts on the head path (shared word)
    logic [LANE_W-1:0] cur_rot;    // lanes the current-path word is rotated up by
    logic [LANE_W-1:0] head_rot;   // lanes the head-path word is rotated up by
    ita_lane_bound_t   carry_end;
    ita_lane_bound_t   cur_end;
    ita_port_t         rx_port;    // physical port of the packet that starts (sop)
    ita_bus_side_t     side;
  } ita_ingress_slot_t;

  // ------------------------------------------------------------------------------------------
  // Sizing
  // ------------------------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  // Core words of a maximum frame.
  function automatic int unsigned ita_ingress_max_words(ita_cfg_t cfg);
    return (FRAME_MAX_BYTES + cfg.core_bytes - 1) / cfg.core_bytes;
  endfunction

  // Smallest power of two not below value.
  function automatic int unsigned ita_ingress_pow2_ceil(int unsigned value);
    int unsigned result;
    result = 1;
    while (result < value) result = result * 2;
    return result;
  endfunction

  // Data FIFO depth in core words. Worst case: the port's complete maximum frame waits while
  // the round robin serves a maximum frame of every other port (one word per core cycle and at
  // most one cycle more per frame); meanwhile the port receives the next frame. The FIFO holds
  // the waiting frame, the words received during the wait and during the FIFO latency.
  function automatic int unsigned ita_ingress_data_depth(ita_cfg_t cfg);
    int unsigned max_words;
    int unsigned wait_cycles;
    int unsigned arrival_bytes;
    int unsigned need;
    max_words     = ita_ingress_max_words(cfg);
    wait_cycles   = cfg.num_ports * (max_words + 1);
    arrival_bytes = (wait_cycles + FIFO_LATENCY_CYCLES) * PORT_BYTES_PER_CORE_CYCLE;
    need          = max_words + (arrival_bytes + cfg.core_bytes - 1) / cfg.core_bytes;
    return ita_ingress_pow2_ceil(need);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
