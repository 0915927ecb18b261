// ita_stats_tb: unit testbench of the statistics counter engine (ita_stats_counters, with its
// nine ita_stats_bank banks) and the latency histogram's bank (ita_obs_hist), connected as the
// observability unit connects them, written from the statistics chapter, the register
// reference (TBL_COUNTER, TBL_SNAPSHOT) and the observability chapter ("Latency histogram").
// The bench drives the six event sources and the dequeue responses at up to one event per
// source per cycle: one row every cycle, every 2nd, 3rd, 4th or 5th cycle or at random gaps,
// with the cycles between idle or on other rows; random traffic on a few hot rows; live and
// snapshot table reads, live counter and bin writes (rows, byte counters alone, two-bank
// counters, zero), snapshots with and without clear (back to back, and a go while busy, which
// is ignored), core resets under traffic; 2,047-byte events past the 32-bit carry (+carry=1).
// Reference: ita_stats_ref (one 64-bit frame and byte count per row). Checks: every table
// response (tag, index, status, data; one per request, zero outside the pulse); a live read
// equals the row's value in some cycle between its request and its response (a two-bank
// counter: the sum of one such value of each bank); a write's answer equals the written value
// plus the increment of the events of the cycle nine cycles before it, the reference then goes
// on from there; a snapshot read equals the rows as of the accepted go; TBL_ERR_BUSY during
// the copy; o_snap_busy from the go to o_snap_done; latency of the reads.
// Configuration: parameter CONFIG_SEL (0 Edge-switch, 1 Lab-min). Plusargs: +test_name=<name>,
// +carry=1 (the byte-counter carry phase).
module ita_stats_tb #(
    parameter int unsigned CONFIG_SEL = 1
);
  import ita_pkg::*;
  import ita_obs_pkg::ita_hist_cfg_t;
  import ita_obs_pkg::HIST_SHIFT_W;
  import ita_obs_pkg::HIST_BASE_RESET;
  import ita_obs_pkg::HIST_SHIFT_RESET;
  import ita_ub_pkg::*;
  import ita_stats_tb_pkg::*;

  localparam ita_cfg_t CFG = ita_cfg_get(ita_config_e'(CONFIG_SEL));
  localparam int unsigned NA = ita_num_all_ports(CFG);
  localparam int unsigned NQ = ita_num_queues(CFG);
  localparam int unsigned NUM_SRC = 6;
  localparam int unsigned S_RX = 0;
  localparam int unsigned S_IDROP = 1;
  localparam int unsigned S_DROP = 2;
  localparam int unsigned S_ENQ = 3;
  localparam int unsigned S_DEQ = 4;
  localparam int unsigned S_TX = 5;
  localparam int unsigned RSP_LIMIT = 5000;  // core cycles from a request to its response
  localparam int unsigned SNAP_LIMIT = 50000;  // core cycles from a go to o_snap_done
  localparam int unsigned IDLE_LIVE_LATENCY = 16;  // bound of a live read of an idle bank
  localparam int unsigned SNAP_RD_LATENCY = 12;  // bound of a snapshot read

  typedef enum int unsigned {
    T_OFF,
    T_PATTERN,  // one key every pat_gap cycles (0: random gaps of 1 to 5), others between
    T_RANDOM,   // rate_pct per source, hot keys hot_pct of the time
    T_CARRY     // every source on key 0, 2047 bytes, every cycle
  } ita_traffic_e;

  // ------------------------------------------------------------------------------------------
  // Signals and the design
  // ------------------------------------------------------------------------------------------

  logic           clk;
  logic           rst_n;
  ita_stat_evt_t  ev             [NUM_SRC];
  logic           snap_go;
  logic           snap_clear;
  logic           snap_done;
  logic           snap_epoch;
  logic           snap_clr;
  logic           copy_start;
  logic           hist_copy_done;
  logic           snap_busy;
  logic           snap_valid;
  ita_tbl_req_t   tbl_req;
  ita_tbl_rsp_t   rsp_stats;
  ita_tbl_rsp_t   rsp_hist;
  ita_tbl_rsp_t   rsp;
  logic           deq_valid;
  ita_deq_desc_t  deq;
  ita_timestamp_t now;
  // The age verdict of the dequeues (ita_obs_age in the unit: two cycles after the response),
  // random here: an aged dequeue counts in bin 7 whatever its delay.
  bit             aged_now;
  bit             aged_d         [      2];
  ita_hist_cfg_t  hist_cfg;
  logic           freeze;

  ita_ub_clock #(.HALF_PS(800)) u_clk (.o_clk(clk));

  ita_stats_counters #(
      .CFG(CFG)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_evt_rx    (ev[S_RX]),
      .i_evt_idrop (ev[S_IDROP]),
      .i_evt_drop  (ev[S_DROP]),
      .i_evt_enq   (ev[S_ENQ]),
      .i_evt_deq   (ev[S_DEQ]),
      .i_evt_tx    (ev[S_TX]),
      .i_snap_go   (snap_go),
      .i_snap_clear(snap_clear),
      .o_snap_done (snap_done),
      .o_snap_epoch(snap_epoch),
      .o_snap_clr  (snap_clr),
      .o_copy_start(copy_start),
      .i_copy_done (hist_copy_done),
      .o_snap_busy (snap_busy),
      .o_snap_valid(snap_valid),
      .i_tbl_req   (tbl_req),
      .o_tbl_rsp   (rsp_stats)
  );

  ita_obs_hist #(
      .CFG(CFG)
  ) u_hist (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_deq_valid (deq_valid),
      .i_deq       (deq),
      .i_now       (now),
      .i_aged_valid(1'b1),
      .i_aged      (aged_d[1]),
      .i_cfg       (hist_cfg),
      .i_freeze    (freeze),
      .i_epoch     (snap_epoch),
      .i_clear     (snap_clr),
      .i_copy_start(copy_start),
      .o_copy_done (hist_copy_done),
      .i_snap_busy (snap_busy),
      .i_snap_valid(snap_valid),
      .i_tbl_req   (tbl_req),
      .o_tbl_rsp   (rsp_hist)
  );

  // The top level ORs the units' responses.
  assign rsp = rsp_stats | rsp_hist;

  ita_stats_ref    model;
  longint unsigned cycle = 0;

  function automatic void fail(string msg);
    ita_ub::fail($sformatf("cycle %0d: %s", cycle, msg));
  endfunction

  // ------------------------------------------------------------------------------------------
  // Traffic (driven at the falling edge; the model takes it at the rising edge)
  // ------------------------------------------------------------------------------------------

  ita_traffic_e    tmode = T_OFF;
  int unsigned     pat_gap = 1;
  bit              pat_fill = 1'b0;
  int unsigned     pat_key = 0;
  int unsigned     pat_delay = 0;
  int unsigned     pat_next = 0;  // cycles to the next event on the key
  int unsigned     pat_left = 0;  // events on the key still to send; the pattern then stops
  int unsigned     rate_pct = 50;
  int unsigned     hot_pct = 70;
  int unsigned     hot_key                                                                  [3];
  int unsigned     freeze_pct = 0;
  longint unsigned events = 0;  // events presented (sources and dequeues)

  // Frame length: mostly 60 to 1522 bytes, sometimes any value of the 11-bit field.
  function automatic int unsigned rand_len();
    return ($urandom_range(0, 4) == 0) ? $urandom_range(0, 2047) : $urandom_range(60, 1522);
  endfunction

  // An event of source s on the rows of key (port key mod NA, queue key mod NQ, reason key mod
  // 32); the fields the source does not use are random.
  function automatic ita_stat_evt_t make_evt(int unsigned s, int unsigned key, int unsigned len,
                                             bit rand_qid);
    ita_stat_evt_t e;
    e.valid   = 1'b1;
    e.port    = ita_port_t'($urandom_range(0, NA - 1));
    e.qid     = ita_qid_t'($urandom_range(0, NQ - 1));
    e.has_qid = 1'($urandom);
    e.reason  = ita_drop_reason_e'($urandom_range(0, 31));
    e.bytes   = STAT_BYTES_W'(len);
    if (s inside {S_RX, S_TX, S_IDROP, S_DROP}) e.port = ita_port_t'(key % NA);
    if (s inside {S_IDROP, S_DROP}) e.reason = ita_drop_reason_e'(key % 32);
    if (s inside {S_DROP, S_ENQ, S_DEQ}) e.qid = ita_qid_t'(key % NQ);
    if (s == S_DROP && !rand_qid) e.has_qid = 1'b1;
    return e;
  endfunction

  // A key other than k on every row (ports, queues and reasons all differ).
  function automatic int unsigned other_key(int unsigned k);
    return k + 1 + $urandom_range(0, NA - 2);
  endfunction

  // A queueing delay in a bin of the current HIST_CFG chosen from key.
  function automatic int unsigned delay_for(int unsigned key);
    int unsigned b;
    int unsigned s;
    int unsigned bin;
    b   = hist_cfg.base;
    s   = (hist_cfg.shift > 23) ? 23 : hist_cfg.shift;
    bin = key % 8;
    if (bin == 0) return (b == 0) ? 0 : $urandom_range(0, b - 1);
    if (s > 16) return b + $urandom_range(0, 1000);
    if (bin == 7) return b + 6 * (1 << s) + $urandom_range(0, 3000);
    return b + (bin - 1) * (1 << s) + $urandom_range(0, (1 << s) - 1);
  endfunction

  function automatic ita_deq_desc_t make_deq(int unsigned key, int unsigned delay);
    ita_deq_desc_t d;
    d           = ita_deq_desc_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    d.qid       = ita_qid_t'(key % NQ);
    d.frame_len = ita_len_t'(rand_len());
    d.timestamp = ita_timestamp_t'(now - ita_timestamp_t'(delay));
    return d;
  endfunction

  function automatic int unsigned hot();
    return ($urandom_range(0, 99) < hot_pct) ? hot_key[$urandom_range(0, 2)] :
        $urandom_range(0, 255);
  endfunction

  initial begin
    for (int s = 0; s < NUM_SRC; s++) ev[s] = '0;
    deq_valid = 1'b0;
    deq       = '0;
    now       = ita_timestamp_t'($urandom);
    freeze    = 1'b0;
    aged_now  = 1'b0;
    aged_d    = '{1'b0, 1'b0};
    forever begin
      @(negedge clk);
      now = now + 1'b1;
      for (int s = 0; s < NUM_SRC; s++) ev[s] = '0;
      aged_d[1] = aged_d[0];
      aged_d[0] = deq_valid && aged_now;
      aged_now  = ($urandom_range(0, 99) < 10);
      deq_valid = 1'b0;
      freeze    = 1'b0;
      unique case (tmode)
        T_PATTERN: begin
          if (pat_left == 0) begin
            tmode = T_OFF;
          end else if (pat_next == 0) begin
            pat_left--;
            for (int s = 0; s < NUM_SRC; s++) ev[s] = make_evt(s, pat_key, rand_len(), 1'b0);
            deq_valid = 1'b1;
            deq       = make_deq(pat_key, pat_delay);
            pat_next  = (pat_gap == 0) ? $urandom_range(0, 4) : pat_gap - 1;
          end else begin
            pat_next--;
            if (pat_fill) begin
              for (int s = 0; s < NUM_SRC; s++) begin
                if ($urandom_range(0, 3) != 0) begin
                  ev[s] = make_evt(s, other_key(pat_key), rand_len(), 1'b0);
                end
              end
              deq_valid = 1'b1;
              deq       = make_deq(other_key(pat_key), pat_delay);
            end
          end
        end
        T_RANDOM: begin
          for (int s = 0; s < NUM_SRC; s++) begin
            if ($urandom_range(0, 99) < rate_pct) ev[s] = make_evt(s, hot(), rand_len(), 1'b1);
          end
          if ($urandom_range(0, 99) < rate_pct) begin
            int unsigned k;
            k         = hot();
            deq_valid = 1'b1;
            deq       = make_deq(k, delay_for(k));
          end
          freeze = ($urandom_range(0, 99) < freeze_pct);
        end
        T_CARRY: begin
          for (int s = 0; s < NUM_SRC; s++) ev[s] = make_evt(s, 0, 2047, 1'b0);
          deq_valid     = 1'b1;
          deq           = make_deq(0, 0);
          deq.frame_len = ita_len_t'(2047);
        end
        default: ;
      endcase
      for (int s = 0; s < NUM_SRC; s++) events += ev[s].valid;
      events += deq_valid;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Snapshot go (its own driver; a go never starts while a snapshot read is outstanding)
  // ------------------------------------------------------------------------------------------

  int unsigned go_pm = 0;  // random go per mille of the cycles
  int unsigned clear_pct = 50;
  int unsigned go_force = 0;  // directed gos still to send
  bit          go_force_clear = 1'b0;
  bit          snap_rd_hold = 1'b0;  // a snapshot read is about to start or outstanding
  bit          go_at_done = 1'b0;  // one go in the cycle of the next o_snap_done

  initial begin
    snap_go    = 1'b0;
    snap_clear = 1'b0;
    forever begin
      @(negedge clk);
      snap_go    = 1'b0;
      snap_clear = 1'($urandom);  // only sampled with go
      if (!snap_rd_hold && rst_n) begin
        if (go_at_done && snap_done) begin
          snap_go    = 1'b1;
          snap_clear = 1'b0;
          go_at_done = 1'b0;
        end else if (go_force != 0) begin
          snap_go    = 1'b1;
          snap_clear = go_force_clear;
          go_force--;
        end else if ($urandom_range(0, 999) < go_pm) begin
          snap_go    = 1'b1;
          snap_clear = ($urandom_range(0, 99) < clear_pct);
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Model: every cycle's inputs at the rising edge; the outputs seen at the falling edge
  // ------------------------------------------------------------------------------------------

  logic done_obs = 1'b0;
  logic busy_obs = 1'b0;
  bit started = 1'b0;  // a core reset has been applied
  int unsigned busy_cycles = 0;
  int unsigned hist_qid_d[2];  // dequeues two cycles old (the binning pipeline)
  int unsigned hist_bin_d[2];
  int unsigned hist_len_d[2];
  bit hist_v_d[2];
  // The live read in flight: the values its rows took since its request ({bytes, frames}).
  bit win_on = 1'b0;
  ita_stats_read_t win_rd;
  logic [127:0] win_a[$];
  logic [127:0] win_b[$];
  // The write in flight: its rows' values before and after the inputs of every cycle since its
  // request, by the cycle counter of the rising edge that takes the inputs.
  bit wr_on = 1'b0;
  ita_stats_read_t wr_d;
  logic [127:0] wr_before_a[longint unsigned];
  logic [127:0] wr_after_a[longint unsigned];
  logic [127:0] wr_before_b[longint unsigned];
  logic [127:0] wr_after_b[longint unsigned];
  int unsigned req_count = 0;  // requests presented
  int unsigned rsp_count = 0;  // responses seen
  int unsigned snaps_done = 0;

  always @(negedge clk) begin
    done_obs <= snap_done;
    busy_obs <= snap_busy;
    if (started && !rsp.valid && rsp != '0)
      fail("table response fields not zero outside the pulse");
    if (started && rsp.valid) begin
      rsp_count++;
      if (rsp_count > req_count) fail("table response without a request");
    end
    if (rsp_stats.valid && rsp_hist.valid) fail("two units answered one request");
  end

  function automatic logic [127:0] row_value(int unsigned g, int unsigned row);
    return {model.bytes[g][row], model.frames[g][row]};
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    // The outputs of the cycle before: the end of a snapshot, the busy flag.
    if (started) begin
      if (done_obs) begin
        if (!model.busy) fail("o_snap_done without a snapshot in progress");
        model.busy  = 1'b0;
        model.valid = 1'b1;
        snaps_done++;
      end
      if (busy_obs !== model.busy) begin
        fail($sformatf("o_snap_busy %0b, expected %0b", busy_obs, model.busy));
      end
    end
    busy_cycles = model.busy ? busy_cycles + 1 : 0;
    if (busy_cycles == SNAP_LIMIT) fail("snapshot not done within the limit");
    // The inputs of the cycle before.
    if (!rst_n) begin
      model.core_reset();
      hist_v_d = '{1'b0, 1'b0};
      started  = 1'b1;
    end else if (started) begin
      if (wr_on) begin
        wr_before_a[cycle] = row_value(wr_d.group_a, wr_d.row);
        wr_before_b[cycle] = wr_d.has_b ? row_value(wr_d.group_b, wr_d.row) : '0;
      end
      if (snap_go && !model.busy) model.snapshot(snap_clear);
      if (ev[S_RX].valid) model.event_rx(ev[S_RX]);
      if (ev[S_TX].valid) model.event_tx(ev[S_TX]);
      if (ev[S_IDROP].valid) model.event_idrop(ev[S_IDROP]);
      if (ev[S_DROP].valid) model.event_drop(ev[S_DROP]);
      if (ev[S_ENQ].valid) model.event_enq(ev[S_ENQ]);
      if (ev[S_DEQ].valid) model.event_deq(ev[S_DEQ]);
      // A dequeue reaches the histogram's bank two cycles after a counter event of the same
      // cycle (observability chapter, "Latency histogram": its snapshot point).
      if (hist_v_d[1]) model.event_hist(hist_qid_d[1], hist_bin_d[1], hist_len_d[1]);
      hist_v_d[1] = hist_v_d[0];
      hist_qid_d[1] = hist_qid_d[0];
      hist_bin_d[1] = hist_bin_d[0];
      hist_len_d[1] = hist_len_d[0];
      hist_v_d[0] = deq_valid && !freeze;
      hist_qid_d[0] = deq.qid;
      hist_bin_d[0] = aged_now ? 7 : ita_stats_ref::hist_bin(
          int'(ita_timestamp_t'(now - deq.timestamp)), hist_cfg.base, hist_cfg.shift);
      hist_len_d[0] = deq.frame_len;
      if (wr_on) begin
        wr_after_a[cycle] = row_value(wr_d.group_a, wr_d.row);
        wr_after_b[cycle] = wr_d.has_b ? row_value(wr_d.group_b, wr_d.row) : '0;
      end
    end
    if (win_on) begin
      if (row_value(win_rd.group_a, win_rd.row) != win_a[$]) begin
        win_a.push_back(row_value(win_rd.group_a, win_rd.row));
      end
      if (win_rd.has_b && row_value(win_rd.group_b, win_rd.row) != win_b[$]) begin
        win_b.push_back(row_value(win_rd.group_b, win_rd.row));
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Table reads
  // ------------------------------------------------------------------------------------------

  logic        [TBL_TAG_W-1:0] tag = '0;
  int unsigned                 reads = 0;
  int unsigned                 reads_exact = 0;  // live reads whose window held one value
  int unsigned                 reads_snap = 0;
  int unsigned                 reads_busy = 0;
  int unsigned                 reads_err = 0;
  int unsigned                 lat_live_min = '1;
  int unsigned                 lat_live_max = 0;
  int unsigned                 lat_snap_max = 0;

  function automatic longint unsigned pick(logic [127:0] v, bit sel_bytes);
    return sel_bytes ? v[127:64] : v[63:0];
  endfunction

  // Table reads are queued to one agent process (tbl_agent), which runs them one at a time;
  // tbl_read returns when its read has been answered and checked.
  typedef struct {
    ita_table_e  table_id;
    ita_tbl_op_e op;
    int unsigned index;
  } ita_read_req_t;
  ita_read_req_t rd_queue      [$];
  int unsigned   rd_issued = 0;
  int unsigned   rd_done = 0;

  task automatic tbl_read(ita_table_e table_id, ita_tbl_op_e op, int unsigned index);
    int unsigned mine;
    rd_queue.push_back('{table_id: table_id, op: op, index: index});
    rd_issued++;
    mine = rd_issued;
    while (rd_done < mine) @(negedge clk);
  endtask

  initial begin : tbl_agent
    ita_read_req_t r;
    tbl_req = '0;
    forever begin
      while (rd_queue.size() == 0) @(negedge clk);
      r = rd_queue.pop_front();
      tbl_access(r.table_id, r.op, r.index);
      @(negedge clk);  // the next request one cycle after the response at the earliest
      rd_done++;
    end
  end

  // One access on the table bus; the response is checked against the model.
  task automatic tbl_access(ita_table_e table_id, ita_tbl_op_e op, int unsigned index);
    ita_stats_read_t         d;
    bit                      owned;
    bit                      snap_kind;
    bit                      busy_at_req;
    bit                      idle_bank;
    int unsigned             waited;
    longint unsigned         evts_at_req;
    logic            [127:0] wdata;
    owned = table_id inside {TBL_COUNTER, TBL_SNAPSHOT, TBL_HIST};
    snap_kind = (table_id == TBL_SNAPSHOT)
             || (table_id == TBL_HIST && ((index >> HIST_SNAP_BIT) & 1));
    // No go from the next cycle on, until the response: a snapshot read must not see the copy
    // start, and a write is modelled in its cycle with no snapshot point after it.
    if (snap_kind || op == TBL_OP_WRITE) begin
      snap_rd_hold = 1'b1;
      @(negedge clk);
    end
    if (table_id == TBL_HIST) d = model.decode_hist(op, index);
    else d = model.decode_counter(table_id == TBL_SNAPSHOT, op, index);
    busy_at_req = model.busy;
    if (owned && d.status == TBL_OK && op == TBL_OP_WRITE) begin
      wr_d = d;
      wr_before_a.delete();
      wr_after_a.delete();
      wr_before_b.delete();
      wr_after_b.delete();
      wr_on = 1'b1;
    end else if (owned && d.status == TBL_OK && !d.snapshot) begin
      win_rd = d;
      win_a.delete();
      win_b.delete();
      win_a.push_back(row_value(d.group_a, d.row));
      if (d.has_b) win_b.push_back(row_value(d.group_b, d.row));
      win_on = 1'b1;
    end
    evts_at_req      = events;
    tag              = tag + 1'b1;
    tbl_req          = '0;
    tbl_req.valid    = 1'b1;
    tbl_req.tag      = tag;
    tbl_req.table_id = table_id;
    tbl_req.op       = op;
    tbl_req.index    = TBL_INDEX_W'(index);
    tbl_req.wdata    = {$urandom, $urandom, $urandom, $urandom};
    if ($urandom_range(0, 3) == 0) tbl_req.wdata = '0;
    wdata = tbl_req.wdata;
    req_count++;
    @(negedge clk);
    tbl_req       = ita_tbl_req_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    tbl_req.valid = 1'b0;
    waited        = 1;
    while (!rsp.valid && waited < (owned ? RSP_LIMIT : 40)) begin
      @(negedge clk);
      waited++;
    end
    win_on       = 1'b0;
    wr_on        = 1'b0;
    snap_rd_hold = 1'b0;
    reads++;
    if (!owned) begin
      if (rsp.valid) fail($sformatf("a response to table %0d, which no unit here owns", table_id));
      return;
    end
    if (!rsp.valid) begin
      ita_ub::finish_fail(
          $sformatf(
          "no response to table %0d index 0x%0h within %0d cycles", table_id, index, RSP_LIMIT));
    end
    if (rsp.tag != tag || rsp.index != TBL_INDEX_W'(index)) begin
      fail($sformatf(
           "table %0d index 0x%0h: response tag %0d index 0x%0h, expected %0d",
           table_id,
           index,
           rsp.tag,
           rsp.index,
           tag
           ));
    end
    if (table_id == TBL_HIST ? !rsp_hist.valid : !rsp_stats.valid) begin
      fail($sformatf("table %0d answered by the wrong unit", table_id));
    end
    // A snapshot read that found the copy running at its request and its end in between may
    // see either side of the end.
    if (d.snapshot && busy_at_req && !model.busy && rsp.status == TBL_OK) d.status = TBL_OK;
    if (rsp.status != d.status) begin
      fail($sformatf(
           "table %0d index 0x%0h: status %s, expected %s",
           table_id,
           index,
           rsp.status.name(),
           d.status.name()
           ));
      return;
    end
    if (d.status != TBL_OK) begin
      if (rsp.rdata != '0)
        fail($sformatf("table %0d index 0x%0h: data with an error status", table_id, index));
      if (d.status == TBL_ERR_BUSY) reads_busy++;
      else reads_err++;
      return;
    end
    if (op == TBL_OP_WRITE) begin
      check_write(d, wdata, rsp.rdata, waited);
      return;
    end
    if (d.snapshot) begin
      logic [127:0] exp;
      reads_snap++;
      lat_snap_max = (waited > lat_snap_max) ? waited : lat_snap_max;
      if (waited > SNAP_RD_LATENCY) fail($sformatf("snapshot read took %0d cycles", waited));
      if (d.hist) begin
        exp = model.valid ? {model.snap_bytes[G_HIST][d.row], model.snap_frames[G_HIST][d.row]}
                          : '0;
        if (rsp.rdata != exp) begin
          fail($sformatf(
               "TBL_HIST snapshot bin %0d: 0x%0h, expected 0x%0h%s",
               d.row,
               rsp.rdata,
               exp,
               model.valid ? "" : " (no snapshot since the reset)"
               ));
        end
      end else begin
        longint unsigned v;
        v = model.value(d.group_a, d.row, d.bytes, 1'b1);
        if (d.has_b) v += model.value(d.group_b, d.row, d.bytes, 1'b1);
        if (rsp.rdata[63:0] != v) begin
          fail($sformatf(
               "TBL_SNAPSHOT 0x%0h: %0d, expected %0d%s",
               index,
               rsp.rdata[63:0],
               v,
               model.valid ? "" : " (no snapshot since the reset)"
               ));
        end
        // A frame counter's read returns the row: the byte counter in bits 127:64.
        v = 0;
        if (!d.bytes) begin
          v = model.value(d.group_a, d.row, 1'b1, 1'b1);
          if (d.has_b) v += model.value(d.group_b, d.row, 1'b1, 1'b1);
        end
        if (rsp.rdata[127:64] != v) begin
          fail($sformatf(
               "TBL_SNAPSHOT 0x%0h: row bits 127:64 %0d, expected %0d", index, rsp.rdata[127:64], v
               ));
        end
      end
      return;
    end
    // Live: one of the values the rows took between the request and the response.
    idle_bank = (events == evts_at_req);
    if (idle_bank) begin
      lat_live_min = (waited < lat_live_min) ? waited : lat_live_min;
      lat_live_max = (waited > lat_live_max) ? waited : lat_live_max;
      if (waited > IDLE_LIVE_LATENCY) fail($sformatf("idle live read took %0d cycles", waited));
    end
    if (win_a.size() == 1 && win_b.size() <= 1) reads_exact++;
    begin
      bit ok;
      ok = 1'b0;
      if (d.hist) begin
        foreach (win_a[i]) if (rsp.rdata == win_a[i]) ok = 1'b1;
      end else if (!d.has_b) begin
        // The counter and, for a frame counter, the row's byte counter from the same read.
        foreach (win_a[i]) begin
          if (rsp.rdata[63:0] == pick(
                  win_a[i], d.bytes
              ) && rsp.rdata[127:64] == (d.bytes ? 64'h0 : pick(
                  win_a[i], 1'b1
              )))
            ok = 1'b1;
        end
      end else begin
        foreach (win_a[i]) begin
          foreach (win_b[j]) begin
            if (rsp.rdata[63:0] == pick(
                    win_a[i], d.bytes
                ) + pick(
                    win_b[j], d.bytes
                ) && rsp.rdata[127:64] == (d.bytes ? 64'h0 : pick(
                    win_a[i], 1'b1
                ) + pick(
                    win_b[j], 1'b1
                )))
              ok = 1'b1;
          end
        end
      end
      if (!ok) begin
        logic [127:0] exp_row;
        // The expected row: the counter, and for a frame counter the row's byte counter.
        exp_row = win_a[0];
        if (!d.hist) begin
          exp_row[63:0] = pick(win_a[0], d.bytes) + (d.has_b ? pick(win_b[0], d.bytes) : 0);
          exp_row[127:64] = d.bytes ? 64'h0 :
              pick(win_a[0], 1'b1) + (d.has_b ? pick(win_b[0], 1'b1) : 0);
        end
        fail($sformatf(
             "%s 0x%0h (group %0d row %0d): 0x%032h, expected %0s0x%032h%s",
             table_id.name(),
             index,
             d.group_a,
             d.row,
             rsp.rdata,
             (win_a.size() > 1 || win_b.size() > 1) ? "between " : "",
             exp_row,
             (win_a.size() > 1 || win_b.size() > 1) ? " and later values" : ""
             ));
      end
    end
  endtask

  // A write's answer and its effect on the model (statistics chapter, "Table writes";
  // observability chapter, "Latency histogram"): it took the inputs of cycle c, nine cycles before
  // its answer (a dequeue reaches the model's bin two cycles after its cycle), overwrote every
  // earlier event, set the written counters (of the first bank; the second bank of a two-bank
  // counter to zero) and the increments of c and later follow.
  int unsigned writes = 0;
  int unsigned writes_met = 0;  // an increment in the write's own cycle
  int unsigned writes_met_two = 0;  // the same for a two-bank counter

  function automatic logic [127:0] row_add(logic [127:0] a, logic [127:0] b);
    return {a[127:64] + b[127:64], a[63:0] + b[63:0]};
  endfunction

  function automatic logic [127:0] row_sub(logic [127:0] a, logic [127:0] b);
    return {a[127:64] - b[127:64], a[63:0] - b[63:0]};
  endfunction

  task automatic check_write(ita_stats_read_t d, logic [127:0] wdata, logic [127:0] rdata,
                             int unsigned waited);
    longint unsigned         k;
    logic            [127:0] w;  // the first bank's row as written ({bytes, frames})
    logic            [127:0] inc_a;
    logic            [127:0] inc_b;
    logic            [127:0] at_a;
    logic            [127:0] at_b;
    logic            [127:0] exp;
    logic            [127:0] new_a;
    logic            [127:0] new_b;
    bit                      set_f;
    writes++;
    k = cycle - 9 + (d.hist ? 2 : 0);
    if (!wr_before_a.exists(k) || !wr_after_a.exists(k)) begin
      fail($sformatf(
           "write of group %0d row %0d answered %0d cycles after its request",
           d.group_a,
           d.row,
           waited
           ));
      return;
    end
    set_f = d.hist || !d.bytes;
    w     = d.hist ? wdata : {d.bytes ? wdata[63:0] : wdata[127:64], wdata[63:0]};
    inc_a = row_sub(wr_after_a[k], wr_before_a[k]);
    inc_b = row_sub(wr_after_b[k], wr_before_b[k]);
    at_a  = row_add(w, inc_a);
    at_b  = inc_b;
    if (!set_f) begin
      at_a[63:0] = wr_after_a[k][63:0];
      at_b[63:0] = wr_after_b[k][63:0];
    end
    if (d.hist) begin
      exp = at_a;
    end else begin
      exp[63:0]   = pick(at_a, d.bytes) + (d.has_b ? pick(at_b, d.bytes) : 64'h0);
      exp[127:64] = d.bytes ? 64'h0 : at_a[127:64] + (d.has_b ? at_b[127:64] : 64'h0);
    end
    if (inc_a != '0 || inc_b != '0) begin
      writes_met++;
      if (d.has_b) writes_met_two++;
    end
    if (rdata != exp) begin
      fail($sformatf(
           "write of group %0d row %0d (%s): answer 0x%032h, expected 0x%032h (written 0x%032h)",
           d.group_a,
           d.row,
           d.bytes ? "bytes" : "row",
           rdata,
           exp,
           wdata
           ));
    end
    // The model: the written value plus every increment from cycle c on.
    new_a = row_add(w, row_sub(row_value(d.group_a, d.row), wr_before_a[k]));
    new_b = row_sub(row_value(d.group_b, d.row), wr_before_b[k]);
    if (!set_f) begin
      new_a[63:0] = model.frames[d.group_a][d.row];
      new_b[63:0] = model.frames[d.group_b][d.row];
    end
    model.frames[d.group_a][d.row] = new_a[63:0];
    model.bytes[d.group_a][d.row]  = new_a[127:64];
    if (d.has_b) begin
      model.frames[d.group_b][d.row] = new_b[63:0];
      model.bytes[d.group_b][d.row]  = new_b[127:64];
    end
  endtask

  // A write of a random counter or bin of key k.
  task automatic write_key(int unsigned k);
    unique case ($urandom_range(
        0, 3
    ))
      0:       tbl_read(TBL_COUNTER, TBL_OP_WRITE, (k % NA) * 8 + $urandom_range(0, 5));
      1:       tbl_read(TBL_COUNTER, TBL_OP_WRITE, 'h400 + (k % NQ) * 8 + $urandom_range(0, 5));
      2:       tbl_read(TBL_COUNTER, TBL_OP_WRITE, 'h800 + (k % 32) * 2 + $urandom_range(0, 1));
      default: tbl_read(TBL_HIST, TBL_OP_WRITE, (k % NQ) * 8 + k % 8);
    endcase
  endtask

  // Every counter of the index layout and every bin, live and in the snapshot.
  task automatic read_all(bit live, bit snap);
    for (int unsigned p = 0; p < NA; p++) begin
      for (int unsigned k = 0; k < 6; k++) begin
        if (live) tbl_read(TBL_COUNTER, TBL_OP_READ, p * 8 + k);
        if (snap) tbl_read(TBL_SNAPSHOT, TBL_OP_READ, p * 8 + k);
      end
    end
    for (int unsigned q = 0; q < NQ; q++) begin
      for (int unsigned k = 0; k < 6; k++) begin
        if (live) tbl_read(TBL_COUNTER, TBL_OP_READ, 'h400 + q * 8 + k);
        if (snap) tbl_read(TBL_SNAPSHOT, TBL_OP_READ, 'h400 + q * 8 + k);
      end
    end
    for (int unsigned r = 0; r < 64; r++) begin
      if (live) tbl_read(TBL_COUNTER, TBL_OP_READ, 'h800 + r);
      if (snap) tbl_read(TBL_SNAPSHOT, TBL_OP_READ, 'h800 + r);
    end
    for (int unsigned b = 0; b < NQ * 8; b++) begin
      if (live) tbl_read(TBL_HIST, TBL_OP_READ, b);
      if (snap) tbl_read(TBL_HIST, TBL_OP_READ, (1 << HIST_SNAP_BIT) | b);
    end
  endtask

  // The counters of one key's rows, and its histogram bin of delay delay.
  task automatic read_key(int unsigned key, int unsigned delay, bit snap);
    ita_table_e  t;
    int unsigned bin;
    t   = snap ? TBL_SNAPSHOT : TBL_COUNTER;
    bin = ita_stats_ref::hist_bin(delay, hist_cfg.base, hist_cfg.shift);
    for (int unsigned k = 0; k < 6; k++) begin
      tbl_read(t, TBL_OP_READ, (key % NA) * 8 + k);
      tbl_read(t, TBL_OP_READ, 'h400 + (key % NQ) * 8 + k);
    end
    tbl_read(t, TBL_OP_READ, 'h800 + (key % 32) * 2);
    tbl_read(t, TBL_OP_READ, 'h800 + (key % 32) * 2 + 1);
    tbl_read(TBL_HIST, TBL_OP_READ, (snap ? (1 << HIST_SNAP_BIT) : 0) | ((key % NQ) * 8 + bin));
  endtask

  // A random read: mostly the hot rows, live or snapshot, sometimes a bad index or operation
  // or a table of another unit.
  task automatic read_random();
    int unsigned k;
    int unsigned pick_kind;
    k         = ($urandom_range(0, 3) != 0) ? hot() : $urandom_range(0, 255);
    pick_kind = $urandom_range(0, 99);
    if ($urandom_range(0, 5) == 0) write_key(k);
    else if (pick_kind < 35)
      tbl_read(TBL_COUNTER, TBL_OP_READ, (k % NA) * 8 + $urandom_range(0, 5));
    else if (pick_kind < 55)
      tbl_read(TBL_COUNTER, TBL_OP_READ, 'h400 + (k % NQ) * 8 + $urandom_range(0, 5));
    else if (pick_kind < 65) tbl_read(TBL_COUNTER, TBL_OP_READ, 'h800 + (k % 32) * 2 + k % 2);
    else if (pick_kind < 80) tbl_read(TBL_HIST, TBL_OP_READ, (k % NQ) * 8 + $urandom_range(0, 7));
    else if (pick_kind < 87)
      tbl_read(TBL_SNAPSHOT, TBL_OP_READ, (k % NA) * 8 + $urandom_range(0, 5));
    else if (pick_kind < 92)
      tbl_read(TBL_HIST, TBL_OP_READ, (1 << HIST_SNAP_BIT) | ((k % NQ) * 8 + k % 8));
    else if (pick_kind < 97) begin
      // Out of range or a refused operation.
      unique case ($urandom_range(
          0, 7
      ))
        0: tbl_read(TBL_COUNTER, TBL_OP_READ, NA * 8 + $urandom_range(0, 7));
        1: tbl_read(TBL_COUNTER, TBL_OP_READ, (k % NA) * 8 + 6 + k % 2);
        2: tbl_read(TBL_SNAPSHOT, TBL_OP_READ, 'h400 + NQ * 8);
        3: tbl_read(TBL_COUNTER, TBL_OP_READ, 'h800 + (1 << (6 + k % 4)));
        4: tbl_read(TBL_COUNTER, TBL_OP_READ, 'hC00 + k);
        5: tbl_read(TBL_SNAPSHOT, TBL_OP_READ, 1 << (12 + k % 12));
        6: tbl_read(TBL_HIST, TBL_OP_READ, (NQ * 8 + k % 8) | ((k % 2) << HIST_SNAP_BIT));
        default:
        tbl_read(($urandom_range(0, 2) == 0) ? TBL_HIST : TBL_COUNTER, ita_tbl_op_e'($urandom_range(
                 1, 4)), k % 8);
      endcase
    end else begin
      tbl_read(($urandom_range(0, 1) != 0) ? TBL_MAC : TBL_WATERMARK, TBL_OP_READ, k);
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // Cover points: forwarding distance of every update in the receive bank and the histogram
  // bank (read from the banks for coverage only; no expected value comes from the design)
  // ------------------------------------------------------------------------------------------

  int unsigned fwd_rx  [5] = '{0, 0, 0, 0, 0};
  int unsigned fwd_hist[5] = '{0, 0, 0, 0, 0};

  always @(negedge clk) begin
    if (rst_n && dut.g_bank[0].u_bank.op1_v_r
        && dut.g_bank[0].u_bank.op1_r.op == ita_stats_pkg::OP_UPDATE) begin
      fwd_rx[dut.g_bank[0].u_bank.fwd1_r]++;
    end
    if (rst_n && u_hist.u_bank.op1_v_r && u_hist.u_bank.op1_r.op == ita_stats_pkg::OP_UPDATE) begin
      fwd_hist[u_hist.u_bank.fwd1_r]++;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Phases
  // ------------------------------------------------------------------------------------------

  task automatic idle(int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  task automatic quiesce();
    tmode = T_OFF;
    go_pm = 0;
    idle(12);
  endtask

  task automatic wait_snapshot_done();
    int unsigned n;
    n = 0;
    idle(2);
    while (model.busy && n < SNAP_LIMIT) begin
      @(negedge clk);
      n++;
    end
  endtask

  // A snapshot by a directed go (sent as soon as no snapshot read holds it off), to its done.
  task automatic take_snapshot(bit clear);
    go_force_clear = clear;
    go_force       = 1;
    idle(3);
    wait_snapshot_done();
  endtask

  task automatic core_reset(int unsigned n);
    rst_n = 1'b0;
    idle(n);
    rst_n = 1'b1;
  endtask

  task automatic set_hist_cfg(int unsigned base, int unsigned shift);
    // Only between dequeues: the binning stages take base and shift in different cycles.
    hist_cfg.base  = ita_timestamp_t'(base);
    hist_cfg.shift = HIST_SHIFT_W'(shift);
    idle(6);
  endtask

  // One row of every source every gap cycles (0: random gaps of 1 to 5), fill: other rows in
  // the cycles between; reads of the row run meanwhile, then the row is read quiet.
  task automatic pattern(int unsigned gap, bit fill, int unsigned n_events);
    pat_key   = $urandom_range(0, 255);
    pat_delay = delay_for(pat_key);
    pat_gap   = gap;
    pat_fill  = fill;
    pat_next  = 0;
    pat_left  = n_events;
    tmode     = T_PATTERN;
    while (tmode != T_OFF) begin
      if ($urandom_range(0, 2) == 0) begin
        if ($urandom_range(0, 1) == 0) write_key(pat_key);
        else tbl_read(TBL_COUNTER, TBL_OP_READ, (pat_key % NA) * 8 + $urandom_range(0, 1));
      end else begin
        idle(1);
      end
    end
    quiesce();
    read_key(pat_key, pat_delay, 1'b0);
  endtask

  task automatic phase_patterns();
    $display("phase patterns");
    go_pm = 0;
    for (int unsigned gap = 1; gap <= 5; gap++) begin
      pattern(gap, 1'b0, 40);
      pattern(gap, 1'b1, 40);
    end
    for (int unsigned i = 0; i < 4; i++) pattern(0, 1'b1, 60);
    // The same with snapshots between: a snapshot point inside a same-row run.
    go_pm     = 20;
    clear_pct = 50;
    for (int unsigned gap = 1; gap <= 4; gap++) begin
      pattern(gap, 1'b1, 80);
      pattern(0, 1'b0, 80);
    end
    quiesce();
    wait_snapshot_done();
    read_all(1'b1, 1'b1);
  endtask

  task automatic phase_random(int unsigned n_reads);
    $display("phase random");
    for (int unsigned i = 0; i < n_reads; i++) begin
      if (i % 200 == 0) begin
        tmode      = T_RANDOM;
        rate_pct   = $urandom_range(20, 95);
        hot_pct    = $urandom_range(40, 95);
        hot_key    = '{$urandom_range(0, 255), $urandom_range(0, 255), $urandom_range(0, 255)};
        go_pm      = $urandom_range(0, 15);
        clear_pct  = $urandom_range(0, 100);
        freeze_pct = ($urandom_range(0, 3) == 0) ? 10 : 0;
      end
      read_random();
      idle($urandom_range(1, 3));
    end
    quiesce();
    wait_snapshot_done();
    read_all(1'b1, 1'b1);
  endtask

  // Snapshots under traffic: reads while the copy runs, a go while busy, the whole snapshot
  // read with traffic going on, back-to-back snapshots.
  task automatic phase_snapshots();
    $display("phase snapshots");
    tmode    = T_RANDOM;
    rate_pct = 85;
    hot_pct  = 60;
    hot_key  = '{$urandom_range(0, 255), $urandom_range(0, 255), $urandom_range(0, 255)};
    idle(50);
    for (int unsigned i = 0; i < 4; i++) begin
      go_force_clear = i[0];
      go_force       = 1;
      idle(3);
      // While the copy runs: snapshot reads (busy), a go that must be ignored.
      tbl_read(TBL_SNAPSHOT, TBL_OP_READ, $urandom_range(0, NA - 1) * 8);
      tbl_read(TBL_HIST, TBL_OP_READ, (1 << HIST_SNAP_BIT) | $urandom_range(0, NQ * 8 - 1));
      go_force_clear = 1'b1;
      if (model.busy) go_force = 1;
      wait_snapshot_done();
      read_all(1'b0, 1'b1);
      for (int unsigned j = 0; j < 20; j++) read_random();
    end
    // Back to back: a go in the cycle of o_snap_done.
    go_force   = 1;
    go_at_done = 1'b1;
    idle(3);
    while (go_at_done) @(negedge clk);
    idle(2);
    if (!model.busy) fail("the go in the cycle of o_snap_done was not taken");
    wait_snapshot_done();
    quiesce();
    read_all(1'b1, 1'b1);
  endtask

  // A core reset under traffic after a snapshot: every live counter restarts from zero and
  // every snapshot read (counters and bins) returns zero until a new snapshot has completed.
  // The snapshot memories still hold the snapshot taken before the reset in every row that no
  // operation has touched since (the first operation on a row after the reset writes its
  // snapshot row with zero), so the snapshot rows are read first, with no traffic after the
  // reset; then a second reset with traffic going on.
  task automatic phase_reset();
    $display("phase reset");
    tmode    = T_RANDOM;
    rate_pct = 90;
    hot_pct  = 30;
    idle(300);
    take_snapshot($urandom_range(0, 1));
    idle(50);
    rst_n = 1'b0;
    idle($urandom_range(1, 20));
    tmode = T_OFF;
    idle(2);
    rst_n = 1'b1;
    idle(12);
    read_all(1'b0, 1'b1);
    read_all(1'b1, 1'b1);
    tmode = T_RANDOM;
    idle(300);
    take_snapshot($urandom_range(0, 1));
    core_reset($urandom_range(1, 20));
    idle(100);
    quiesce();
    read_all(1'b1, 1'b1);
    tmode = T_RANDOM;
    idle(200);
    take_snapshot($urandom_range(0, 1));
    quiesce();
    read_all(1'b1, 1'b1);
  endtask

  // Every source on one row with 2047 bytes a cycle until the byte counters pass 2**32.
  task automatic phase_carry();
    longint unsigned n;
    $display("phase carry");
    n     = (64'd1 << 32) / 2047 + 2000;
    tmode = T_CARRY;
    for (longint unsigned i = 0; i < n; i += 100000) begin
      idle(100000);
      tmode = T_OFF;
      idle(8);
      read_key(0, 0, 1'b0);
      tmode = T_CARRY;
    end
    quiesce();
    take_snapshot($urandom_range(0, 1));
    read_key(0, 0, 1'b0);
    read_key(0, 0, 1'b1);
  endtask

  initial begin
    int unsigned seed;
    bit          carry;
    seed  = ita_ub::start("ita_stats_tb");
    carry = $test$plusargs("carry=1");
    model = new(NA, NQ);
    $display("ita_stats_tb: %0d ports, %0d queues, seed %0d", NA, NQ, seed);
    rst_n          = 1'b0;
    hist_cfg.base  = HIST_BASE_RESET;
    hist_cfg.shift = HIST_SHIFT_RESET;
    idle(3);
    core_reset(5);
    idle(5);
    // From the random initial state: every snapshot read zero (read first, before any
    // operation has written a snapshot row), every counter zero.
    read_all(1'b0, 1'b1);
    read_all(1'b1, 1'b0);
    if (carry) begin
      phase_carry();
    end else begin
      phase_patterns();
      set_hist_cfg($urandom_range(0, 300), $urandom_range(0, 9));
      phase_random(4000);
      phase_snapshots();
      set_hist_cfg($urandom_range(0, 100), 31);
      phase_reset();
      set_hist_cfg(64, 6);
      phase_patterns();
    end
    quiesce();
    wait_snapshot_done();
    read_all(1'b1, 1'b1);
    $display("ita_stats_tb: %0d cycles, %0d events, %0d reads (%0d exact live, %0d snapshot,",
             cycle, events, reads, reads_exact, reads_snap);
    $display("  %0d refused busy, %0d refused range or operation), %0d snapshots done;",
             reads_busy, reads_err, snaps_done);
    $display("  live read latency with the bank idle %0d to %0d cycles, snapshot read at most %0d",
             lat_live_min, lat_live_max, lat_snap_max);
    $display(
        "  updates by forwarding distance (none, 1 to 4 ahead): receive bank %0d %0d %0d %0d %0d,",
        fwd_rx[0], fwd_rx[1], fwd_rx[2], fwd_rx[3], fwd_rx[4]);
    $display("  histogram bank %0d %0d %0d %0d %0d", fwd_hist[0], fwd_hist[1], fwd_hist[2],
             fwd_hist[3], fwd_hist[4]);
    for (int unsigned k = 1; k <= 4; k++) begin
      if (!carry && (fwd_rx[k] == 0 || fwd_hist[k] == 0)) begin
        fail($sformatf("cover point: no update forwarded from %0d ahead", k));
      end
    end
    if (!carry && snaps_done < 10) fail($sformatf("only %0d snapshots completed", snaps_done));
    $display("  %0d writes, %0d of them met an increment in their cycle (%0d two-bank)", writes,
             writes_met, writes_met_two);
    if (!carry && (writes_met == 0 || writes_met_two == 0)) begin
      fail("cover point: no write met an increment in its cycle (of a two-bank counter)");
    end
    ita_ub::verdict();
  end

  initial ita_ub::time_limit(2s);

endmodule
