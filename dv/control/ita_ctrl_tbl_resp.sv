// ita_ctrl_tbl_resp: the table owners of the control testbench (core clock): a stand-in per
// owner of the control unit chapter's table (spec_owner, not the design's), each on its own
// response input after k_lat_min to k_lat_max core cycles. TBL_MAC from a small MAC table model;
// TBL_SNAPSHOT from the snapshot state it follows on o_snap_go and i_snap_done (zero before the
// first since the core reset, TBL_ERR_BUSY during the copy, TBL_ERR_RANGE off the register
// reference's counter layout); every other table with data derived from the request (row_data:
// table, index, tag, op), so that a late, stale or misrouted answer taken shows; index bits
// 23:20 of 0xF / 0xE / 0xD answer RANGE (with data) / MISS / FULL (data with miss_data). While
// silent_on, SILENT_TABLE answers only on silent_release. Plans of an owner's next request:
// lat_once, hold_once (no answer until its abort: the abort answered once, one or two cycles
// later; at once when idle; not when the answer leaves in its cycle). decoys: with a request, a
// response with its tag on an idle owner's input and one with the previous tag on its own.
// Fails on: a request pulse over one cycle, a request to an owner whose request or abort is
// unanswered, a request while another's is younger than the table timeout, a tag not one more
// than the last, a table without an owner on the bus (BENCH_OWNED), an abort of a table not in
// BENCH_ABORTABLE or not naming the outstanding request. Logs req_log, ent (requests with their
// answers and times), abort_log; a core reset loses the pending answers and the snapshots.
// rsp_time / prev_rsp_time: the last two answers; last_rsp, rsp_sent: of the last request.
class ita_ctrl_tbl_resp;
  typedef struct {
    ita_tbl_req_t    req;
    ita_tbl_rsp_t    ans;    // the answer given, or to be given
    int unsigned     owner;
    longint unsigned t_req;  // $time of the request
    longint unsigned c_req;  // core cycle of the request
    longint unsigned t_ans;  // $time of the answer, 0 while none
    bit              late;   // answered after the table timeout, or held for its abort
    bit              lost;   // not answered (abort, core reset)
  } ent_t;

  localparam int unsigned NOWN = ita_ctrl_pkg::NUM_TBL_OWNERS;
  localparam int unsigned OWN_NONE_I = int'(ita_ctrl_pkg::OWN_NONE);

  virtual ita_ctrl_if vif;
  int unsigned mac_places;
  int unsigned np;
  int unsigned qpp;
  logic [65:0] mac_mem[int unsigned];  // the MAC table model, by place
  int unsigned k_lat_min = 0;
  int unsigned k_lat_max = 30;
  ita_tbl_req_t req_log[$];  // every request seen on the bus but the aborts
  ent_t ent[$];  // the same requests with their answers
  ita_tbl_req_t abort_log[$];
  longint unsigned abort_delay[$];  // core cycles from the aborted request to its abort
  ita_tbl_rsp_t last_rsp;  // last response driven
  bit rsp_pending = 1'b0;
  bit rsp_sent = 1'b0;  // the response of the last request has been driven
  longint unsigned rsp_time = 0;  // $time at which it was driven
  longint unsigned prev_rsp_time = 0;  // $time of the response before it
  longint unsigned req_core_cyc = 0;  // core cycle of the last request
  longint unsigned req_time = 0;  // $time of the last request
  int unsigned n_req = 0;
  int unsigned n_rsp = 0;
  int unsigned n_abort = 0;
  int unsigned n_abort_rsp = 0;
  int unsigned n_decoy = 0;
  bit prev_req_valid = 1'b0;
  // Plans of the next request per owner, set by a phase.
  int unsigned lat_once[int unsigned];
  bit hold_once[int unsigned];
  bit decoys = 1'b0;
  bit miss_data = 1'b0;  // TBL_ERR_MISS and TBL_ERR_FULL answers carry the request's data
  // The silent table's request, unanswered until silent_release.
  bit silent_on = 1'b1;
  bit silent_pending = 1'b0;
  bit silent_release = 1'b0;
  ita_tbl_req_t silent_req;
  int silent_e = -1;
  longint unsigned silent_rsp_time = 0;  // $time of its late answer
  int unsigned n_silent_rsp = 0;
  // Snapshots (statistics chapter, "Table reads"): completed since the core reset, copy running.
  int unsigned snap_epoch = 0;
  bit snap_busy = 1'b0;
  logic [TBL_TAG_W-1:0] last_tag;
  bit last_tag_ok = 1'b0;

  function new(virtual ita_ctrl_if vif, int unsigned mac_places, int unsigned np, int unsigned qpp);
    this.vif        = vif;
    this.mac_places = mac_places;
    this.np         = np;
    this.qpp        = qpp;
  endfunction

  // The owners of the control unit chapter ("Request tracking per owner"), by table.
  static function automatic int unsigned spec_owner(logic [4:0] t);
    case (t)
      TBL_MAC, TBL_MAC_HIT: return int'(ita_ctrl_pkg::OWN_EXACT_MATCH);
      TBL_BUFFER_CELL, TBL_CELL_LINK, TBL_FREE_LIST: return int'(ita_ctrl_pkg::OWN_BUFFER);
      TBL_QUEUE, TBL_DESC: return int'(ita_ctrl_pkg::OWN_QUEUE);
      TBL_COUNTER, TBL_SNAPSHOT, TBL_CAPTURE, TBL_TRACE, TBL_WATERMARK, TBL_HIST:
      return int'(ita_ctrl_pkg::OWN_OBSERVE);
      TBL_ROUTE_V4, TBL_ROUTE_V6: return int'(ita_ctrl_pkg::OWN_PREFIX);
      TBL_NEXTHOP: return int'(ita_ctrl_pkg::OWN_NEXTHOP);
      TBL_MCAST, TBL_MCAST_LIST: return int'(ita_ctrl_pkg::OWN_MCAST);
      TBL_SCHED: return int'(ita_ctrl_pkg::OWN_SCHED);
      TBL_VLAN: return int'(ita_ctrl_pkg::OWN_VLAN);
      TBL_ACL_RULE, TBL_ACL_COUNTER: return int'(ita_ctrl_pkg::OWN_ACL);
      TBL_ECMP_GROUP, TBL_ECMP_BUCKET, TBL_LAG_GROUP, TBL_LAG_BUCKET:
      return int'(ita_ctrl_pkg::OWN_MULTIPATH);
      default: return OWN_NONE_I;
    endcase
  endfunction

  // A table that the control unit must send on the bus: defined, owned, not TBL_PORT_CFG.
  static function automatic bit on_bus(logic [4:0] t);
    return t != 5'(TBL_PORT_CFG) && t <= 5'd26 && BENCH_OWNED[t];
  endfunction

  static function automatic logic [31:0] mix32(logic [31:0] x);
    x = x ^ (x >> 16);
    x = x * 32'h85EB_CA6B;
    x = x ^ (x >> 13);
    x = x * 32'hC2B2_AE35;
    return x ^ (x >> 16);
  endfunction

  // The data of a row, derived from the request.
  static function automatic logic [127:0] row_data(ita_tbl_req_t q);
    logic [127:0] d;
    logic [ 31:0] h;
    h = mix32({8'h5A, q.index}) ^ mix32({20'h71C3A, q.table_id, q.tag, q.op});
    for (int w = 0; w < 4; w++) begin
      h           = mix32(h + 32'h9E37_79B9 * 32'(w + 1));
      d[32*w+:32] = h;
    end
    return d;
  endfunction

  // One 64-bit counter of the snapshot number e.
  static function automatic logic [63:0] snap_counter(logic [23:0] i, int unsigned e);
    return {mix32({8'hC3, i} ^ 32'(e * 7919)), mix32({8'h3C, i} + 32'(e) * 32'h9E37_79B9)};
  endfunction

  // A counter index of the register reference's layout ("Table data layouts", TBL_COUNTER).
  function automatic bit counter_index_ok(logic [23:0] i);
    if (i[23:12] != 0 || i >= 24'hC00) return 1'b0;
    if (i < 24'h400) return (i[2:0] < 3'd6) && (i[11:3] <= 9'(np));
    if (i < 24'h800) return (i[2:0] < 3'd6) && (24'((i - 24'h400) >> 3) < 24'((np + 1) * qpp));
    return i[9:6] == 4'd0;
  endfunction

  // An answer to q: valid, its tag, its index echoed, TBL_OK, no data.
  static function automatic ita_tbl_rsp_t echo(ita_tbl_req_t q);
    ita_tbl_rsp_t r;
    r       = '0;
    r.valid = 1'b1;
    r.tag   = q.tag;
    r.index = q.index;
    return r;
  endfunction

  function automatic bit mac_key_match(logic [65:0] e, logic [127:0] key);
    return e[65] && e[63:4] == key[63:4];
  endfunction

  function automatic ita_tbl_rsp_t mac_answer(ita_tbl_req_t q);
    ita_tbl_rsp_t r;
    int unsigned  idx;
    bit           found;
    r     = echo(q);
    found = 1'b0;
    idx   = 0;
    if (q.op inside {TBL_OP_INSERT, TBL_OP_DELETE, TBL_OP_SEARCH}) begin
      foreach (mac_mem[i]) begin
        if (!found && mac_key_match(mac_mem[i], q.wdata)) begin
          found = 1'b1;
          idx   = i;
        end
      end
    end
    case (q.op)
      TBL_OP_READ, TBL_OP_WRITE: begin
        if (q.index >= mac_places) r.status = TBL_ERR_RANGE;
        else if (q.op == TBL_OP_WRITE) mac_mem[q.index] = q.wdata[65:0];
        else if (mac_mem.exists(q.index)) r.rdata = {62'd0, mac_mem[q.index]};
        else r.rdata = row_data(q);  // a place never written: data of the request
      end
      TBL_OP_INSERT: begin
        if (!found) begin
          for (int unsigned i = 0; i < MODEL_MAC_CAP; i++) begin
            if (!found && !(mac_mem.exists(i) && mac_mem[i][65])) begin
              found = 1'b1;
              idx   = i;
            end
          end
        end
        if (found) begin
          mac_mem[idx] = {1'b1, q.wdata[64:0]};
          r.index      = 24'(idx);
        end else begin
          r.status = TBL_ERR_FULL;
          r.index  = '0;
        end
      end
      TBL_OP_DELETE, TBL_OP_SEARCH: begin
        if (!found) begin
          r.status = TBL_ERR_MISS;
          r.index  = '0;
        end else begin
          r.index = 24'(idx);
          if (q.op == TBL_OP_SEARCH) r.rdata = {62'd0, mac_mem[idx]};
          else mac_mem[idx] = '0;
        end
      end
      default: r.status = TBL_ERR_OP;
    endcase
    return r;
  endfunction

  // TBL_COUNTER (live): READ below 0xC00, the request's data (the byte counter of an even index
  // in bits 127:64, zero above an odd one's).
  function automatic ita_tbl_rsp_t counter_answer(ita_tbl_req_t q);
    ita_tbl_rsp_t r;
    r = echo(q);
    if (q.op != TBL_OP_READ) r.status = TBL_ERR_OP;
    else if (q.index >= 24'h000C00) r.status = TBL_ERR_RANGE;
    else begin
      r.rdata = row_data(q);
      if (q.index[0]) r.rdata[127:64] = '0;
    end
    return r;
  endfunction

  function automatic ita_tbl_rsp_t snapshot_answer(ita_tbl_req_t q);
    ita_tbl_rsp_t r;
    r = echo(q);
    if (q.op != TBL_OP_READ) r.status = TBL_ERR_OP;
    else if (!counter_index_ok(q.index)) r.status = TBL_ERR_RANGE;
    else if (snap_busy) r.status = TBL_ERR_BUSY;
    else if (snap_epoch != 0) begin
      r.rdata[63:0] = snap_counter(q.index, snap_epoch);
      if (!q.index[0]) r.rdata[127:64] = snap_counter(q.index + 24'd1, snap_epoch);
    end
    return r;
  endfunction

  function automatic ita_tbl_rsp_t generic_answer(ita_tbl_req_t q);
    ita_tbl_rsp_t r;
    r       = echo(q);
    r.rdata = row_data(q);
    case (q.index[23:20])
      4'hF:    r.status = TBL_ERR_RANGE;  // with data, which the control unit must not pass
      4'hE:    r.status = TBL_ERR_MISS;
      4'hD:    r.status = TBL_ERR_FULL;
      default: r.status = TBL_OK;
    endcase
    if (r.status inside {TBL_ERR_MISS, TBL_ERR_FULL} && !miss_data) r.rdata = '0;
    return r;
  endfunction

  function automatic ita_tbl_rsp_t answer(ita_tbl_req_t q);
    if (q.table_id == TBL_MAC) return mac_answer(q);
    if (q.table_id == TBL_COUNTER) return counter_answer(q);
    if (q.table_id == TBL_SNAPSHOT) return snapshot_answer(q);
    return generic_answer(q);
  endfunction

  // The requests in ent of the tables of the set, from position from on.
  function automatic int unsigned count_req(int unsigned from, logic [4:0] t);
    int unsigned n = 0;
    for (int unsigned i = from; i < ent.size(); i++) if (ent[i].req.table_id == t) n++;
    return n;
  endfunction

  task automatic run();
    int           pend_e       [NOWN];  // ent index of the owner's unanswered request, -1: none
    int unsigned  wait_cycles  [NOWN];
    bit           hold         [NOWN];  // waits for its abort
    bit           abort_v      [NOWN];  // an abort answer to give
    int unsigned  abort_wait   [NOWN];
    ita_tbl_rsp_t abort_rsp    [NOWN];
    bit           decoy_v      [NOWN];
    int unsigned  decoy_wait   [NOWN];
    ita_tbl_rsp_t decoy_rsp    [NOWN];
    bit           sent_now     [NOWN];  // answered in this cycle
    int unsigned  own;
    int unsigned  last_owner;
    int unsigned  silent_owner;
    int unsigned  lat;
    int unsigned  o2;
    ita_tbl_req_t q;
    ent_t         e;
    silent_owner = spec_owner(SILENT_TABLE);
    last_owner   = 0;
    foreach (pend_e[o]) begin
      pend_e[o]  = -1;
      hold[o]    = 1'b0;
      abort_v[o] = 1'b0;
      decoy_v[o] = 1'b0;
    end
    vif.tbl_rsp = '0;
    last_rsp    = '0;
    forever begin
      @(negedge vif.core_clk);
      #1;
      vif.tbl_rsp = '0;
      if (!vif.core_rst_n) begin
        // The owners are reset with the core: a pending answer is lost, and the snapshot.
        foreach (pend_e[o]) begin
          if (pend_e[o] >= 0) ent[pend_e[o]].lost = 1'b1;
          pend_e[o]  = -1;
          hold[o]    = 1'b0;
          abort_v[o] = 1'b0;
          decoy_v[o] = 1'b0;
        end
        if (silent_pending && silent_e >= 0) ent[silent_e].lost = 1'b1;
        rsp_pending    = 1'b0;
        silent_pending = 1'b0;
        silent_release = 1'b0;
        prev_req_valid = 1'b0;
        last_tag_ok    = 1'b0;
        snap_epoch     = 0;
        snap_busy      = 1'b0;
        continue;
      end
      if (vif.snap_go) snap_busy = 1'b1;
      if (vif.snap_done) begin
        snap_busy = 1'b0;
        snap_epoch++;
      end
      // Each owner answers on its own input; two owners may answer in one cycle.
      foreach (pend_e[o]) begin
        sent_now[o] = 1'b0;
        if (pend_e[o] >= 0 && !hold[o]) begin
          if (wait_cycles[o] == 0) begin
            vif.tbl_rsp[o]       = ent[pend_e[o]].ans;
            ent[pend_e[o]].t_ans = $time;
            prev_rsp_time        = rsp_time;
            rsp_time             = $time;
            sent_now[o]          = 1'b1;
            n_rsp++;
            if (o == last_owner) begin
              last_rsp = ent[pend_e[o]].ans;
              rsp_sent = 1'b1;
            end
            pend_e[o] = -1;
          end else wait_cycles[o]--;
        end else if (abort_v[o]) begin
          if (abort_wait[o] == 0) begin
            vif.tbl_rsp[o] = abort_rsp[o];
            abort_v[o]     = 1'b0;
            sent_now[o]    = 1'b1;
            n_abort_rsp++;
          end else abort_wait[o]--;
        end
        if (decoy_v[o] && !sent_now[o]) begin
          if (decoy_wait[o] == 0) begin
            vif.tbl_rsp[o] = decoy_rsp[o];
            decoy_v[o]     = 1'b0;
            n_decoy++;
          end else decoy_wait[o]--;
        end
      end
      if (silent_pending && silent_release) begin
        // The late answer of the silent table: its tag, data that must not be taken.
        vif.tbl_rsp[silent_owner]       = '0;
        vif.tbl_rsp[silent_owner].valid = 1'b1;
        vif.tbl_rsp[silent_owner].tag   = silent_req.tag;
        vif.tbl_rsp[silent_owner].index = 24'($urandom);
        vif.tbl_rsp[silent_owner].rdata = {$urandom, $urandom, $urandom, $urandom};
        if (silent_e >= 0) begin
          ent[silent_e].ans   = vif.tbl_rsp[silent_owner];
          ent[silent_e].t_ans = $time;
        end
        silent_pending  = 1'b0;
        silent_release  = 1'b0;
        silent_rsp_time = $time;
        n_silent_rsp++;
      end
      if (vif.tbl_req.valid) begin
        q   = vif.tbl_req;
        own = spec_owner(q.table_id);
        if (prev_req_valid) ita_ub::fail("table request pulse longer than one core cycle");
        if (!on_bus(q.table_id))
          ita_ub::fail($sformatf(
                       "table request for table %0d, which has no owner on the bus", q.table_id));
        else if (q.op == TBL_OP_ABORT) begin
          n_abort++;
          abort_log.push_back(q);
          if (!BENCH_ABORTABLE[q.table_id])
            ita_ub::fail($sformatf("abort for table %0d, which is not abortable", q.table_id));
          if (pend_e[own] >= 0 || sent_now[own]) begin
            // The outstanding request: still held, or answered in the abort's cycle.
            if (pend_e[own] >= 0) e = ent[pend_e[own]];
            else e = ent[$];
            for (int i = ent.size() - 1; i >= 0 && pend_e[own] < 0; i--) begin
              if (ent[i].owner == own) begin
                e = ent[i];
                break;
              end
            end
            if (e.req.tag !== q.tag || e.req.table_id !== q.table_id || e.req.index !== q.index)
              ita_ub::fail($sformatf(
                           "abort (table %0d index %h tag %0d) for a request it does not name",
                           q.table_id,
                           q.index,
                           q.tag
                           ));
            abort_delay.push_back(vif.core_cyc - e.c_req);
          end else abort_delay.push_back(0);
          if (pend_e[own] >= 0) begin
            // Held in a wait: dropped, the abort answered one or two cycles later.
            ent[pend_e[own]].lost = 1'b1;
            pend_e[own]           = -1;
            hold[own]             = 1'b0;
            abort_wait[own]       = $urandom_range(1);
            abort_v[own]          = 1'b1;
          end else if (!sent_now[own]) begin
            abort_wait[own] = 0;  // idle: answered at once
            abort_v[own]    = 1'b1;
          end
          if (abort_v[own]) begin
            abort_rsp[own] = echo(q);
          end
        end else begin
          if (pend_e[own] >= 0 || abort_v[own])
            ita_ub::fail("table request while the owner's previous one is unanswered");
          if (silent_pending && own == silent_owner)
            ita_ub::fail("table request while the silent table's request is unanswered");
          // One access at a time: an unanswered request is older than the table timeout.
          foreach (pend_e[o]) begin
            if (pend_e[o] >= 0 && vif.core_cyc - ent[pend_e[o]].c_req < TBL_TIMEOUT - 4)
              ita_ub::fail($sformatf(
                           "table request (table %0d) while table %0d's, %0d cycles old, waits",
                           q.table_id,
                           ent[pend_e[o]].req.table_id,
                           vif.core_cyc - ent[pend_e[o]].c_req
                           ));
          end
          if (last_tag_ok && q.tag !== last_tag + 1'b1)
            ita_ub::fail($sformatf("table request tag %0d after %0d", q.tag, last_tag));
          last_tag    = q.tag;
          last_tag_ok = 1'b1;
          req_log.push_back(q);
          req_core_cyc = vif.core_cyc;
          req_time     = $time;
          rsp_sent     = 1'b0;
          last_owner   = own;
          n_req++;
          e = '{
              req: q,
              ans: '0,
              owner: own,
              t_req: $time,
              c_req: vif.core_cyc,
              t_ans: 0,
              late: 1'b0,
              lost: 1'b0
          };
          lat = k_lat_min + $urandom_range(k_lat_max - k_lat_min);
          if (lat_once.exists(own)) begin
            lat = lat_once[own];
            lat_once.delete(own);
          end
          if (silent_on && q.table_id == SILENT_TABLE) begin
            silent_req     = q;
            silent_pending = 1'b1;
            e.late         = 1'b1;
            ent.push_back(e);
            silent_e = ent.size() - 1;
          end else begin
            e.ans  = answer(q);
            e.late = (lat >= TBL_TIMEOUT - 8);
            if (hold_once.exists(own)) begin
              hold[own] = 1'b1;
              e.late    = 1'b1;
              hold_once.delete(own);
            end
            ent.push_back(e);
            pend_e[own]      = ent.size() - 1;
            wait_cycles[own] = lat;
          end
          if (decoys) begin
            // A response with this tag on an idle owner's input, before the real answer.
            o2 = $urandom_range(NOWN - 2);
            if (o2 != own && pend_e[o2] < 0 && !abort_v[o2] && !decoy_v[o2] &&
                !(silent_pending && o2 == silent_owner) && lat >= 2) begin
              decoy_rsp[o2]       = e.ans;
              decoy_rsp[o2].valid = 1'b1;
              decoy_rsp[o2].rdata = ~row_data(q);
              decoy_rsp[o2].tag   = q.tag;
              decoy_wait[o2]      = $urandom_range((lat > 30) ? 28 : lat - 2);
              decoy_v[o2]         = 1'b1;
            end
            // One with the previous tag on its own input, away from the real answer.
            if (lat >= 6 && !decoy_v[own]) begin
              decoy_rsp[own]       = e.ans;
              decoy_rsp[own].valid = 1'b1;
              decoy_rsp[own].rdata = ~row_data(q) ^ 128'h5;
              decoy_rsp[own].tag   = q.tag - 1'b1;
              decoy_wait[own]      = $urandom_range((lat > 30) ? 26 : lat - 4);
              decoy_v[own]         = 1'b1;
            end
          end
        end
      end
      rsp_pending = silent_pending;
      foreach (pend_e[o]) rsp_pending |= (pend_e[o] >= 0);
      prev_req_valid = vif.tbl_req.valid;
    end
  endtask
endclass
