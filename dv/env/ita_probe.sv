// ita_probe: records of the block's internal interfaces that the specification names (the
// parser's bus input and result output, the exact-match request, the resolver's decisions),
// filled by the bound probe modules and read by the environment. Static members: one block
// per simulation. Times are core-cycle numbers of the testbench's core-cycle counter.
// Every packet the parser takes is reassembled from the bus words (bus_pkts) and given, in bus
// order, the parse result and the decision the block produced for it; the environment takes
// the finished ones (next_done) and checks them against the model.
class ita_probe;
  // Parser input: one entry per accepted word that starts a packet.
  static longint sop_cycles[$];
  static longint unsigned n_bus_words = 0;
  static longint unsigned n_bus_sops = 0;
  static longint unsigned n_shared_words = 0;
  static longint unsigned n_lane_sops[8];
  // Parser output.
  static ita_pkg::ita_parse_result_t results[$];
  static longint result_cycles[$];
  static longint unsigned n_results = 0;
  static longint pending_sop[$];  // sop cycles waiting for their result
  static longint parse_lat[$];  // sop word accepted -> result taken, per packet
  // Exact-match requests.
  static longint unsigned n_em_req = 0;
  // Packet editor slots (ita_edit_slot_probe): every slot, and the extra slots among them.
  static longint unsigned n_edit_slots = 0;
  static longint unsigned n_edit_extra = 0;
  // Packet editor tail entries per port (ita_edit_tail_probe): written or dropped, dropped with
  // the port's FIFO in reset, and dropped after the reset's release (a drop interval that
  // outlived the reset, ended by the tail entry).
  static longint unsigned n_tail_written[16];
  static longint unsigned n_tail_dropped[16];
  static longint unsigned n_tail_in_reset[16];
  static longint unsigned n_tail_drop_end[16];
  // One egress port watched by egress_port_reset_tail (-1: none): the times of its descriptors'
  // arrivals at the egress dispatcher (ita_egress_deq_probe) and of the edges of its egress
  // FIFO's write-side reset as the editor sees it (ita_edit_tail_probe).
  static int watch_port = -1;
  static realtime watch_deq_t[$];
  static realtime watch_fifo_rst_rise_t[$];
  static realtime watch_fifo_rst_fall_t[$];
  // Ingress ports' frames whose data FIFO writes were checked (ita_ingress_words_check), and
  // the CPU frames among them that were only an inject header.
  static longint unsigned n_port_frames_checked = 0;
  static longint unsigned n_hdr_only_frames = 0;
  static longint unsigned n_overflow_checked = 0;  // ingress overflow drops checked there
  static longint unsigned n_overflow_data_full = 0;  // ... with a full data FIFO or a reset
  // Admission outcomes judged against the admission rule (ita_adm_check): all, kept, refused
  // by the cell rule, refused for copy descriptors (DROP_COPY_ADMISSION, DROP_BUFFER_FULL),
  // those inside the documented slack, and those not judged (a register change nearby).
  static longint unsigned n_adm_checked = 0;
  static longint unsigned n_adm_kept = 0;
  static longint unsigned n_adm_refused = 0;
  static longint unsigned n_adm_desc_refused = 0;
  static longint unsigned n_adm_slack = 0;
  static longint unsigned n_adm_skipped = 0;
  // Ternary ACL results at the resolver: matched rule (-1: none) by packet tag, and the cycles
  // with a parse result offered to the resolver and with one taken.
  static int acl_rule_of_tag[int unsigned];
  static longint unsigned n_acl_res = 0;
  static longint unsigned n_acl_offered = 0;
  static longint unsigned n_acl_taken = 0;
  // Resolver decisions.
  static ita_pkg::ita_decision_t decisions[$];
  static longint dec_cycles[$];  // cycle of each decision taken, recorded with record_cycles
  static longint unsigned n_decisions = 0;
  // Per-cycle acceptance history (cycle numbers) for rate windows.
  static longint accept_cycles[$];
  static longint em_cycles[$];
  static bit record_cycles = 1'b0;
  static bit keep_results = 1'b0;
  // Start word and lane of every packet waiting for its result, and the header stages of the
  // previous result (for the same-stage collision cover point). core_bytes is set by the
  // environment. A collision is counted when two consecutive packets have a header of the same
  // parser stage starting in the same bus word.
  static int unsigned core_bytes = 64;
  static longint unsigned word_no = 0;
  static longint unsigned sop_word[$];
  static int unsigned sop_lane_q[$];
  static longint prev_stage_word[9] = '{default: -1};
  static longint unsigned n_collisions = 0;
  static int unsigned collision_stage_q[$];  // drained by the environment into coverage
  static bit collision_bp_q[$];  // an egress port held back or paused in its start word's cycle
  // Collisions by stage and back-pressure (index 1: held), kept for the tests (not drained).
  static longint unsigned n_collision_at[9][2];
  // With keep_sops: the bus word number, lane and port of every start word (for the tests).
  static bit keep_sops = 1'b0;
  static longint unsigned sop_log_word[$];
  static int unsigned sop_log_lane[$];
  static int unsigned sop_log_port[$];
  // Set by the testbench top every core cycle: some egress port has a beat waiting with tready
  // low, or its pause input high.
  static bit egress_held = 1'b0;
  static bit sop_bp_q[$];  // egress_held in the cycle of each start word waiting for its result
  static int unsigned bus_lane_q[$];
  static bit bus_shared_q[$];
  static int unsigned bus_port_q[$];
  // Cycles with a bus word offered but not taken (the parser stalls its input) and cycles
  // with no word offered (the aggregator has nothing), recorded with record_cycles.
  static longint stall_cycles[$];
  static longint idle_cycles[$];
  // Cycles with a parse result offered but not taken (the resolver has no credit).
  static longint result_stall_cycles[$];
  // Packets in bus order, from their start word until the environment takes them.
  static ita_bus_pkt bus_pkts[$];
  static ita_bus_pkt open_pkt = null;  // the packet whose last word is still to come
  static int unsigned n_wait_result = 0;  // bus_pkts[0 .. n_wait_result-1] have a result
  static int unsigned n_wait_dec = 0;  // bus_pkts[0 .. n_wait_dec-1] have a decision
  static int unsigned n_bus_errors = 0;  // words that broke the convey rules (see bus_bytes)
  static bit parser_seen = 1'b0;
  static bit em_seen = 1'b0;
  static bit resolver_seen = 1'b0;

  static function void clear();
    sop_cycles.delete();
    results.delete();
    result_cycles.delete();
    pending_sop.delete();
    parse_lat.delete();
    decisions.delete();
    bus_pkts.delete();
    open_pkt      = null;
    n_wait_result = 0;
    n_wait_dec    = 0;
    n_bus_errors  = 0;
    accept_cycles.delete();
    em_cycles.delete();
    dec_cycles.delete();
    n_bus_words = 0;
    word_no     = 0;
    sop_word.delete();
    sop_lane_q.delete();
    sop_bp_q.delete();
    collision_bp_q.delete();
    foreach (prev_stage_word[i]) prev_stage_word[i] = -1;
    n_collisions = 0;
    foreach (n_collision_at[i, j]) n_collision_at[i][j] = 0;
    collision_stage_q.delete();
    bus_lane_q.delete();
    bus_shared_q.delete();
    bus_port_q.delete();
    n_bus_sops = 0;
    stall_cycles.delete();
    idle_cycles.delete();
    result_stall_cycles.delete();
    n_shared_words = 0;
    n_results      = 0;
    n_em_req       = 0;
    n_acl_res      = 0;
    n_acl_offered  = 0;
    n_acl_taken    = 0;
    acl_rule_of_tag.delete();
    n_decisions = 0;
    foreach (n_lane_sops[i]) n_lane_sops[i] = 0;
  endfunction

  // Called by the parser probe for every accepted bus word.
  static function void bus_word(longint cyc, ita_pkg::ita_bus_side_t side);
    bit shared;
    parser_seen = 1'b1;
    n_bus_words++;
    if (side.sop) begin
      n_bus_sops++;
      n_lane_sops[side.sop_lane]++;
      pending_sop.push_back(cyc);
      sop_word.push_back(word_no);
      sop_lane_q.push_back(side.sop_lane);
      sop_bp_q.push_back(egress_held);
      if (keep_sops) begin
        sop_log_word.push_back(word_no);
        sop_log_lane.push_back(side.sop_lane);
        sop_log_port.push_back(side.sop_port);
      end
      if (record_cycles) accept_cycles.push_back(cyc);
      shared = side.eop && side.eop_byte < 8 * side.sop_lane;
      if (shared) n_shared_words++;
      if (bus_lane_q.size() < 4096) begin
        bus_lane_q.push_back(side.sop_lane);
        bus_shared_q.push_back(shared);
        bus_port_q.push_back(side.sop_port);
      end
    end
    word_no++;
  endfunction

  // Reassembly of the packets of one accepted word: the tail of the open packet (bytes 0 to
  // eop_byte, or the whole word), then the head of a packet that starts in it (from byte
  // 8 * sop_lane to eop_byte when it also ends here, else to the end of the word).
  static function void bus_bytes(ita_pkg::ita_bus_side_t side,
                                 logic [8*ita_pkg::MAX_CORE_BYTES-1:0] data);
    int unsigned first;
    bit          shared;
    shared = side.sop && side.eop && side.eop_byte < 8 * side.sop_lane;
    if (open_pkt != null) begin
      if (side.sop && !shared && !side.eop) n_bus_errors++;
      for (int unsigned b = 0; b < core_bytes; b++) begin
        if (side.eop && b > side.eop_byte) break;
        open_pkt.data.push_back(data[8*b+:8]);
      end
      if (side.eop) begin
        open_pkt.err      = side.eop_err;
        open_pkt.complete = 1'b1;
        open_pkt          = null;
      end
    end else if (side.eop && (!side.sop || shared)) begin
      n_bus_errors++;  // an end with no open packet
    end
    if (side.sop) begin
      ita_bus_pkt p;
      p     = new(side);
      first = 8 * side.sop_lane;
      for (int unsigned b = first; b < core_bytes; b++) begin
        if (side.eop && !shared && b > side.eop_byte) break;
        p.data.push_back(data[8*b+:8]);
      end
      p.head_bytes = p.data.size();
      if (side.eop && !shared) begin
        p.err      = side.eop_err;
        p.complete = 1'b1;
      end else begin
        open_pkt = p;
      end
      bus_pkts.push_back(p);
    end
  endfunction

  // The oldest packet with its bytes, result and decision, removed from the list; null when
  // the oldest is not finished yet.
  static function ita_bus_pkt next_done();
    ita_bus_pkt p;
    if (bus_pkts.size() == 0 || !bus_pkts[0].done()) return null;
    p = bus_pkts.pop_front();
    n_wait_result--;
    n_wait_dec--;
    return p;
  endfunction

  static function void bus_stall(longint cyc);
    if (record_cycles) stall_cycles.push_back(cyc);
  endfunction

  static function void result_stall(longint cyc);
    if (record_cycles) result_stall_cycles.push_back(cyc);
  endfunction

  static function void bus_idle(longint cyc);
    if (record_cycles) idle_cycles.push_back(cyc);
  endfunction

  // Events of cyc in [from, to).
  static function int unsigned count_in(ref longint cyc[$], input longint from, input longint to);
    int unsigned n;
    n = 0;
    foreach (cyc[i]) if (cyc[i] >= from && cyc[i] < to) n++;
    return n;
  endfunction

  // Parser stage of a presence bit: Ethernet, VLAN 0/1, MPLS 0/1, L3, extension 0/1, L4.
  static function int unsigned stage_of(int unsigned pres);
    case (pres)
      ita_pkg::PRES_IPV4, ita_pkg::PRES_IPV6: return 5;
      ita_pkg::PRES_EXT0:                     return 6;
      ita_pkg::PRES_EXT1:                     return 7;
      ita_pkg::PRES_TCP, ita_pkg::PRES_UDP:   return 8;
      default:                                return pres;
    endcase
  endfunction

  // Same-stage collision of this packet with the previous one, from the result's header
  // offsets and the packet's start word and lane.
  static function void collisions(ita_pkg::ita_parse_result_t r);
    longint unsigned w0;
    int unsigned     lane;
    longint          cur  [9];
    bit              bp;
    if (sop_word.size() == 0) return;
    w0   = sop_word.pop_front();
    lane = sop_lane_q.pop_front();
    bp   = sop_bp_q.size() > 0 ? sop_bp_q.pop_front() : 1'b0;
    foreach (cur[i]) cur[i] = -1;
    for (int unsigned b = 0; b < ita_pkg::PRES_W; b++) begin
      if (r.presence[b]) cur[stage_of(b)] = w0 + (8 * lane + r.hdr_offset[b]) / core_bytes;
    end
    for (int unsigned st = 0; st < 9; st++) begin
      if (cur[st] >= 0 && cur[st] == prev_stage_word[st]) begin
        n_collisions++;
        n_collision_at[st][bp]++;
        if (collision_stage_q.size() < 4096) begin
          collision_stage_q.push_back(st);
          // The state when the second packet's start word (the colliding word) was on the bus.
          collision_bp_q.push_back(bp);
        end
      end
    end
    prev_stage_word = cur;
  endfunction

  // Called by the parser probe for every parse result taken by the resolver.
  static function void result(longint cyc, ita_pkg::ita_parse_result_t r);
    n_results++;
    if (n_wait_result < bus_pkts.size()) begin
      bus_pkts[n_wait_result].has_result   = 1'b1;
      bus_pkts[n_wait_result].result       = r;
      bus_pkts[n_wait_result].result_cycle = cyc;
      n_wait_result++;
    end else begin
      n_bus_errors++;  // a result with no packet on the bus
    end
    if (pending_sop.size() > 0) parse_lat.push_back(cyc - pending_sop.pop_front());
    collisions(r);
    if (record_cycles) result_cycles.push_back(cyc);
    if (keep_results) results.push_back(r);
  endfunction

  static function void acl_result(int unsigned tag, int rule);
    acl_rule_of_tag[tag] = rule;
    n_acl_res++;
  endfunction

  static function void acl_offered(bit taken);
    n_acl_offered++;
    if (taken) n_acl_taken++;
  endfunction

  // Read-after-write check (cpu_write_race): destination lookups of the watched key with
  // their request cycle and response, and the cycles of the exact-match table writes.
  static bit                    race_watch          = 1'b0;
  static ita_pkg::ita_mac_key_t race_key;
  static longint                race_req_cycle [$];
  static bit                    race_hit       [$];
  static int unsigned           race_port      [$];
  static longint                em_write_cycles[$];

  static function void race_lookup(longint cyc, bit hit, int unsigned port);
    race_req_cycle.push_back(cyc);
    race_hit.push_back(hit);
    race_port.push_back(port);
  endfunction

  static function void em_write(longint cyc);
    if (race_watch) em_write_cycles.push_back(cyc);
  endfunction

  static function void em_request(longint cyc);
    em_seen = 1'b1;
    n_em_req++;
    if (record_cycles) em_cycles.push_back(cyc);
  endfunction

  static function void decision(longint cyc, ita_pkg::ita_decision_t d);
    resolver_seen = 1'b1;
    if (record_cycles) dec_cycles.push_back(cyc);
    n_decisions++;
    if (n_wait_dec < n_wait_result) begin
      bus_pkts[n_wait_dec].has_dec = 1'b1;
      bus_pkts[n_wait_dec].dec     = d;
      n_wait_dec++;
    end else begin
      n_bus_errors++;  // a decision with no parse result
    end
    if (keep_results) decisions.push_back(d);
  endfunction

  // Largest number of events in any window of w consecutive cycles, divided by w.
  static function real max_rate(ref longint cyc[$], input int unsigned w);
    int unsigned lo;
    int unsigned best;
    best = 0;
    lo   = 0;
    for (int unsigned hi = 0; hi < cyc.size(); hi++) begin
      while (cyc[hi] - cyc[lo] >= w) lo++;
      if (hi - lo + 1 > best) best = hi - lo + 1;
    end
    return real'(best) / real'(w);
  endfunction
endclass
