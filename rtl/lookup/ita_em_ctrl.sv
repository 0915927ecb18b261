// ita_em_ctrl: control sequencer of the exact-match engine. Runs one operation at a time: a
// table access (TBL_MAC read, write, insert, delete, search; TBL_MAC_HIT read, write; latched
// and decoded by ita_em_tbl_port) first, then a queued learn or an age step (alternating when
// both wait). A learn follows the learn rules (static entries untouched, station moves, the
// port's learn limit); an age step reads an entry and its hit bit (read and clear) and deletes
// a valid non-static entry whose bit was clear. Every entry write reports the entry it removed
// and the one it wrote (learned entries per port) and its learn or age event. An operation
// reads the table only through probes, which the pipeline takes in idle lookup slots; it
// writes by depositing whole rows (ita_em_buckets), CAM entries and hit bits. Insert: update in
// place, else a free way of the less loaded home bucket, else the breadth-first search of
// ita_em_search (at most three moves), else a free CAM entry, else TBL_ERR_FULL and
// o_insert_fail. ita_em_place captures and evaluates the home probe and forms the write.
// TBL_OP_ABORT: a waiting request is dropped, an access whose own probe waits for a slot ends
// before it writes, an insert's search runs to its end and the new entry is not written; each
// is answered TBL_OK with zero data. Other steps are bounded and answer the abort themselves.
// Latency: operation dependent; a learn into a free way takes 6 cycles when slots are idle
// (its probe is offered in the cycle it starts). Handshakes: i_tbl_req pulse, one o_tbl_rsp
// pulse per started TBL_MAC/TBL_MAC_HIT request; o_learn_pop takes the learn queue's head.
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
  // Operation intake
  // ------------------------------------------------------------------------------------------

  em_state_e                  state_r;
  em_state_e                  state_nxt;
  em_op_t                     op_r;  // the operation running
  logic           [CAM_W-1:0] req_cam_index;  // the CAM entry the request's index names
  ita_mac_entry_t             req_entry;
  ita_mac_entry_t             req_cam_entry;  // the CAM entry the request indexes
  ita_mac_entry_t             age_cam_entry;  // the CAM entry an age step indexes
  em_state_e                  tbl_first;  // first state of the waiting access
  ita_tbl_rsp_t               tbl_first_rsp;  // its answer when it needs no probe
  logic                       start_tbl;
  logic                       start_learn;
  logic                       start_age;
  logic                       tbl_running;  // a table access runs, its answer included
  logic                       abort_now;  // answer an abort next cycle
  logic                       abort_run;  // the running access is aborted
  logic                       abort_r;
  ita_tbl_rsp_t               abort_rsp_r;

  assign tbl_running = !(state_r inside {EM_ST_INIT, EM_ST_IDLE}) && !op_r.learn && !op_r.age;

  ita_em_op_in #(
      .CFG(CFG)
  ) u_op_in (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_tbl_req      (i_tbl_req),
      .i_learn_valid  (i_learn_valid),
      .i_learn        (i_learn),
      .i_age_valid    (i_age_valid),
      .i_age_index    (i_age_index),
      .i_idle         (state_r == EM_ST_IDLE),
      .i_tbl_running  (tbl_running),
      .o_abort_now    (abort_now),
      .o_abort_run    (abort_run),
      .i_rsp_valid    (o_tbl_rsp.valid),
      .o_start_tbl    (start_tbl),
      .o_start_learn  (start_learn),
      .o_start_age    (start_age),
      .o_op           (op_r),
      .o_req_cam_index(req_cam_index),
      .o_req_entry    (req_entry),
      .o_req_cam_entry(req_cam_entry),
      .o_first        (tbl_first),
      .o_first_rsp    (tbl_first_rsp),
      .o_age_cam_entry(age_cam_entry),
      .i_cam_entries  (i_cam_entries)
  );

  assign o_learn_pop = start_learn;

  // ------------------------------------------------------------------------------------------
  // Probes: the operation's own, or the search's
  // ------------------------------------------------------------------------------------------

  // A learn offers the probe of its key in the cycle it starts (the queue head's key), so that
  // a learn into a free way takes no cycle in the probe state when the slot is idle.
  logic             in_search;
  logic             home_prb_valid;
  logic             srch_prb_valid;
  logic [BKT_W-1:0] srch_prb_bucket;
  logic             home_rows_valid;
  logic             home_hits_valid;

  assign in_search       = (state_r == EM_ST_SEARCH);
  assign home_prb_valid  = (state_r == EM_ST_PROBE) || start_learn;
  assign o_prb_valid     = home_prb_valid || srch_prb_valid;
  assign o_prb_direct    = in_search || ((state_r == EM_ST_PROBE) && op_r.direct);
  assign o_prb_key       = start_learn ? i_learn.key : op_r.entry.key;
  assign o_prb_bucket    = in_search ? srch_prb_bucket : op_r.index[EM_WAY_W+:BKT_W];
  assign home_rows_valid = i_prb_rows_valid && (state_r == EM_ST_PROBE_WAIT);
  assign home_hits_valid = i_prb_hits_valid && (state_r == EM_ST_PROBE_WAIT);

  // ------------------------------------------------------------------------------------------
  // Placement datapath and search
  // ------------------------------------------------------------------------------------------

  em_plan_t                                     plan_r;
  em_plan_t                                     plan_nxt;
  ita_mac_entry_t                               wr_entry_r;  // entry the commit writes
  ita_mac_entry_t                               wr_entry_nxt;
  logic                                         in_commit;
  logic                                         commit_go;  // the commit step writes
  logic                                         found;
  ita_mac_entry_t                               found_entry;
  logic           [ MAC_INDEX_W-1:0]            found_index;
  em_plan_t                                     found_plan;
  ita_mac_entry_t                               direct_entry;
  logic           [     EM_SUBS-1:0][BKT_W-1:0] home_bucket;
  logic                                         home_free;
  logic                                         free_sub;
  logic           [    EM_WAY_W-1:0]            free_way;
  logic           [ MAC_INDEX_W-1:0]            free_index;
  logic                                         cam_free;
  logic           [EM_CAM_IDX_W-1:0]            cam_first_free;
  logic           [ MAC_INDEX_W-1:0]            cam_free_index;
  logic                                         commit_ready;
  logic           [ MAC_INDEX_W-1:0]            set_index;
  logic           [     EM_SUBS-1:0]            place_dep_valid;
  logic           [     EM_SUBS-1:0][BKT_W-1:0] place_dep_bucket;
  em_row_t        [     EM_SUBS-1:0]            place_dep_row;

  assign in_commit = (state_r == EM_ST_COMMIT);
  assign commit_go = in_commit && commit_ready && (!wr_entry_r.valid || !i_hit_busy);

  ita_em_place #(
      .CFG(CFG)
  ) u_place (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_op_index      (op_r.index),
      .i_commit        (commit_go),
      .i_plan          (plan_r),
      .i_wr_entry      (wr_entry_r),
      .i_prb_rows_valid(home_rows_valid),
      .i_prb_rows      (i_prb_rows),
      .i_prb_bucket    (i_prb_bucket),
      .i_prb_hits_valid(home_hits_valid),
      .i_prb_way_hit   (i_prb_way_hit),
      .i_prb_cam_hit   (i_prb_cam_hit),
      .i_prb_cam_index (i_prb_cam_index),
      .i_cam_entries   (i_cam_entries),
      .o_found         (found),
      .o_found_entry   (found_entry),
      .o_found_index   (found_index),
      .o_found_plan    (found_plan),
      .o_direct_entry  (direct_entry),
      .o_home_bucket   (home_bucket),
      .o_home_free     (home_free),
      .o_free_sub      (free_sub),
      .o_free_way      (free_way),
      .o_free_index    (free_index),
      .o_cam_free      (cam_free),
      .o_cam_first_free(cam_first_free),
      .o_cam_free_index(cam_free_index),
      .o_commit_ready  (commit_ready),
      .o_set_index     (set_index),
      .o_dep_valid     (place_dep_valid),
      .o_dep_bucket    (place_dep_bucket),
      .o_dep_row       (place_dep_row),
      .i_pend_busy     (i_pend_busy),
      .o_cam_wr_valid  (o_cam_wr_valid),
      .o_cam_wr_index  (o_cam_wr_index),
      .o_cam_wr_entry  (o_cam_wr_entry)
  );

  logic                                 srch_start;
  logic                                 srch_done;
  logic                                 srch_found;
  logic                                 srch_root_sub;
  logic    [   EM_WAY_W-1:0]            srch_root_way;
  logic    [    EM_SUBS-1:0]            srch_dep_valid;
  logic    [    EM_SUBS-1:0][BKT_W-1:0] srch_dep_bucket;
  em_row_t [    EM_SUBS-1:0]            srch_dep_row;
  logic                                 srch_mnt_valid;
  logic    [MAC_INDEX_W-1:0]            srch_mnt_index;

  ita_em_search #(
      .CFG(CFG)
  ) u_search (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (srch_start),
      .i_home_bucket   (home_bucket),
      .o_done          (srch_done),
      .o_found         (srch_found),
      .o_root_sub      (srch_root_sub),
      .o_root_way      (srch_root_way),
      .o_prb_valid     (srch_prb_valid),
      .o_prb_bucket    (srch_prb_bucket),
      .i_prb_take      (i_prb_take && in_search),
      .i_prb_rows_valid(i_prb_rows_valid && in_search),
      .i_prb_rows      (i_prb_rows),
      .i_prb_bucket    (i_prb_bucket),
      .o_dep_valid     (srch_dep_valid),
      .o_dep_bucket    (srch_dep_bucket),
      .o_dep_row       (srch_dep_row),
      .i_pend_busy     (i_pend_busy),
      .o_mnt_valid     (srch_mnt_valid),
      .o_mnt_index     (srch_mnt_index),
      .i_hit_busy      (i_hit_busy)
  );

  // The search deposits only in its own state, the placement datapath only in the commit.
  assign o_dep_valid  = place_dep_valid | srch_dep_valid;
  assign o_dep_bucket = in_search ? srch_dep_bucket : place_dep_bucket;
  assign o_dep_row    = in_search ? srch_dep_row : place_dep_row;

  // Direct accesses index one place of the home rows.
  logic                direct_sub;
  logic [EM_WAY_W-1:0] direct_way;

  assign direct_sub = op_r.index[ENT_W-1];
  assign direct_way = op_r.index[EM_WAY_W-1:0];

  // Learn rules: the found entry moved to the learn's port, a no-op, the port's limit.
  ita_mac_entry_t learn_update;
  logic           learn_noop;
  logic           learn_at_limit;

  // ------------------------------------------------------------------------------------------
  // Hit-bit accesses
  // ------------------------------------------------------------------------------------------

  // The commit sets the hit bit of the place it fills in its own cycle; the search sets the
  // bits of the places its moves fill.
  logic           hit_access;
  logic           hit_write;
  ita_mac_entry_t hit_entry_r;  // the entry at the place a TBL_MAC_HIT read or age step reads

  assign hit_access = (state_r == EM_ST_HIT_ACCESS) && !i_hit_busy;
  assign hit_write  = hit_access && (op_r.code == TBL_OP_WRITE);

  always_comb begin
    o_mnt_valid = (commit_go && wr_entry_r.valid) || hit_write || srch_mnt_valid;
    o_mnt_index = srch_mnt_valid ? srch_mnt_index : (commit_go ? set_index : op_r.index);
    o_mnt_value = !hit_write || op_r.hit_value;
  end

  assign o_hit_rd_valid = hit_access && (op_r.code == TBL_OP_READ);
  assign o_hit_rd_index = op_r.index;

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

  // ------------------------------------------------------------------------------------------
  // Sequencer
  // ------------------------------------------------------------------------------------------

  ita_tbl_rsp_t rsp_r;
  ita_tbl_rsp_t rsp_nxt;
  logic         fail_nxt;
  logic         fail_r;

  // End of an operation: a table access answers, a learn or an age step goes back to idle.
  em_state_e    op_end;

  assign op_end = (op_r.learn || op_r.age) ? EM_ST_IDLE : EM_ST_RESPOND;

  // The entry the operation's write removes from its main place (learned-entry counts), and
  // whether a learn moves an existing entry.
  ita_mac_entry_t op_old_r;
  ita_mac_entry_t op_old_nxt;
  logic           op_move_r;
  logic           op_move_nxt;
  logic           op_written;  // the write step of the operation ends
  logic           age_done;
  logic           evt_lost_limit;

  always_comb begin
    state_nxt      = state_r;
    plan_nxt       = plan_r;
    wr_entry_nxt   = wr_entry_r;
    rsp_nxt        = rsp_r;
    rsp_nxt.valid  = 1'b0;
    fail_nxt       = 1'b0;
    op_old_nxt     = op_old_r;
    op_move_nxt    = op_move_r;
    op_written     = 1'b0;
    age_done       = 1'b0;
    evt_lost_limit = 1'b0;
    srch_start     = 1'b0;
    unique case (state_r)
      // Waits for both clear sweeps.
      EM_ST_INIT: begin
        if (i_init_done) state_nxt = EM_ST_IDLE;
      end
      // Waits for a table request, a queued learn or an age step.
      EM_ST_IDLE: begin
        if (start_tbl) begin
          state_nxt     = tbl_first;
          rsp_nxt       = tbl_first_rsp;
          plan_nxt      = '0;
          plan_nxt.kind = EM_PLAN_CAM;
          plan_nxt.cam  = EM_CAM_IDX_W'(req_cam_index);
          wr_entry_nxt  = req_entry;
          // Only a CAM write starts with its commit; every other access finds its old entry.
          op_old_nxt    = (tbl_first == EM_ST_COMMIT) ? req_cam_entry : '0;
          op_move_nxt   = 1'b0;
        end else if (start_learn) begin
          state_nxt   = i_prb_take ? EM_ST_PROBE_WAIT : EM_ST_PROBE;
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
      // Waits for an idle lookup slot; an aborted access ends here, nothing written.
      EM_ST_PROBE: begin
        if (i_prb_take) begin
          state_nxt = EM_ST_PROBE_WAIT;
        end else if (abort_r && !op_r.learn && !op_r.age) begin
          state_nxt      = EM_ST_RESPOND;
          rsp_nxt.status = TBL_OK;
          rsp_nxt.index  = TBL_INDEX_W'(op_r.index);
          rsp_nxt.rdata  = '0;
        end
      end
      // Waits for the probe to reach stage 3.
      EM_ST_PROBE_WAIT: begin
        if (i_prb_hits_valid) state_nxt = EM_ST_DECIDE;
      end
      // The operation's own key or index has been read.
      EM_ST_DECIDE: begin
        rsp_nxt.index  = TBL_INDEX_W'(found_index);
        rsp_nxt.rdata  = entry_data(found_entry);
        rsp_nxt.status = found ? TBL_OK : TBL_ERR_MISS;
        if (op_r.hit) begin
          state_nxt      = EM_ST_HIT_ACCESS;
          rsp_nxt.status = TBL_OK;
          rsp_nxt.index  = TBL_INDEX_W'(op_r.index);
          rsp_nxt.rdata  = '0;
        end else begin
          unique case (op_r.code)
            TBL_OP_READ: begin
              state_nxt      = EM_ST_RESPOND;
              rsp_nxt.status = TBL_OK;
              rsp_nxt.index  = TBL_INDEX_W'(op_r.index);
              rsp_nxt.rdata  = entry_data(direct_entry);
            end
            TBL_OP_WRITE: begin
              state_nxt      = EM_ST_COMMIT;
              plan_nxt       = '0;
              plan_nxt.kind  = EM_PLAN_HOME;
              plan_nxt.sub   = direct_sub;
              plan_nxt.way   = direct_way;
              wr_entry_nxt   = op_r.entry;
              op_old_nxt     = direct_entry;
              rsp_nxt.status = TBL_OK;
              rsp_nxt.index  = TBL_INDEX_W'(op_r.index);
              rsp_nxt.rdata  = entry_data(op_r.entry);
            end
            TBL_OP_SEARCH, TBL_OP_DELETE: begin
              state_nxt = EM_ST_RESPOND;
              if (!found) begin
                rsp_nxt.index = '0;
                rsp_nxt.rdata = '0;
              end else if (op_r.code == TBL_OP_DELETE) begin
                state_nxt    = EM_ST_COMMIT;
                plan_nxt     = found_plan;
                wr_entry_nxt = '0;
                op_old_nxt   = found_entry;
              end
            end
            default: begin
              // Insert or learn.
              rsp_nxt.status = TBL_OK;
              rsp_nxt.rdata  = entry_data(op_r.entry);
              wr_entry_nxt   = op_r.entry;
              if (found) begin
                state_nxt    = EM_ST_COMMIT;
                plan_nxt     = found_plan;
                wr_entry_nxt = op_r.learn ? learn_update : op_r.entry;
                op_old_nxt   = found_entry;
                op_move_nxt  = op_r.learn;
                if (op_r.learn && learn_noop) begin
                  state_nxt = EM_ST_IDLE;
                end else if (op_r.learn && learn_at_limit) begin
                  state_nxt      = EM_ST_IDLE;
                  evt_lost_limit = 1'b1;
                end
              end else if (op_r.learn && learn_at_limit) begin
                state_nxt      = EM_ST_IDLE;
                evt_lost_limit = 1'b1;
              end else if (home_free) begin
                state_nxt     = EM_ST_COMMIT;
                plan_nxt      = '0;
                plan_nxt.kind = EM_PLAN_HOME;
                plan_nxt.sub  = free_sub;
                plan_nxt.way  = free_way;
                rsp_nxt.index = TBL_INDEX_W'(free_index);
              end else begin
                state_nxt  = EM_ST_SEARCH;
                srch_start = 1'b1;
              end
            end
          endcase
        end
      end
      // The search ends: its moves have freed a home place, or there is none.
      // An aborted insert does not write its entry (the moves left every entry in place).
      EM_ST_SEARCH: begin
        if (srch_done && abort_r) begin
          state_nxt      = EM_ST_RESPOND;
          rsp_nxt.status = TBL_OK;
          rsp_nxt.index  = '0;
          rsp_nxt.rdata  = '0;
        end else if (srch_done && srch_found) begin
          state_nxt     = EM_ST_COMMIT;
          plan_nxt      = '0;
          plan_nxt.kind = EM_PLAN_HOME;
          plan_nxt.sub  = srch_root_sub;
          plan_nxt.way  = srch_root_way;
          rsp_nxt.index = TBL_INDEX_W'({srch_root_sub, home_bucket[srch_root_sub], srch_root_way});
        end else if (srch_done) begin
          state_nxt = EM_ST_CAM_TRY;
        end
      end
      // No bucket place within three moves.
      EM_ST_CAM_TRY: begin
        if (cam_free) begin
          state_nxt      = EM_ST_COMMIT;
          plan_nxt       = '0;
          plan_nxt.kind  = EM_PLAN_CAM;
          plan_nxt.cam   = cam_first_free;
          rsp_nxt.status = TBL_OK;
          rsp_nxt.index  = TBL_INDEX_W'(cam_free_index);
          rsp_nxt.rdata  = entry_data(op_r.entry);
        end else begin
          state_nxt      = op_end;
          fail_nxt       = 1'b1;
          rsp_nxt.status = TBL_ERR_FULL;
          rsp_nxt.index  = '0;
          rsp_nxt.rdata  = '0;
        end
      end
      // Writes the row or CAM entry and sets the hit bit of a placed entry.
      EM_ST_COMMIT: begin
        if (commit_go) begin
          state_nxt  = op_end;
          op_written = 1'b1;
          age_done   = op_r.age;
        end
      end
      // Waits for the hit-bit port.
      EM_ST_HIT_ACCESS: begin
        if (!i_hit_busy) begin
          state_nxt = (op_r.code == TBL_OP_READ) ? EM_ST_HIT_WAIT : EM_ST_RESPOND;
        end
      end
      // Waits for the hit-bit read data.
      EM_ST_HIT_WAIT: begin
        if (i_hit_rd_valid) begin
          state_nxt     = EM_ST_RESPOND;
          rsp_nxt.rdata = TBL_DATA_W'(i_hit_rd_bit && hit_entry_r.valid);
          if (op_r.age && age_delete) begin
            // The plan was set at the start (CAM) or is the probed place (bucket).
            state_nxt  = EM_ST_COMMIT;
            op_old_nxt = hit_entry_r;
            if (32'(op_r.index) < N_ENT) begin
              plan_nxt      = '0;
              plan_nxt.kind = EM_PLAN_HOME;
              plan_nxt.sub  = direct_sub;
              plan_nxt.way  = direct_way;
            end
          end else if (op_r.age) begin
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
      plan_r  <= '0;
    end else begin
      state_r <= state_nxt;
      fail_r  <= fail_nxt;
      plan_r  <= plan_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_entry_r <= wr_entry_nxt;
    rsp_r      <= rsp_nxt;
    op_old_r   <= op_old_nxt;
    op_move_r  <= op_move_nxt;
  end

  ita_em_learn_rules #(
      .CFG(CFG)
  ) u_learn_rules (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_found_entry   (found_entry),
      .i_learn_port    (op_r.entry.port),
      .i_at_limit      (i_at_limit),
      .o_learn_update  (learn_update),
      .o_learn_noop    (learn_noop),
      .o_learn_at_limit(learn_at_limit),
      .i_op_learn      (op_r.learn),
      .i_op_age        (op_r.age),
      .i_op_move       (op_move_r),
      .i_written       (op_written),
      .i_wr_entry      (wr_entry_r),
      .i_old_entry     (op_old_r),
      .i_lost_limit    (evt_lost_limit),
      .i_fail          (fail_nxt),
      .o_add_valid     (o_add_valid),
      .o_add_port      (o_add_port),
      .o_sub_valid     (o_sub_valid),
      .o_sub_port      (o_sub_port),
      .o_evt_new       (o_evt_new),
      .o_evt_move      (o_evt_move),
      .o_evt_lost_limit(o_evt_lost_limit),
      .o_evt_lost_full (o_evt_lost_full),
      .o_evt_age_del   (o_evt_age_del)
  );

  assign o_age_done = age_done;

  // The abort of a started access is kept until it ends; one that nothing of runs is answered
  // the cycle after it from its own register, while the sequencer has no answer to give.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_r           <= 1'b0;
      abort_rsp_r.valid <= 1'b0;
    end else begin
      abort_r           <= (abort_r || abort_run) && (state_nxt != EM_ST_IDLE);
      abort_rsp_r.valid <= abort_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (abort_now) begin
      abort_rsp_r.tag    <= i_tbl_req.tag;
      abort_rsp_r.status <= TBL_OK;
      abort_rsp_r.index  <= i_tbl_req.index;
      abort_rsp_r.rdata  <= '0;
    end
  end

  always_comb begin
    o_tbl_rsp       = rsp_r;
    o_tbl_rsp.valid = (state_r == EM_ST_RESPOND);
    o_tbl_rsp.tag   = op_r.tag;
    if (abort_rsp_r.valid) o_tbl_rsp = abort_rsp_r;
  end

  assign o_insert_fail = fail_r;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_response_owed;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r == EM_ST_RESPOND) |-> !op_r.learn && !op_r.age && !abort_rsp_r.valid;
  endproperty
  a_response_owed :
  assert property (p_response_owed)
  else $error("%m: table response for a learn or an age step");

  property p_response_once;
    @(posedge i_clk) disable iff (!i_rst_n) o_tbl_rsp.valid |=> !o_tbl_rsp.valid;
  endproperty
  a_response_once :
  assert property (p_response_once)
  else $error("%m: table response longer than one cycle");

  property p_fail_on_insert;
    @(posedge i_clk) disable iff (!i_rst_n) fail_nxt |-> (op_r.code == TBL_OP_INSERT) && !op_r.hit;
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

  // The operation's probe and the search's never overlap, nor their deposits.
  property p_probe_owner;
    @(posedge i_clk) disable iff (!i_rst_n)
    !(home_prb_valid && srch_prb_valid) && !(|place_dep_valid && |srch_dep_valid)
        && (!srch_prb_valid || in_search);
  endproperty
  a_probe_owner :
  assert property (p_probe_owner)
  else $error("%m: the operation and the search share a probe or a deposit");

  property p_probe_result_expected;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_prb_rows_valid || i_prb_hits_valid)
    |-> (state_r == EM_ST_PROBE_WAIT) || (state_r == EM_ST_SEARCH);
  endproperty
  a_probe_result_expected :
  assert property (p_probe_result_expected)
  else $error("%m: probe result while no probe is in flight");


`endif

endmodule
