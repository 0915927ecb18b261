// ita_obs_cap_model: the capture buffer of the observability chapter ("Capture buffer") as the
// reference model runs it: the 512-bit trigger key of a frame's parse result and decision, the
// match and mask, the two modes (until full; ring with N frames after the trigger), the state
// registers (CAP_STATUS, CAP_INDEX, CAP_MATCHES), the interrupts it raises and the expected
// record of every entry (frame bytes and metadata). It is given every frame in the order of its
// decisions (decision()), with the parse result and decision the block presented at those
// interfaces (which the environment checks against the switch model) and the frame's bytes.
// An entry's cycle is that of the decision handshake.
class ita_obs_cap_model;
  localparam int unsigned KEY_W = 512;
  localparam int unsigned HDR_BYTES = 128;

  typedef struct {
    byte unsigned hdr[$];    // the first min(len, 128) frame bytes
    logic [127:0] meta;      // expected metadata record, cycle field zero
    longint       dec_now;   // now of the decision at the capture unit's input
    int unsigned  frame_no;  // decision number since arm
  } entry_t;

  int unsigned entries;
  logic [KEY_W-1:0] match;
  logic [KEY_W-1:0] mask;
  bit mode_ring;
  bit freeze_en;
  bit trace_en;
  int unsigned post;
  // State.
  bit running;
  bit triggered;
  bit done;
  bit wrapped;
  int unsigned count;
  int unsigned wr_index;
  int unsigned trig_index;
  longint unsigned n_matches;
  int unsigned post_left;
  int unsigned n_frames;  // decisions seen while recording
  entry_t ent[];
  // Events.
  int unsigned n_irq_trigger;
  int unsigned n_irq_done;
  longint trigger_now;  // now of the trigger frame's decision, -1 if none
  ita_pkg::ita_pkt_tag_t trigger_tag;
  int unsigned trigger_frame_len;

  function new(int unsigned entries);
    this.entries = entries;
    ent          = new[entries];
    match        = '0;
    mask         = '0;
    mode_ring    = 1'b0;
    freeze_en    = 1'b0;
    trace_en     = 1'b0;
    post         = 0;
    reset();
  endfunction

  function void reset();
    arm();
    running       = 1'b0;
    post_left     = 0;
    n_irq_trigger = 0;
    n_irq_done    = 0;
  endfunction

  // CAP_CTRL.arm: empties the buffer and starts recording in the configured mode.
  function void arm();
    running     = 1'b1;
    triggered   = 1'b0;
    done        = 1'b0;
    wrapped     = 1'b0;
    count       = 0;
    wr_index    = 0;
    trig_index  = 0;
    n_matches   = 0;
    n_frames    = 0;
    trigger_now = -1;
  endfunction

  // CAP_CTRL.stop: done without an interrupt.
  function void stop();
    if (running) done = 1'b1;
    running = 1'b0;
  endfunction

  // The trigger key of the chapter's table "Trigger key and match".
  static function logic [KEY_W-1:0] key(ita_pkg::ita_parse_result_t pr, ita_pkg::ita_decision_t d);
    logic [KEY_W-1:0] k;
    k          = '0;
    k[47:0]    = pr.dmac;
    k[95:48]   = pr.smac;
    k[107:96]  = pr.presence[ita_pkg::PRES_VLAN0] ? pr.vlan[0].vid : 12'h0;
    k[123:108] = pr.ethertype;
    k[127:124] = pr.src_port;
    k[255:128] = pr.src_ip;
    k[383:256] = pr.dst_ip;
    k[391:384] = pr.ip_proto;
    k[407:392] = pr.l4_src_port;
    k[423:408] = pr.l4_dst_port;
    k[434:424] = pr.presence;
    k[435]     = pr.malformed;
    k[436]     = pr.fragmented;
    k[437]     = pr.depth_exceeded;
    k[438]     = pr.ipv4_cksum_bad;
    k[449:448] = d.action;
    k[454:450] = (d.action == ita_pkg::ACT_DROP) ? 5'(d.drop_reason) : 5'(d.trap_reason);
    k[458:455] = d.dst_port;
    k[461:459] = d.queue_id;
    k[462]     = d.mcast;
    k[463]     = d.mirror;
    return k;
  endfunction

  function bit matches_key(logic [KEY_W-1:0] k);
    return ((k ^ match) & mask) == '0;
  endfunction

  // Metadata record of an entry (cycle field 55:32 left zero).
  static function logic [127:0] meta_of(ita_pkg::ita_parse_result_t pr, ita_pkg::ita_decision_t d,
                                        ita_pkg::ita_pkt_tag_t tag, int unsigned len, bit rx_error,
                                        bit injected, bit is_trigger, bit is_match);
    logic [127:0] m;
    m          = '0;
    m[11:0]    = tag;
    m[15:12]   = pr.src_port;
    m[26:16]   = 11'(len);
    m[63:56]   = 8'((len < HDR_BYTES) ? len : HDR_BYTES);
    m[74:64]   = pr.presence;
    m[75]      = pr.malformed;
    m[79:76]   = pr.malformed_cause;
    m[80]      = pr.fragmented;
    m[116]     = pr.depth_exceeded;
    m[117]     = pr.ipv4_cksum_bad;
    m[81]      = rx_error;
    m[82]      = injected;
    m[83]      = 1'b0;  // hdr_lost: the staging rows cover every frame in flight
    m[85:84]   = d.action;
    m[89:86]   = d.dst_port;
    m[92:90]   = d.queue_id;
    m[93]      = d.mcast;
    m[103:94]  = d.mcast_group;
    m[104]     = d.mirror;
    m[109:105] = d.drop_reason;
    m[113:110] = d.trap_reason;
    m[114]     = is_trigger;
    m[115]     = is_match;
    return m;
  endfunction

  function void record(ref byte unsigned data[$], logic [127:0] meta, longint dec_now);
    entry_t e;
    for (int unsigned i = 0; i < data.size() && i < HDR_BYTES; i++) e.hdr.push_back(data[i]);
    e.meta        = meta;
    e.dec_now     = dec_now;
    e.frame_no    = n_frames;
    ent[wr_index] = e;
    wr_index++;
    if (wr_index == entries) begin
      wr_index = 0;
      if (mode_ring) wrapped = 1'b1;
    end
    if (count < entries) count++;
  endfunction

  // One frame's decision at the capture unit. Returns 1 when this frame is the trigger.
  function bit decision(ita_pkg::ita_parse_result_t pr, ita_pkg::ita_decision_t d,
                        ita_pkg::ita_pkt_tag_t tag, ref byte unsigned data[$], bit rx_error,
                        bit injected, longint dec_now);
    bit m;
    bit trig;
    if (!running) return 1'b0;
    m    = matches_key(key(pr, d));
    trig = m && !triggered;
    n_frames++;
    if (m) n_matches++;
    if (!mode_ring && !m) return 1'b0;
    if (trig) begin
      triggered         = 1'b1;
      trig_index        = wr_index;
      trigger_now       = dec_now;
      trigger_tag       = tag;
      trigger_frame_len = data.size();
      n_irq_trigger++;
      post_left = (post > entries - 1) ? entries - 1 : post;
    end
    record(data, meta_of(pr, d, tag, data.size(), rx_error, injected, trig, m), dec_now);
    if (!mode_ring) begin
      if (count == entries) begin
        running = 1'b0;
        done    = 1'b1;
        n_irq_done++;
      end
    end else if (triggered) begin
      bit stop_now;
      stop_now = 1'b0;
      if (trig) begin
        stop_now = (post_left == 0);
      end else begin
        post_left--;
        stop_now = (post_left == 0);
      end
      if (stop_now) begin
        running = 1'b0;
        done    = 1'b1;
        n_irq_done++;
      end
    end
    return trig;
  endfunction

  // Expected CAP_STATUS and CAP_INDEX.
  function logic [31:0] status_word();
    logic [31:0] v;
    v        = '0;
    v[0]     = running;
    v[1]     = triggered;
    v[2]     = done;
    v[3]     = wrapped;
    v[25:16] = 10'(count);
    return v;
  endfunction

  function logic [31:0] index_word();
    logic [31:0] v;
    v        = '0;
    v[8:0]   = 9'(wr_index);
    v[24:16] = 9'(trig_index);
    return v;
  endfunction
endclass
