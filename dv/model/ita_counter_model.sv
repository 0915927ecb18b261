// ita_counter_model: the statistics counters of the specification (interfaces chapter,
// TBL_COUNTER layout) as the reference model counts them. Index = the table index of the
// counter; absent entries are zero. The update functions follow the event sources of the
// counter engine: rx (a frame entered the core bus), idrop (dropped before the bus), drop
// (dropped at the join, with its queue when one was chosen), enq, deq, tx. write_targets names
// the counters that a table write sets and their written values (statistics chapter, "Table
// writes"); each then holds its value plus the increments of its cycle and every later one.
class ita_counter_model;
  longint unsigned cnt[int unsigned];

  localparam int unsigned PORT_BASE = 32'h000;
  localparam int unsigned QUEUE_BASE = 32'h400;
  localparam int unsigned DROP_BASE = 32'h800;

  static function int unsigned port_idx(int unsigned p, int unsigned k);
    return PORT_BASE + p * 8 + k;
  endfunction
  static function int unsigned queue_idx(int unsigned q, int unsigned k);
    return QUEUE_BASE + q * 8 + k;
  endfunction
  static function int unsigned drop_idx(int unsigned r, int unsigned k);
    return DROP_BASE + r * 2 + k;
  endfunction

  function void add(int unsigned index, longint unsigned v);
    if (cnt.exists(index)) cnt[index] += v;
    else cnt[index] = v;
  endfunction

  function longint unsigned get(int unsigned index);
    return cnt.exists(index) ? cnt[index] : 0;
  endfunction

  function void clear();
    cnt.delete();
  endfunction

  function void rx(int unsigned p, int unsigned bytes);
    add(port_idx(p, 0), 1);
    add(port_idx(p, 1), bytes);
  endfunction

  function void idrop(int unsigned p, int unsigned reason, int unsigned bytes);
    add(port_idx(p, 4), 1);
    add(port_idx(p, 5), bytes);
    add(drop_idx(reason, 0), 1);
    add(drop_idx(reason, 1), bytes);
  endfunction

  function void drop(int unsigned p, int unsigned reason, int qid, int unsigned bytes);
    add(port_idx(p, 4), 1);
    add(port_idx(p, 5), bytes);
    add(drop_idx(reason, 0), 1);
    add(drop_idx(reason, 1), bytes);
    if (qid >= 0) begin
      add(queue_idx(qid, 4), 1);
      add(queue_idx(qid, 5), bytes);
    end
  endfunction

  function void enq(int unsigned qid, int unsigned bytes);
    add(queue_idx(qid, 0), 1);
    add(queue_idx(qid, 1), bytes);
  endfunction

  function void deq(int unsigned qid, int unsigned bytes);
    add(queue_idx(qid, 2), 1);
    add(queue_idx(qid, 3), bytes);
  endfunction

  function void tx(int unsigned p, int unsigned bytes);
    add(port_idx(p, 2), 1);
    add(port_idx(p, 3), bytes);
  endfunction

  // One statistics event as the counter engine takes it (statistics chapter, "Event-to-counter
  // map"), for the observability unit's freeze checks.
  function void stat_event(ita_obs_probe::evt_rec_t r);
    case (r.src)
      ita_obs_probe::EVT_RX: rx(r.e.port, r.e.bytes);
      ita_obs_probe::EVT_IDROP: idrop(r.e.port, r.e.reason, r.e.bytes);
      ita_obs_probe::EVT_DROP:
      drop(r.e.port, r.e.reason, r.e.has_qid ? int'(r.e.qid) : -1, r.e.bytes);
      ita_obs_probe::EVT_ENQ: enq(r.e.qid, r.e.bytes);
      ita_obs_probe::EVT_DEQ: deq(r.e.qid, r.e.bytes);
      default: tx(r.e.port, r.e.bytes);
    endcase
  endfunction

  // The counters that a TBL_COUNTER write of index sets and their written values: an even
  // index (a frame counter) the row's frame counter (wdata[63:0]) and byte counter
  // (wdata[127:64]), an odd index the byte counter alone (wdata[63:0]).
  static function void write_targets(int unsigned index, logic [127:0] wdata, ref int unsigned k[$],
                                     ref longint unsigned v[$]);
    k.delete();
    v.delete();
    k.push_back(index);
    v.push_back(wdata[63:0]);
    if (index % 2 == 0) begin
      k.push_back(index + 1);
      v.push_back(wdata[127:64]);
    end
  endfunction
endclass
