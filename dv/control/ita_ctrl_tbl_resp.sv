// ita_ctrl_tbl_resp: the table owners of the control testbench, in the core clock. Answers
// TBL_MAC from a small MAC table model (read and write by index, insert into at most
// MODEL_MAC_CAP places, search, delete) and TBL_COUNTER (reads of a pseudo-random counter
// value) after a random latency of k_lat_min to k_lat_max core cycles. SILENT_TABLE is not
// answered until the bench sets silent_release: its late answer (the request's tag, random
// data) is then driven at once. Looks at the request after each falling edge of the core clock
// and drives a response for one cycle; a core reset loses a pending answer, silent or not.
// Each owner (the control unit's ita_tbl_owner_e) answers on its own response input, so
// answers of different owners may meet in one cycle. Logs every request; fails on a request
// pulse longer than one cycle, a request to an owner whose previous request (silent or not) is
// unanswered, or a request for a table the bench never starts. rsp_time and prev_rsp_time are
// the times of the last two answers of any owner; last_rsp and rsp_sent follow the last request.
class ita_ctrl_tbl_resp;
  virtual ita_ctrl_if vif;
  int unsigned mac_places;
  logic [65:0] mac_mem[int unsigned];  // the MAC table model, by place
  longint unsigned cnt_base = 64'h0123_4567_89AB_CDEF;
  int unsigned k_lat_min = 0;
  int unsigned k_lat_max = 30;
  ita_tbl_req_t req_log[$];  // every request seen on the bus
  ita_tbl_rsp_t last_rsp;  // last response driven
  bit rsp_pending = 1'b0;
  bit rsp_sent = 1'b0;  // the response of the last request has been driven
  longint unsigned rsp_time = 0;  // $time at which it was driven
  longint unsigned prev_rsp_time = 0;  // $time of the response before it
  longint unsigned req_core_cyc = 0;  // core cycle of the last request
  longint unsigned req_time = 0;  // $time of the last request
  int unsigned n_req = 0;
  int unsigned n_rsp = 0;
  bit prev_req_valid = 1'b0;
  // The silent table's request, unanswered until silent_release.
  bit silent_pending = 1'b0;
  bit silent_release = 1'b0;
  ita_tbl_req_t silent_req;
  longint unsigned silent_rsp_time = 0;  // $time of its late answer
  int unsigned n_silent_rsp = 0;

  function new(virtual ita_ctrl_if vif, int unsigned mac_places);
    this.vif        = vif;
    this.mac_places = mac_places;
  endfunction

  function automatic bit mac_key_match(logic [65:0] e, logic [127:0] key);
    return e[65] && e[63:4] == key[63:4];
  endfunction

  function automatic ita_tbl_rsp_t mac_answer(ita_tbl_req_t q);
    ita_tbl_rsp_t r;
    int unsigned  idx;
    bit           found;
    r       = '0;
    r.valid = 1'b1;
    r.tag   = q.tag;
    r.index = q.index;
    found   = 1'b0;
    idx     = 0;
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

  function automatic ita_tbl_rsp_t counter_answer(ita_tbl_req_t q);
    ita_tbl_rsp_t r;
    r       = '0;
    r.valid = 1'b1;
    r.tag   = q.tag;
    r.index = q.index;
    if (q.op != TBL_OP_READ) r.status = TBL_ERR_OP;
    else if (q.index >= 24'h000C00) r.status = TBL_ERR_RANGE;
    else begin
      cnt_base = cnt_base * 64'd6364136223846793005 + 64'd1442695040888963407;
      r.rdata  = {64'd0, cnt_base ^ {40'd0, q.index}};
    end
    return r;
  endfunction

  // The owner of a table, as the control unit groups them.
  function automatic int unsigned owner_of(ita_table_e t);
    return int'(ita_ctrl_pkg::tbl_owner(t));
  endfunction

  task automatic run();
    ita_tbl_rsp_t pend         [ita_ctrl_pkg::NUM_TBL_OWNERS];
    int unsigned  wait_cycles  [ita_ctrl_pkg::NUM_TBL_OWNERS];
    bit           pend_v       [ita_ctrl_pkg::NUM_TBL_OWNERS];
    int unsigned  own;
    int unsigned  last_owner;
    int unsigned  silent_owner;
    silent_owner = owner_of(SILENT_TABLE);
    last_owner   = 0;
    foreach (pend_v[o]) begin
      pend[o]        = '0;
      wait_cycles[o] = 0;
      pend_v[o]      = 1'b0;
    end
    vif.tbl_rsp = '0;
    last_rsp    = '0;
    forever begin
      @(negedge vif.core_clk);
      vif.tbl_rsp = '0;
      if (!vif.core_rst_n) begin
        // The owners are reset with the core: a pending answer is lost.
        foreach (pend_v[o]) pend_v[o] = 1'b0;
        rsp_pending    = 1'b0;
        silent_pending = 1'b0;
        silent_release = 1'b0;
        prev_req_valid = 1'b0;
        continue;
      end
      // Each owner answers on its own input; two owners may answer in one cycle.
      foreach (pend_v[o]) begin
        if (pend_v[o]) begin
          if (wait_cycles[o] == 0) begin
            vif.tbl_rsp[o] = pend[o];
            pend_v[o]      = 1'b0;
            prev_rsp_time  = rsp_time;
            rsp_time       = $time;
            n_rsp++;
            if (o == last_owner) begin
              last_rsp = pend[o];
              rsp_sent = 1'b1;
            end
          end else wait_cycles[o]--;
        end
      end
      if (silent_pending && silent_release) begin
        // The late answer of the silent table: its tag, data that must not be taken.
        vif.tbl_rsp[silent_owner]       = '0;
        vif.tbl_rsp[silent_owner].valid = 1'b1;
        vif.tbl_rsp[silent_owner].tag   = silent_req.tag;
        vif.tbl_rsp[silent_owner].index = 24'($urandom);
        vif.tbl_rsp[silent_owner].rdata = {$urandom, $urandom, $urandom, $urandom};
        silent_pending                  = 1'b0;
        silent_release                  = 1'b0;
        silent_rsp_time                 = $time;
        n_silent_rsp++;
      end
      if (vif.tbl_req.valid) begin
        own = owner_of(vif.tbl_req.table_id);
        if (prev_req_valid) ita_ub::fail("table request pulse longer than one core cycle");
        if (pend_v[own]) ita_ub::fail("table request while the owner's previous one is unanswered");
        if (silent_pending && own == silent_owner)
          ita_ub::fail("table request while the silent table's request is unanswered");
        req_log.push_back(vif.tbl_req);
        req_core_cyc = vif.core_cyc;
        req_time     = $time;
        rsp_sent     = 1'b0;
        last_owner   = own;
        n_req++;
        if (vif.tbl_req.table_id == TBL_MAC) begin
          pend[own]   = mac_answer(vif.tbl_req);
          pend_v[own] = 1'b1;
        end else if (vif.tbl_req.table_id == TBL_COUNTER) begin
          pend[own]   = counter_answer(vif.tbl_req);
          pend_v[own] = 1'b1;
        end else if (vif.tbl_req.table_id == SILENT_TABLE) begin
          silent_req     = vif.tbl_req;
          silent_pending = 1'b1;
        end else begin
          ita_ub::fail(
              $sformatf(
              "table request for table %0d, which this bench never starts", vif.tbl_req.table_id));
        end
        wait_cycles[own] = k_lat_min + $urandom_range(k_lat_max - k_lat_min);
      end
      rsp_pending = 1'b0;
      foreach (pend_v[o]) rsp_pending |= pend_v[o];
      prev_req_valid = vif.tbl_req.valid;
    end
  endtask
endclass
