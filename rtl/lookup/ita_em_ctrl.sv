// ita_em_ctrl: control sequencer of the exact-match engine. Runs one operation at a time: a
// table access (TBL_MAC read, write, insert, delete, search; TBL_MAC_HIT read, write) first,
// then a queued learn or an age step (alternating when both wait). A learn follows the learn
// rules (static entries untouched, station moves, the port's learn limit); an age step reads
// an entry and its hit bit (read and clear) and deletes a valid non-static entry whose bit was
// clear. Every entry write reports the entry it removed and the one it wrote (learned entries
// per port) and its learn or age event. An operation reads the table only through probes,
// which the pipeline takes in idle lookup slots and returns with the forwarded rows of both
// sub-tables and the key's hit vector; it writes by depositing whole rows (ita_em_buckets),
// CAM entries, and hit bits (ita_em_hitbits). Insert: update in place, else the first free
// way of bucket 0 then bucket 1, else a bounded cuckoo search (each of the 8 entries of the
// two buckets, then each of the 4 entries of its alternate bucket: at most 2 moves and 40
// victim probes), else a free CAM entry, else TBL_ERR_FULL and o_insert_fail. A move writes
// the new place before, or in the same deposit as, the erase of the old one. Every placed
// entry gets its hit bit set. This module holds the request decode, the sequencer and the
// response; ita_em_place captures the probe rows, evaluates them and forms the step's writes.
// Latency: operation dependent (a probe takes 4 cycles once an idle slot comes).
// Handshakes: i_tbl_req pulse, one o_tbl_rsp pulse per TBL_MAC/TBL_MAC_HIT request; a request
// arriving while another waits to start replaces it (the control unit has timed it out).
module ita_em_ctrl
  import ita_pkg::*;
  import ita_em_pkg::*;
