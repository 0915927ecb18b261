// ita_rep_obs: records of the multicast replicator's hand-off and copy ports, filled by the
// bound probe ita_rep_probe and read by ita_rep_check: the bus tag of every hand-off in the
// order taken, and the copy count of every packet (the N of its first copy) in the order sent.
// Static members: one block per simulation.
class ita_rep_obs;
  static bit bound = 1'b0;  // the probe is bound into the design
  static ita_pkg::ita_pkt_tag_t tags[$];
  static int unsigned counts[$];
  static longint unsigned n_handoffs = 0;
  static longint unsigned n_copy_xfers = 0;
  static int unsigned left_in_packet = 0;  // copies of the current packet still to come
  static longint unsigned n_order_errors = 0;  // first flags out of place

  static function void handoff(ita_pkg::ita_pkt_tag_t tag);
    tags.push_back(tag);
    n_handoffs++;
  endfunction

  // The first copy carries N (0: the packet's one empty request); the other N - 1 follow it.
  static function void copy(bit first, int unsigned n);
    n_copy_xfers++;
    if (first) begin
      if (left_in_packet != 0) n_order_errors++;
      counts.push_back(n);
      left_in_packet = (n == 0) ? 0 : n - 1;
    end else if (left_in_packet == 0) begin
      n_order_errors++;
    end else begin
      left_in_packet--;
    end
  endfunction

  static function void clear();
    tags.delete();
    counts.delete();
    left_in_packet = 0;
  endfunction
endclass
