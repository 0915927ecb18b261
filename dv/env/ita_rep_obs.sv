// ita_rep_obs: records of the multicast replicator's hand-off and copy ports, filled by the
// bound probe ita_rep_probe and read by ita_rep_check: the bus tag of every hand-off in the
// order taken, and every packet's copies (N of its first copy, and the queue and mirror flag
// of each copy sent) in the order sent, recorded once its last copy has been sent.
// Static members: one block per simulation.
class ita_rep_obs;
  localparam int unsigned MAX_COPIES = 16;
  // The copies of one packet as the copy port sent them, in slot order.
  typedef struct {
    int unsigned n;                   // N of the first copy (0: the packet's one empty request)
    int unsigned qid[MAX_COPIES];
    bit          mirror[MAX_COPIES];
  } pkt_copies_t;
  static bit bound = 1'b0;  // the probe is bound into the design
  static ita_pkg::ita_pkt_tag_t tags[$];
  static pkt_copies_t pkts[$];  // packets whose copies have all been sent
  static pkt_copies_t cur;  // the packet whose copies are being sent
  static int unsigned cur_sent = 0;  // copies of cur sent so far
  static longint unsigned n_handoffs = 0;
  static longint unsigned n_copy_xfers = 0;
  static int unsigned left_in_packet = 0;  // copies of the current packet still to come
  static longint unsigned n_order_errors = 0;  // first flags out of place

  static function void handoff(ita_pkg::ita_pkt_tag_t tag);
    tags.push_back(tag);
    n_handoffs++;
  endfunction

  // The first copy carries N (0: the packet's one empty request); the other N - 1 follow it.
  static function void copy(bit first, int unsigned n, int unsigned qid, bit mirror);
    n_copy_xfers++;
    if (first) begin
      if (left_in_packet != 0) n_order_errors++;
      cur.n          = n;
      cur_sent       = 0;
      left_in_packet = (n == 0) ? 0 : n - 1;
    end else if (left_in_packet == 0) begin
      n_order_errors++;
      return;
    end else begin
      left_in_packet--;
    end
    if (cur.n != 0 && cur_sent < MAX_COPIES) begin
      cur.qid[cur_sent]    = qid;
      cur.mirror[cur_sent] = mirror;
    end
    cur_sent++;
    if (left_in_packet == 0) pkts.push_back(cur);
  endfunction

  static function void clear();
    tags.delete();
    pkts.delete();
    cur_sent       = 0;
    left_in_packet = 0;
  endfunction
endclass
