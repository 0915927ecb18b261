// ita_stats_tb_pkg: the reference model of the statistics counter testbench (ita_stats_tb),
// written from the statistics chapter ("Event-to-counter map", "Snapshot algorithm", "Table
// reads"), the register reference (TBL_COUNTER and TBL_SNAPSHOT index layout) and the
// observability chapter ("Latency histogram"): one 64-bit frame count and one 64-bit byte count
// per counter row, a row per port, queue or reason of each event source, and one per histogram
// bin of each queue; the snapshot copy of every row and its valid and busy state. It knows
// nothing of the banks' pipeline: it counts every event of a cycle in that cycle.
package ita_stats_tb_pkg;
  import ita_pkg::*;

  // Row groups of the model (one per event source and counter group, and the histogram).
  typedef enum int unsigned {
    G_RX        = 0,  // per port: received
    G_TX        = 1,  // per port: transmitted
    G_PORT_IDRP = 2,  // per port: dropped before the bus
    G_PORT_DROP = 3,  // per port: dropped at the join
    G_RSN_IDRP  = 4,  // per reason: before the bus
    G_RSN_DROP  = 5,  // per reason: at the join
    G_Q_ENQ     = 6,  // per queue: enqueued
    G_Q_DEQ     = 7,  // per queue: dequeued
    G_Q_DROP    = 8,  // per queue: dropped after the queue was chosen
    G_HIST      = 9   // per queue and bin: dequeued copies
  } ita_stats_group_e;
  localparam int unsigned NUM_GROUPS = 10;
  localparam int unsigned NUM_REASONS = 32;
  localparam int unsigned HIST_BINS = 8;
  localparam int unsigned HIST_SNAP_BIT = 12;

  // One table read as the register reference and the observability chapter decode it: the
  // status, and for TBL_OK the one or two rows whose sum it returns.
  typedef struct {
    ita_tbl_status_e status;
    bit              snapshot;
    bit              hist;      // TBL_HIST: rdata[63:0] copies, [127:64] bytes
    int unsigned     group_a;
    int unsigned     group_b;
    bit              has_b;
    bit              bytes;     // byte (1) or frame (0) counter (TBL_COUNTER, TBL_SNAPSHOT)
    int unsigned     row;
  } ita_stats_read_t;

  class ita_stats_ref;
    int unsigned na;
    int unsigned nq;
    int unsigned rows[NUM_GROUPS];
    longint unsigned frames[NUM_GROUPS][];
    longint unsigned bytes[NUM_GROUPS][];
    longint unsigned snap_frames[NUM_GROUPS][];
    longint unsigned snap_bytes[NUM_GROUPS][];
    bit busy;  // a snapshot is being copied (from the cycle after its go to its done)
    bit valid;  // a snapshot has completed since the core reset
    int unsigned snapshots;  // snapshots taken (go accepted)

    function new(int unsigned num_all_ports, int unsigned num_queues);
      na = num_all_ports;
      nq = num_queues;
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        if (g <= G_PORT_DROP) rows[g] = na;
        else if (g <= G_RSN_DROP) rows[g] = NUM_REASONS;
        else if (g == G_HIST) rows[g] = nq * HIST_BINS;
        else rows[g] = nq;
        frames[g]      = new[rows[g]];
        bytes[g]       = new[rows[g]];
        snap_frames[g] = new[rows[g]];
        snap_bytes[g]  = new[rows[g]];
      end
      core_reset();
    endfunction

    // After the core reset every counter is zero and no snapshot has completed; the snapshot
    // memory's old content is not visible (reads return zero until a snapshot completes).
    function void core_reset();
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        for (int unsigned r = 0; r < rows[g]; r++) begin
          frames[g][r]      = 0;
          bytes[g][r]       = 0;
          snap_frames[g][r] = 0;
          snap_bytes[g][r]  = 0;
        end
      end
      busy  = 1'b0;
      valid = 1'b0;
    endfunction

    function void count(int unsigned g, int unsigned row, int unsigned len);
      frames[g][row] += 1;
      bytes[g][row] += longint'(len);
    endfunction

    // One event of a source, per the event-to-counter map.
    function void event_rx(ita_stat_evt_t e);
      count(G_RX, e.port, e.bytes);
    endfunction

    function void event_tx(ita_stat_evt_t e);
      count(G_TX, e.port, e.bytes);
    endfunction

    function void event_idrop(ita_stat_evt_t e);
      count(G_PORT_IDRP, e.port, e.bytes);
      count(G_RSN_IDRP, e.reason, e.bytes);
    endfunction

    function void event_drop(ita_stat_evt_t e);
      count(G_PORT_DROP, e.port, e.bytes);
      count(G_RSN_DROP, e.reason, e.bytes);
      if (e.has_qid) count(G_Q_DROP, e.qid, e.bytes);
    endfunction

    function void event_enq(ita_stat_evt_t e);
      count(G_Q_ENQ, e.qid, e.bytes);
    endfunction

    function void event_deq(ita_stat_evt_t e);
      count(G_Q_DEQ, e.qid, e.bytes);
    endfunction

    // Bin of a queueing delay d (core cycles): 0 below the base, else
    // min(7, 1 + ((d - base) >> shift)); shifts above 23 act as 23.
    static function int unsigned hist_bin(int unsigned d, int unsigned base, int unsigned shift);
      int unsigned s;
      int unsigned k;
      s = (shift > 23) ? 23 : shift;
      if (d < base) return 0;
      k = 1 + ((d - base) >> s);
      return (k > 7) ? 7 : k;
    endfunction

    function void event_hist(int unsigned qid, int unsigned bin, int unsigned len);
      count(G_HIST, qid * HIST_BINS + bin, len);
    endfunction

    // A snapshot go that is not ignored: the snapshot holds every row as of this point; with
    // clear the live rows restart from zero.
    function void snapshot(bit clear);
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        for (int unsigned r = 0; r < rows[g]; r++) begin
          snap_frames[g][r] = frames[g][r];
          snap_bytes[g][r]  = bytes[g][r];
          if (clear) begin
            frames[g][r] = 0;
            bytes[g][r]  = 0;
          end
        end
      end
      busy = 1'b1;
      snapshots++;
    endfunction

    function longint unsigned value(int unsigned g, int unsigned row, bit sel_bytes, bit snap);
      if (snap) return !valid ? 0 : (sel_bytes ? snap_bytes[g][row] : snap_frames[g][row]);
      return sel_bytes ? bytes[g][row] : frames[g][row];
    endfunction

    // Decode of a TBL_COUNTER or TBL_SNAPSHOT request (register reference).
    function ita_stats_read_t decode_counter(bit snap, ita_tbl_op_e op, int unsigned index);
      ita_stats_read_t d;
      int unsigned     region;
      int unsigned     entity;
      int unsigned     k;
      d = '{
          status: TBL_OK,
          snapshot: snap,
          hist: 1'b0,
          group_a: 0,
          group_b: 0,
          has_b: 1'b0,
          bytes: 1'b0,
          row: 0
      };
      region = (index >> 10) & 3;
      entity = (index >> 3) & 127;
      k = index & 7;
      // TBL_COUNTER takes READ and WRITE, TBL_SNAPSHOT READ only.
      if (!(op == TBL_OP_READ || (op == TBL_OP_WRITE && !snap))) begin
        d.status = TBL_ERR_OP;
        return d;
      end
      if ((index >> 12) != 0 || region == 3) begin
        d.status = TBL_ERR_RANGE;
        return d;
      end
      if (region == 2) begin
        if (((index >> 6) & 15) != 0) d.status = TBL_ERR_RANGE;
        d.group_a = G_RSN_IDRP;
        d.group_b = G_RSN_DROP;
        d.has_b   = 1'b1;
        d.bytes   = index & 1;
        d.row     = (index >> 1) & 31;
      end else begin
        if (k >= 6 || entity >= ((region == 0) ? na : nq)) d.status = TBL_ERR_RANGE;
        d.bytes = k & 1;
        d.row   = entity;
        if (region == 0) begin
          d.group_a = (k < 2) ? G_RX : (k < 4) ? G_TX : G_PORT_IDRP;
          d.group_b = G_PORT_DROP;
          d.has_b   = (k >= 4);
        end else begin
          d.group_a = (k < 2) ? G_Q_ENQ : (k < 4) ? G_Q_DEQ : G_Q_DROP;
        end
      end
      if (d.status == TBL_OK && snap && busy) d.status = TBL_ERR_BUSY;
      return d;
    endfunction

    // Decode of a TBL_HIST request (observability chapter).
    function ita_stats_read_t decode_hist(ita_tbl_op_e op, int unsigned index);
      ita_stats_read_t d;
      d = '{
          status: TBL_OK,
          snapshot: (index >> HIST_SNAP_BIT) & 1,
          hist: 1'b1,
          group_a: G_HIST,
          group_b: G_HIST,
          has_b: 1'b0,
          bytes: 1'b0,
          row: index & 1023
      };
      // A live bin takes READ and WRITE, a snapshot bin READ only.
      if (!(op == TBL_OP_READ || (op == TBL_OP_WRITE && !d.snapshot))) d.status = TBL_ERR_OP;
      else if ((index & ~((1 << HIST_SNAP_BIT) | 1023)) != 0 || d.row >= nq * HIST_BINS)
        d.status = TBL_ERR_RANGE;
      else if (d.snapshot && busy) d.status = TBL_ERR_BUSY;
      return d;
    endfunction
  endclass
endpackage