#(
    parameter  ita_cfg_t    CFG   = ITA_CFG_EDGE_SWITCH,
    localparam int unsigned NA    = ita_num_all_ports(CFG),
    localparam int unsigned BKT_W = em_bucket_w(CFG),
    localparam int unsigned N_CAM = CFG.mac_cam_entries,
    localparam int unsigned CAM_W = em_cam_w(CFG)
) (
    input logic i_clk,
    input logic i_rst_n,
    // table access
    input ita_tbl_req_t i_tbl_req,
    output ita_tbl_rsp_t o_tbl_rsp,
    output logic o_insert_fail,  // pulse
    // queued learn requests
    input logic i_learn_valid,
    input ita_learn_req_t i_learn,
    output logic o_learn_pop,
    input logic [NA-1:0] i_at_limit,  // per port: learned entries at the learn limit
    // age steps from the sweeper
    input logic i_age_valid,
    input logic [MAC_INDEX_W-1:0] i_age_index,
    output logic o_age_done,  // pulse: the step on i_age_index ended
    // learned-entry updates and events (pulses)
    output logic o_add_valid,  // an entry of o_add_port was written
    output ita_port_t o_add_port,
    output logic o_sub_valid,  // an entry of o_sub_port was removed
    output ita_port_t o_sub_port,
    output logic o_evt_new,  // a learn created an entry
    output logic o_evt_move,  // a learn moved an entry to another port
    output logic o_evt_lost_limit,  // a learn refused by the port's learn limit
    output logic o_evt_lost_full,  // a learn that found no room
    output logic o_evt_age_del,  // an age step deleted an entry
    // memory status
    input logic i_init_done,
    // probes into the lookup pipeline
    output logic o_prb_valid,
    output logic o_prb_direct,  // by bucket, not by key
    output ita_mac_key_t o_prb_key,
    output logic [BKT_W-1:0] o_prb_bucket,
    input logic i_prb_take,
    input logic i_prb_rows_valid,  // probe in stage 2
    input em_row_t [EM_SUBS-1:0] i_prb_rows,
    input logic [EM_SUBS-1:0][BKT_W-1:0] i_prb_bucket,
    input logic i_prb_hits_valid,  // probe in stage 3
    input logic [EM_CANDIDATES-1:0] i_prb_way_hit,
    input logic i_prb_cam_hit,
    input logic [CAM_W-1:0] i_prb_cam_index,
    // bucket deposits
    output logic [EM_SUBS-1:0] o_dep_valid,
    output logic [EM_SUBS-1:0][BKT_W-1:0] o_dep_bucket,
    output em_row_t [EM_SUBS-1:0] o_dep_row,
    input logic [EM_SUBS-1:0] i_pend_busy,
    // CAM
    output logic o_cam_wr_valid,
    output logic [CAM_W-1:0] o_cam_wr_index,
    output ita_mac_entry_t o_cam_wr_entry,
    input ita_mac_entry_t [N_CAM-1:0] i_cam_entries,
    // hit bits
    output logic o_mnt_valid,
    output logic [MAC_INDEX_W-1:0] o_mnt_index,
    output logic o_mnt_value,
    output logic o_hit_rd_valid,
    output logic [MAC_INDEX_W-1:0] o_hit_rd_index,
    input logic i_hit_rd_valid,
    input logic i_hit_rd_bit,
    input logic i_hit_busy
);

  localparam int unsigned N_ENT = CFG.mac_entries;
  localparam int unsigned ENT_W = $clog2(N_ENT);
  localparam int unsigned LAST_VICTIM = EM_CANDIDATES - 1;
  localparam int unsigned LAST_WAY = EM_WAYS - 1;
  localparam int unsigned CPU_PORT = ita_cpu_port(CFG);

  if (ENT_W != 1 + BKT_W + EM_WAY_W) begin : g_check_index
    $error("%m: entry index width %0d does not match the bucket geometry", ENT_W);
  end
  if (N_CAM > (1 << EM_CAM_IDX_W) || CAM_W > EM_CAM_IDX_W) begin : g_check_cam
    $error("%m: %0d CAM entries exceed the sequencer's CAM index", N_CAM);
  end

  function automatic logic [TBL_DATA_W-1:0] entry_data(ita_mac_entry_t entry);
    return TBL_DATA_W'(entry);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Table request capture
  // ------------------------------------------------------------------------------------------

  em_state_e    state_r;
  em_state_e    state_nxt;
  logic         req_pend_r;
  ita_tbl_req_t req_r;
  logic         tbl_mine;
  logic         start_tbl;
  logic         start_learn;
  logic         start_age;
  logic         age_turn_r;  // an age step goes before a waiting learn

  assign tbl_mine = i_tbl_req.valid
                 && ((i_tbl_req.table_id == TBL_MAC) || (i_tbl_req.table_id == TBL_MAC_HIT));
  assign start_tbl = (state_r == EM_ST_IDLE) && req_pend_r;
  assign start_learn = (state_r == EM_ST_IDLE) && !req_pend_r && i_learn_valid
                    && !(i_age_valid && age_turn_r);
  assign start_age = (state_r == EM_ST_IDLE) && !req_pend_r && i_age_valid
                  && (!i_learn_valid || age_turn_r);
  assign o_learn_pop = start_learn;

  // Learns and age steps alternate while both wait.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_turn_r <= 1'b0;
    end else if (start_learn) begin
      age_turn_r <= 1'b1;
    end else if (start_age) begin
      age_turn_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_pend_r <= 1'b0;
    end else begin
      req_pend_r <= tbl_mine || (req_pend_r && !start_tbl);
    end
  end

  always_ff @(posedge i_clk) begin
    if (tbl_mine) begin
      req_r <= i_tbl_req;
    end
  end

  logic unused_req_valid;  // the pulse is req_pend_r
  assign unused_req_valid = req_r.valid;

  // ------------------------------------------------------------------------------------------
  // Operation registers
  // ------------------------------------------------------------------------------------------

  logic op_learn_r;  // a learn, handled as an insert with learn rules
  logic op_age_r;  // an age step, handled as a TBL_MAC_HIT read and a delete
  logic op_hit_r;  // TBL_MAC_HIT
  ita_tbl_op_e op_code_r;
  logic op_direct_r;  // the home probe reads a bucket by index
  logic [MAC_INDEX_W-1:0] op_index_r;
  ita_mac_entry_t op_entry_r;  // entry to write, or the key searched for
  logic op_hit_value_r;  // TBL_MAC_HIT write data

  // Decode of the waiting request.
  logic req_in_range;
  logic req_is_cam;
  ita_mac_entry_t req_cam_entry;  // the CAM entry the request indexes
  ita_mac_entry_t req_entry;
  logic req_port_bad;  // an entry to place names a port past the CPU port
  ita_mac_entry_t age_cam_entry;  // the CAM entry an age step indexes

  assign req_in_range = (req_r.index < TBL_INDEX_W'(N_ENT + N_CAM));
  assign req_is_cam = (req_r.index >= TBL_INDEX_W'(N_ENT));
  assign req_cam_entry = i_cam_entries[req_r.index[CAM_W-1:0]];
  assign req_entry = req_r.wdata[$bits(ita_mac_entry_t)-1:0];
  assign req_port_bad  = (32'(req_entry.port) > CPU_PORT)
                      && ((req_r.op == TBL_OP_INSERT) || (req_r.op == TBL_OP_WRITE && req_entry.valid));
  assign age_cam_entry = i_cam_entries[i_age_index[CAM_W-1:0]];

  always_ff @(posedge i_clk) begin
    if (start_tbl) begin
      op_learn_r     <= 1'b0;
      op_age_r       <= 1'b0;
      op_hit_r       <= (req_r.table_id == TBL_MAC_HIT);
      op_code_r      <= req_r.op;
      op_direct_r    <= (req_r.op == TBL_OP_READ) || (req_r.op == TBL_OP_WRITE);
      op_index_r     <= req_r.index[MAC_INDEX_W-1:0];
      op_entry_r     <= req_entry;
      op_hit_value_r <= req_r.wdata[0];
      // An insert always places a valid entry.
      if (req_r.op == TBL_OP_INSERT) begin
        op_entry_r.valid <= 1'b1;
      end
    end else if (start_learn) begin
      op_learn_r           <= 1'b1;
      op_age_r             <= 1'b0;
      op_hit_r             <= 1'b0;
      op_code_r            <= TBL_OP_INSERT;
      op_direct_r          <= 1'b0;
      op_index_r           <= '0;
      op_entry_r.valid     <= 1'b1;
      op_entry_r.is_static <= 1'b0;
      op_entry_r.key       <= i_learn.key;
      op_entry_r.port      <= i_learn.port;
      op_entry_r.mcast     <= 1'b0;
      op_entry_r.group     <= '0;
      op_entry_r.mirror    <= 1'b0;
      op_hit_value_r       <= 1'b0;
    end else if (start_age) begin
      op_learn_r     <= 1'b0;
      op_age_r       <= 1'b1;
      op_hit_r       <= 1'b1;
      op_code_r      <= TBL_OP_READ;
      op_direct_r    <= 1'b1;
      op_index_r     <= i_age_index;
      op_entry_r     <= '0;
      op_hit_value_r <= 1'b0;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Sequencer registers and the placement datapath
  // ------------------------------------------------------------------------------------------

  em_probe_e                      prb_kind_r;
  em_probe_e                      prb_kind_nxt;
  logic           [EM_CAND_W-1:0] vic_r;  // first-level victim {sub, way}
  logic           [EM_CAND_W-1:0] vic_nxt;
  logic           [ EM_WAY_W-1:0] sec_way_r;  // second-level victim, way of the alternate row
  logic           [ EM_WAY_W-1:0] sec_way_nxt;
  em_plan_t                       plan_r;
  em_plan_t                       plan_nxt;
  ita_mac_entry_t                 wr_entry_r;  // entry written at the home place or CAM entry
  ita_mac_entry_t                 wr_entry_nxt;
  logic           [          1:0] set_count_r;  // hit bits set so far in this step
  logic                           vic_sub;
  logic                           in_commit;  // deposits and the CAM write are offered

  assign vic_sub      = vic_r[EM_CAND_W-1];
  assign in_commit    = (state_r == EM_ST_COMMIT);

  assign o_prb_valid  = (state_r == EM_ST_PROBE);
  assign o_prb_direct = (prb_kind_r == EM_PROBE_HOME) && op_direct_r;
  assign o_prb_bucket = op_index_r[EM_WAY_W+:BKT_W];

  // Evaluations of the captured probe rows and the commit step's writes.
  logic                              found;
  ita_mac_entry_t                    found_entry;
  logic           [ MAC_INDEX_W-1:0] found_index;
  em_plan_t                          found_plan;
  ita_mac_entry_t                    direct_entry;
  logic                              home_free;
  logic                              free_sub;
  logic           [    EM_WAY_W-1:0] free_way;
  logic           [ MAC_INDEX_W-1:0] free_index;
  logic                              alt_free;
  logic           [    EM_WAY_W-1:0] alt_free_way;
  logic                              sec_free;
  logic           [    EM_WAY_W-1:0] sec_free_way;
  logic           [ MAC_INDEX_W-1:0] victim_index;  // home place of the first victim
  logic                              cam_free;
  logic           [EM_CAM_IDX_W-1:0] cam_first_free;
  logic           [ MAC_INDEX_W-1:0] cam_free_index;
  logic                              commit_ready;
  logic           [             1:0] set_total;
  logic           [ MAC_INDEX_W-1:0] set_index;

  ita_em_place #(
      .CFG(CFG)
  ) u_place (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_prb_kind      (prb_kind_r),
      .i_vic           (vic_r),
      .i_sec_way       (sec_way_r),
      .i_op_index      (op_index_r),
      .i_op_key        (op_entry_r.key),
      .i_commit        (in_commit),
      .i_plan          (plan_r),
      .i_wr_entry      (wr_entry_r),
      .i_set_count     (set_count_r),
      .o_prb_key       (o_prb_key),
      .i_prb_rows_valid(i_prb_rows_valid),
      .i_prb_rows      (i_prb_rows),
      .i_prb_bucket    (i_prb_bucket),
      .i_prb_hits_valid(i_prb_hits_valid),
      .i_prb_way_hit   (i_prb_way_hit),
      .i_prb_cam_hit   (i_prb_cam_hit),
      .i_prb_cam_index (i_prb_cam_index),
      .i_cam_entries   (i_cam_entries),
      .o_found         (found),
      .o_found_entry   (found_entry),
      .o_found_index   (found_index),
      .o_found_plan    (found_plan),
      .o_direct_entry  (direct_entry),
      .o_home_free     (home_free),
      .o_free_sub      (free_sub),
      .o_free_way      (free_way),
      .o_free_index    (free_index),
      .o_alt_free      (alt_free),
      .o_alt_free_way  (alt_free_way),
      .o_sec_free      (sec_free),
      .o_sec_free_way  (sec_free_way),
      .o_victim_index  (victim_index),
      .o_cam_free      (cam_free),
      .o_cam_first_free(cam_first_free),
      .o_cam_free_index(cam_free_index),
      .o_commit_ready  (commit_ready),
      .o_set_total     (set_total),
      .o_set_index     (set_index),
      .o_dep_valid     (o_dep_valid),
      .o_dep_bucket    (o_dep_bucket),
      .o_dep_row       (o_dep_row),
      .i_pend_busy     (i_pend_busy),
      .o_cam_wr_valid  (o_cam_wr_valid),
      .o_cam_wr_index  (o_cam_wr_index),
      .o_cam_wr_entry  (o_cam_wr_entry)
  );

  // Direct accesses index one place of the home rows.
  logic                direct_sub;
  logic [EM_WAY_W-1:0] direct_way;

  assign direct_sub = op_index_r[ENT_W-1];
  assign direct_way = op_index_r[EM_WAY_W-1:0];

  // Learning never changes a static entry and leaves an entry with the same port alone.
  ita_mac_entry_t learn_update;
  logic           learn_noop;

  always_comb begin
    learn_update      = found_entry;
    learn_update.port = op_entry_r.port;
  end
  assign learn_noop = found_entry.is_static || (found_entry.port == op_entry_r.port);

  // A learn adds an entry of its port (new, or moved onto it): refused at the port's limit.
  // A port past the CPU port never learns (the resolver sends none): padded with zeros.
  logic                       learn_at_limit;
  logic [(1 << PORT_W) - 1:0] at_limit_all;

  assign at_limit_all   = (1 << PORT_W)'(i_at_limit);
  assign learn_at_limit = at_limit_all[op_entry_r.port];

  // ------------------------------------------------------------------------------------------
  // Hit-bit accesses
  // ------------------------------------------------------------------------------------------

  logic           set_issue;
  logic           hit_access;
  ita_mac_entry_t hit_entry_r;  // the entry at the place a TBL_MAC_HIT read or age step reads

  assign set_issue  = (state_r == EM_ST_SET_BITS) && (set_count_r != set_total) && !i_hit_busy;
  assign hit_access = (state_r == EM_ST_HIT_ACCESS) && !i_hit_busy;

  always_comb begin
    o_mnt_valid = set_issue || (hit_access && (op_code_r == TBL_OP_WRITE));
    o_mnt_index = set_issue ? set_index : op_index_r;
    o_mnt_value = set_issue || op_hit_value_r;
  end

  assign o_hit_rd_valid = hit_access && (op_code_r == TBL_OP_READ);
  assign o_hit_rd_index = op_index_r;

  always_ff @(posedge i_clk) begin
    if (start_tbl) begin
      hit_entry_r <= req_cam_entry;
    end else if (start_age) begin
      hit_entry_r <= age_cam_entry;
    end else if (state_r == EM_ST_DECIDE) begin
      hit_entry_r <= direct_entry;
    end
  end

  // An age step deletes a valid non-static entry whose hit bit was clear.
  logic age_delete;

  assign age_delete = hit_entry_r.valid && !hit_entry_r.is_static && !i_hit_rd_bit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_count_r <= '0;
    end else if (state_r == EM_ST_COMMIT) begin
      set_count_r <= '0;
    end else if (set_issue) begin
      set_count_r <= set_count_r + 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Sequencer
  // ------------------------------------------------------------------------------------------

  ita_tbl_rsp_t rsp_r;
  ita_tbl_rsp_t rsp_nxt;
  logic         fail_nxt;
  logic         fail_r;

  // First state of a table access, and its answer when it needs no probe.
  em_state_e    tbl_first;
  ita_tbl_rsp_t tbl_first_rsp;

  always_comb begin
    tbl_first            = EM_ST_RESPOND;
    tbl_first_rsp        = '0;
    tbl_first_rsp.status = TBL_OK;
    tbl_first_rsp.index  = req_r.index;
    if (req_r.table_id == TBL_MAC_HIT) begin
      if (!(req_r.op inside {TBL_OP_READ, TBL_OP_WRITE})) begin
        tbl_first_rsp.status = TBL_ERR_OP;
      end else if (!req_in_range) begin
        tbl_first_rsp.status = TBL_ERR_RANGE;
      end else if (req_r.op == TBL_OP_READ && !req_is_cam) begin
        tbl_first = EM_ST_PROBE;
      end else begin
        tbl_first = EM_ST_HIT_ACCESS;
      end
    end else begin
      unique case (req_r.op)
        TBL_OP_READ, TBL_OP_WRITE: begin
          if (!req_in_range || req_port_bad) begin
            tbl_first_rsp.status = TBL_ERR_RANGE;
          end else if (!req_is_cam) begin
            tbl_first = EM_ST_PROBE;
          end else if (req_r.op == TBL_OP_WRITE) begin
            tbl_first           = EM_ST_COMMIT;
            tbl_first_rsp.rdata = entry_data(req_entry);
          end else begin
            tbl_first_rsp.rdata = entry_data(req_cam_entry);
          end
        end
        TBL_OP_INSERT: begin
          if (req_port_bad) begin
            tbl_first_rsp.status = TBL_ERR_RANGE;
          end else begin
            tbl_first = EM_ST_PROBE;
          end
        end
        TBL_OP_DELETE, TBL_OP_SEARCH: tbl_first = EM_ST_PROBE;
        default:                      tbl_first_rsp.status = TBL_ERR_OP;
      endcase
    end
  end

  // End of an operation: a table access answers, a learn or an age step goes back to idle.
  em_state_e op_end;

  assign op_end = (op_learn_r || op_age_r) ? EM_ST_IDLE : EM_ST_RESPOND;

  // The entry the operation's write removes from its main place (learned-entry counts), and
  // whether a learn moves an existing entry.
  ita_mac_entry_t op_old_r;
  ita_mac_entry_t op_old_nxt;
  logic           op_move_r;
  logic           op_move_nxt;
  logic           op_written;  // the last write step of the operation ends
  logic           age_done;
  logic           evt_lost_limit;

  always_comb begin
    state_nxt      = state_r;
    prb_kind_nxt   = prb_kind_r;
    vic_nxt        = vic_r;
    sec_way_nxt    = sec_way_r;
    plan_nxt       = plan_r;
    wr_entry_nxt   = wr_entry_r;
    rsp_nxt        = rsp_r;
    rsp_nxt.valid  = 1'b0;
    rsp_nxt.tag    = req_r.tag;
    fail_nxt       = 1'b0;
    op_old_nxt     = op_old_r;
    op_move_nxt    = op_move_r;
    op_written     = 1'b0;
    age_done       = 1'b0;
    evt_lost_limit = 1'b0;
    unique case (state_r)
      // Waits for both clear sweeps.
      EM_ST_INIT: begin
        if (i_init_done) state_nxt = EM_ST_IDLE;
      end
      // Waits for a table request or a queued learn.
      EM_ST_IDLE: begin
        prb_kind_nxt = EM_PROBE_HOME;
        if (start_tbl) begin
          state_nxt     = tbl_first;
          rsp_nxt       = tbl_first_rsp;
          plan_nxt      = '0;
          plan_nxt.kind = EM_PLAN_CAM;
          plan_nxt.cam  = EM_CAM_IDX_W'(req_r.index[CAM_W-1:0]);
          wr_entry_nxt  = req_entry;
          // Only a CAM write starts with its commit; every other access finds its old entry.
          op_old_nxt    = (tbl_first == EM_ST_COMMIT) ? req_cam_entry : '0;
          op_move_nxt   = 1'b0;
        end else if (start_learn) begin
          state_nxt   = EM_ST_PROBE;
          op_old_nxt  = '0;
          op_move_nxt = 1'b0;
        end else if (start_age) begin
          // A CAM entry needs no probe: its hit bit is read at once.
          state_nxt     = (32'(i_age_index) >= N_ENT) ? EM_ST_HIT_ACCESS : EM_ST_PROBE;
          plan_nxt      = '0;
          plan_nxt.kind = EM_PLAN_CAM;
          plan_nxt.cam  = EM_CAM_IDX_W'(i_age_index[CAM_W-1:0]);
          wr_entry_nxt  = '0;
          op_old_nxt    = age_cam_entry;
          op_move_nxt   = 1'b0;
        end
      end
      // Waits for an idle lookup slot.
      EM_ST_PROBE: begin
        if (i_prb_take) state_nxt = EM_ST_PROBE_WAIT;
      end
      // Waits for the probe to reach stage 3.
      EM_ST_PROBE_WAIT: begin
        if (i_prb_hits_valid) begin
          unique case (prb_kind_r)
            EM_PROBE_VICTIM: state_nxt = EM_ST_VICTIM;
            EM_PROBE_SECOND: state_nxt = EM_ST_SECOND;
            default:         state_nxt = EM_ST_DECIDE;
          endcase
        end
      end
      // The operation's own key or index has been read.
      EM_ST_DECIDE: begin
        rsp_nxt.index  = TBL_INDEX_W'(found_index);
        rsp_nxt.rdata  = entry_data(found_entry);
        rsp_nxt.status = found ? TBL_OK : TBL_ERR_MISS;
        if (op_hit_r) begin
          state_nxt      = EM_ST_HIT_ACCESS;
          rsp_nxt.status = TBL_OK;
          rsp_nxt.index  = TBL_INDEX_W'(op_index_r);
          rsp_nxt.rdata  = '0;
        end else begin
          unique case (op_code_r)
            TBL_OP_READ: begin
              state_nxt      = EM_ST_RESPOND;
              rsp_nxt.status = TBL_OK;
              rsp_nxt.index  = TBL_INDEX_W'(op_index_r);
              rsp_nxt.rdata  = entry_data(direct_entry);
            end
            TBL_OP_WRITE: begin
              state_nxt      = EM_ST_COMMIT;
              plan_nxt       = '0;
              plan_nxt.kind  = EM_PLAN_HOME;
              plan_nxt.sub   = direct_sub;
              plan_nxt.way   = direct_way;
              wr_entry_nxt   = op_entry_r;
              op_old_nxt     = direct_entry;
              rsp_nxt.status = TBL_OK;
              rsp_nxt.index  = TBL_INDEX_W'(op_index_r);
              rsp_nxt.rdata  = entry_data(op_entry_r);
            end
            TBL_OP_SEARCH, TBL_OP_DELETE: begin
              state_nxt = EM_ST_RESPOND;
              if (!found) begin
                rsp_nxt.index = '0;
                rsp_nxt.rdata = '0;
              end else if (op_code_r == TBL_OP_DELETE) begin
                state_nxt    = EM_ST_COMMIT;
                plan_nxt     = found_plan;
                wr_entry_nxt = '0;
                op_old_nxt   = found_entry;
              end
            end
            default: begin
              // Insert or learn.
              rsp_nxt.status = TBL_OK;
              if (found) begin
                state_nxt     = EM_ST_COMMIT;
                plan_nxt      = found_plan;
                wr_entry_nxt  = op_learn_r ? learn_update : op_entry_r;
                rsp_nxt.rdata = entry_data(op_entry_r);
                op_old_nxt    = found_entry;
                op_move_nxt   = op_learn_r;
                if (op_learn_r && learn_noop) begin
                  state_nxt = EM_ST_IDLE;
                end else if (op_learn_r && learn_at_limit) begin
                  state_nxt      = EM_ST_IDLE;
                  evt_lost_limit = 1'b1;
                end
              end else if (op_learn_r && learn_at_limit) begin
                state_nxt      = EM_ST_IDLE;
                evt_lost_limit = 1'b1;
              end else if (home_free) begin
                state_nxt     = EM_ST_COMMIT;
                plan_nxt      = '0;
                plan_nxt.kind = EM_PLAN_HOME;
                plan_nxt.sub  = free_sub;
                plan_nxt.way  = free_way;
                wr_entry_nxt  = op_entry_r;
                rsp_nxt.index = TBL_INDEX_W'(free_index);
                rsp_nxt.rdata = entry_data(op_entry_r);
              end else begin
                state_nxt    = EM_ST_PROBE;
                prb_kind_nxt = EM_PROBE_VICTIM;
                vic_nxt      = '0;
                wr_entry_nxt = op_entry_r;
              end
            end
          endcase
        end
      end
      // A first victim's alternate row has been read.
      EM_ST_VICTIM: begin
        if (alt_free) begin
          state_nxt        = EM_ST_COMMIT;
          plan_nxt         = '0;
          plan_nxt.kind    = EM_PLAN_MOVE1;
          plan_nxt.sub     = vic_sub;
          plan_nxt.way     = vic_r[EM_WAY_W-1:0];
          plan_nxt.alt_way = alt_free_way;
          rsp_nxt.status   = TBL_OK;
          rsp_nxt.index    = TBL_INDEX_W'(victim_index);
          rsp_nxt.rdata    = entry_data(op_entry_r);
        end else begin
          state_nxt    = EM_ST_PROBE;
          prb_kind_nxt = EM_PROBE_SECOND;
          sec_way_nxt  = '0;
        end
      end
      // A second victim's alternate row has been read.
      EM_ST_SECOND: begin
        if (sec_free) begin
          state_nxt        = EM_ST_COMMIT;
          plan_nxt         = '0;
          plan_nxt.kind    = EM_PLAN_MOVE2;
          plan_nxt.sub     = vic_sub;
          plan_nxt.way     = vic_r[EM_WAY_W-1:0];
          plan_nxt.alt_way = sec_way_r;
          plan_nxt.sec_way = sec_free_way;
          rsp_nxt.status   = TBL_OK;
          rsp_nxt.index    = TBL_INDEX_W'(victim_index);
          rsp_nxt.rdata    = entry_data(op_entry_r);
        end else if (sec_way_r != EM_WAY_W'(LAST_WAY)) begin
          state_nxt   = EM_ST_PROBE;
          sec_way_nxt = sec_way_r + 1'b1;
        end else if (vic_r != EM_CAND_W'(LAST_VICTIM)) begin
          state_nxt    = EM_ST_PROBE;
          prb_kind_nxt = EM_PROBE_VICTIM;
          vic_nxt      = vic_r + 1'b1;
        end else begin
          state_nxt = EM_ST_CAM_TRY;
        end
      end
      // No bucket place within two moves.
      EM_ST_CAM_TRY: begin
        if (cam_free) begin
          state_nxt      = EM_ST_COMMIT;
          plan_nxt       = '0;
          plan_nxt.kind  = EM_PLAN_CAM;
          plan_nxt.cam   = cam_first_free;
          rsp_nxt.status = TBL_OK;
          rsp_nxt.index  = TBL_INDEX_W'(cam_free_index);
          rsp_nxt.rdata  = entry_data(op_entry_r);
        end else begin
          state_nxt      = op_end;
          fail_nxt       = 1'b1;
          rsp_nxt.status = TBL_ERR_FULL;
          rsp_nxt.index  = '0;
          rsp_nxt.rdata  = '0;
        end
      end
      // Waits for the pending registers the step needs.
      EM_ST_COMMIT: begin
        if (commit_ready) state_nxt = EM_ST_SET_BITS;
      end
      // Sets the hit bits of the step's places; a two-move step continues with the entry.
      EM_ST_SET_BITS: begin
        if (set_count_r == set_total) begin
          if (plan_r.kind == EM_PLAN_MOVE2) begin
            state_nxt     = EM_ST_COMMIT;
            plan_nxt.kind = EM_PLAN_HOME;
          end else begin
            state_nxt  = op_end;
            op_written = 1'b1;
            age_done   = op_age_r;
          end
        end
      end
      // Waits for the hit-bit port.
      EM_ST_HIT_ACCESS: begin
        if (!i_hit_busy) begin
          state_nxt = (op_code_r == TBL_OP_READ) ? EM_ST_HIT_WAIT : EM_ST_RESPOND;
        end
      end
      // Waits for the hit-bit read data.
      EM_ST_HIT_WAIT: begin
        if (i_hit_rd_valid) begin
          state_nxt     = EM_ST_RESPOND;
          rsp_nxt.rdata = TBL_DATA_W'(i_hit_rd_bit && hit_entry_r.valid);
          if (op_age_r && age_delete) begin
            // The plan was set at the start (CAM) or is the probed place (bucket).
            state_nxt  = EM_ST_COMMIT;
            op_old_nxt = hit_entry_r;
            if (32'(op_index_r) < N_ENT) begin
              plan_nxt      = '0;
              plan_nxt.kind = EM_PLAN_HOME;
              plan_nxt.sub  = direct_sub;
              plan_nxt.way  = direct_way;
            end
          end else if (op_age_r) begin
            state_nxt = EM_ST_IDLE;
            age_done  = 1'b1;
          end
        end
      end
      // Answers the access.
      EM_ST_RESPOND: begin
        state_nxt = EM_ST_IDLE;
      end
      default: state_nxt = EM_ST_INIT;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= EM_ST_INIT;
      fail_r  <= 1'b0;
    end else begin
      state_r <= state_nxt;
      fail_r  <= fail_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prb_kind_r <= EM_PROBE_HOME;
      vic_r      <= '0;
      sec_way_r  <= '0;
      plan_r     <= '0;
    end else begin
      prb_kind_r <= prb_kind_nxt;
      vic_r      <= vic_nxt;
      sec_way_r  <= sec_way_nxt;
      plan_r     <= plan_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_entry_r <= wr_entry_nxt;
    rsp_r      <= rsp_nxt;
    op_old_r   <= op_old_nxt;
    op_move_r  <= op_move_nxt;
  end

  // Learned-entry updates and events, registered: counted one cycle after the write step.
  logic      add_valid_r;
  ita_port_t add_port_r;
  logic      sub_valid_r;
  ita_port_t sub_port_r;
  logic      evt_new_r;
  logic      evt_move_r;
  logic      evt_lost_limit_r;
  logic      evt_lost_full_r;
  logic      evt_age_del_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      add_valid_r      <= 1'b0;
      sub_valid_r      <= 1'b0;
      evt_new_r        <= 1'b0;
      evt_move_r       <= 1'b0;
      evt_lost_limit_r <= 1'b0;
      evt_lost_full_r  <= 1'b0;
      evt_age_del_r    <= 1'b0;
    end else begin
      add_valid_r      <= op_written && wr_entry_r.valid && !wr_entry_r.is_static;
      sub_valid_r      <= op_written && op_old_r.valid && !op_old_r.is_static;
      evt_new_r        <= op_written && op_learn_r && !op_move_r;
      evt_move_r       <= op_written && op_learn_r && op_move_r;
      evt_lost_limit_r <= evt_lost_limit;
      evt_lost_full_r  <= fail_nxt && op_learn_r;
      evt_age_del_r    <= op_written && op_age_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_written) begin
      add_port_r <= wr_entry_r.port;
      sub_port_r <= op_old_r.port;
    end
  end

  assign o_add_valid      = add_valid_r;
  assign o_add_port       = add_port_r;
  assign o_sub_valid      = sub_valid_r;
  assign o_sub_port       = sub_port_r;
  assign o_evt_new        = evt_new_r;
  assign o_evt_move       = evt_move_r;
  assign o_evt_lost_limit = evt_lost_limit_r;
  assign o_evt_lost_full  = evt_lost_full_r;
  assign o_evt_age_del    = evt_age_del_r;
  assign o_age_done       = age_done;

  always_comb begin
    o_tbl_rsp       = rsp_r;
    o_tbl_rsp.valid = (state_r == EM_ST_RESPOND);
  end

  assign o_insert_fail = fail_r;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Requests taken and not yet answered; a request replaced while waiting is never answered.
  logic [1:0] owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      owed_r <= owed_r + 2'(tbl_mine && !(req_pend_r && !start_tbl)) - 2'(o_tbl_rsp.valid);
    end
  end

  property p_response_owed;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_tbl_rsp.valid |-> (owed_r != '0) && !op_learn_r && !op_age_r;
  endproperty
  a_response_owed :
  assert property (p_response_owed)
  else $error("%m: table response without an open request");

  property p_response_once;
    @(posedge i_clk) disable iff (!i_rst_n) o_tbl_rsp.valid |=> !o_tbl_rsp.valid;
  endproperty
  a_response_once :
  assert property (p_response_once)
  else $error("%m: table response longer than one cycle");

  property p_fail_on_insert;
    @(posedge i_clk) disable iff (!i_rst_n) fail_nxt |-> (op_code_r == TBL_OP_INSERT) && !op_hit_r;
  endproperty
  a_fail_on_insert :
  assert property (p_fail_on_insert)
  else $error("%m: insert failure outside an insert");

  property p_probe_take;
    @(posedge i_clk) disable iff (!i_rst_n) i_prb_take |-> o_prb_valid;
  endproperty
  a_probe_take :
  assert property (p_probe_take)
  else $error("%m: probe taken while none offered");

  property p_probe_result_expected;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_prb_rows_valid || i_prb_hits_valid) |-> (state_r == EM_ST_PROBE_WAIT);
  endproperty
  a_probe_result_expected :
  assert property (p_probe_result_expected)
  else $error("%m: probe result while no probe is in flight");


  property p_age_delete_dynamic;
    @(posedge i_clk) disable iff (!i_rst_n)
    op_written && op_age_r |-> op_old_r.valid && !op_old_r.is_static && !wr_entry_r.valid;
  endproperty
  a_age_delete_dynamic :
  assert property (p_age_delete_dynamic)
  else $error("%m: an age step deleted an invalid or static entry");

  property p_one_start;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {start_tbl, start_learn, start_age}
    );
  endproperty
  a_one_start :
  assert property (p_one_start)
  else $error("%m: two operations started in one cycle");
`endif

endmodule
