// ita_em_place: placement datapath of the exact-match control (ita_em_ctrl). Captures the rows
// and hit vector of the probe in flight by the kind it was issued for (home rows of the
// operation's key or index, a first victim's alternate row, a second victim's alternate row),
// evaluates them (the found entry and its place, the free ways, the first free CAM entry), and
// turns the commit plan of ita_em_ctrl into bucket deposits, CAM writes and the places whose
// hit bits the step sets. A move deposits the entry's new row and the row it leaves in the
// same cycle (the two rows are in different sub-tables), so a lookup sees both or neither.
// Latency: captures one cycle after the pipeline presents the probe rows (stage 2) and hits
// (stage 3); all evaluations and commit outputs are combinational from the captured rows and
// the sequencer's registers.
// Handshakes: none of its own; deposits are offered only while i_commit and taken when the
// pending registers the step needs are free (o_commit_ready).
module ita_em_place
  import ita_pkg::*;
  import ita_em_pkg::*;
#(
    parameter  ita_cfg_t    CFG   = ITA_CFG_EDGE_SWITCH,
    localparam int unsigned BKT_W = em_bucket_w(CFG),
    localparam int unsigned N_CAM = CFG.mac_cam_entries,
    localparam int unsigned CAM_W = em_cam_w(CFG)
) (
    input logic i_clk,
    input logic i_rst_n,  // assertions only; the captured rows are datapath registers
    // sequencer registers (ita_em_ctrl)
    input em_probe_e i_prb_kind,  // kind of the probe in flight
    input logic [EM_CAND_W-1:0] i_vic,  // first-level victim {sub, way}
    input logic [EM_WAY_W-1:0] i_sec_way,  // second-level victim, way of the alternate row
    input logic [MAC_INDEX_W-1:0] i_op_index,  // index of a direct access
    input ita_mac_key_t i_op_key,  // key of the operation
    input logic i_commit,  // the sequencer is in its commit step
    input em_plan_t i_plan,
    input ita_mac_entry_t i_wr_entry,  // entry written at the home place or the CAM entry
    input logic [1:0] i_set_count,  // hit bits set so far in this step
    // probe key into the lookup pipeline
    output ita_mac_key_t o_prb_key,
    // probe results from the lookup pipeline
    input logic i_prb_rows_valid,  // probe in stage 2
    input em_row_t [EM_SUBS-1:0] i_prb_rows,
    input logic [EM_SUBS-1:0][BKT_W-1:0] i_prb_bucket,
    input logic i_prb_hits_valid,  // probe in stage 3
    input logic [EM_CANDIDATES-1:0] i_prb_way_hit,
    input logic i_prb_cam_hit,
    input logic [CAM_W-1:0] i_prb_cam_index,
    // CAM contents
    input ita_mac_entry_t [N_CAM-1:0] i_cam_entries,
    // evaluation of the home probe
    output logic o_found,  // the key is in a bucket way or the CAM
    output ita_mac_entry_t o_found_entry,
    output logic [MAC_INDEX_W-1:0] o_found_index,
    output em_plan_t o_found_plan,  // place of the found entry
    output ita_mac_entry_t o_direct_entry,  // entry at the place a direct access indexes
    output logic o_home_free,  // a free way in either home row
    output logic o_free_sub,  // first free home place: bucket 0 before bucket 1
    output logic [EM_WAY_W-1:0] o_free_way,
    output logic [MAC_INDEX_W-1:0] o_free_index,
    // evaluation of victim probes and of the CAM
    output logic o_alt_free,  // a free way in the first victim's alternate row
    output logic [EM_WAY_W-1:0] o_alt_free_way,
    output logic o_sec_free,  // a free way in the second victim's alternate row
    output logic [EM_WAY_W-1:0] o_sec_free_way,
    output logic [MAC_INDEX_W-1:0] o_victim_index,  // home place of the first victim
    output logic o_cam_free,  // a free CAM entry
    output logic [EM_CAM_IDX_W-1:0] o_cam_first_free,
    output logic [MAC_INDEX_W-1:0] o_cam_free_index,
    // commit step
    output logic o_commit_ready,  // the step's pending registers are free
    output logic [1:0] o_set_total,  // hit bits the step sets
    output logic [MAC_INDEX_W-1:0] o_set_index,  // place of the next hit bit to set
    // bucket deposits
    output logic [EM_SUBS-1:0] o_dep_valid,
    output logic [EM_SUBS-1:0][BKT_W-1:0] o_dep_bucket,
    output em_row_t [EM_SUBS-1:0] o_dep_row,
    input logic [EM_SUBS-1:0] i_pend_busy,
    // CAM write
    output logic o_cam_wr_valid,
    output logic [CAM_W-1:0] o_cam_wr_index,
    output ita_mac_entry_t o_cam_wr_entry
);

  localparam int unsigned N_ENT = CFG.mac_entries;
  localparam int unsigned ENT_W = $clog2(N_ENT);

  if (ENT_W != 1 + BKT_W + EM_WAY_W) begin : g_check_index
    $error("%m: entry index width %0d does not match the bucket geometry", ENT_W);
  end
  if (N_CAM > (1 << EM_CAM_IDX_W) || CAM_W > EM_CAM_IDX_W) begin : g_check_cam
    $error("%m: %0d CAM entries exceed the sequencer's CAM index", N_CAM);
  end

  // Entry index of a bucket place and of a CAM entry (TBL_MAC layout).
  function automatic logic [MAC_INDEX_W-1:0] place_index(logic sub, logic [BKT_W-1:0] bucket,
                                                         logic [EM_WAY_W-1:0] way);
    return MAC_INDEX_W'({sub, bucket, way});
  endfunction

  function automatic logic [MAC_INDEX_W-1:0] cam_index(logic [EM_CAM_IDX_W-1:0] entry);
    return MAC_INDEX_W'(N_ENT) + MAC_INDEX_W'(entry);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Probes and their results
  // ------------------------------------------------------------------------------------------

  em_row_t      [      EM_SUBS-1:0]            home_row_r;
  logic         [      EM_SUBS-1:0][BKT_W-1:0] home_bucket_r;
  logic         [EM_CANDIDATES-1:0]            home_hit_r;
  logic                                        home_cam_hit_r;
  logic         [        CAM_W-1:0]            home_cam_index_r;
  em_row_t                                     alt_row_r;  // alternate row of the first victim
  logic         [        BKT_W-1:0]            alt_bucket_r;
  em_row_t                                     sec_row_r;  // alternate row of the second victim
  logic         [        BKT_W-1:0]            sec_bucket_r;
  logic                                        vic_sub;
  logic                                        alt_sub;
  ita_mac_key_t                                victim_key;
  ita_mac_key_t                                second_key;

  assign vic_sub    = i_vic[EM_CAND_W-1];
  assign alt_sub    = !vic_sub;
  assign victim_key = home_row_r[vic_sub][i_vic[EM_WAY_W-1:0]].key;
  assign second_key = alt_row_r[i_sec_way].key;

  always_comb begin
    unique case (i_prb_kind)
      EM_PROBE_VICTIM: o_prb_key = victim_key;
      EM_PROBE_SECOND: o_prb_key = second_key;
      default:         o_prb_key = i_op_key;
    endcase
  end

  // The probe in flight is the only one: its stage-2 rows and stage-3 hits are captured by
  // what it was issued for. A victim's alternate row is in the other sub-table than its home
  // row; a second victim's alternate row is in the first victim's home sub-table.
  always_ff @(posedge i_clk) begin
    if (i_prb_rows_valid) begin
      unique case (i_prb_kind)
        EM_PROBE_VICTIM: begin
          alt_row_r    <= i_prb_rows[alt_sub];
          alt_bucket_r <= i_prb_bucket[alt_sub];
        end
        EM_PROBE_SECOND: begin
          sec_row_r    <= i_prb_rows[vic_sub];
          sec_bucket_r <= i_prb_bucket[vic_sub];
        end
        default: begin
          home_row_r    <= i_prb_rows;
          home_bucket_r <= i_prb_bucket;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_prb_hits_valid && (i_prb_kind == EM_PROBE_HOME)) begin
      home_hit_r       <= i_prb_way_hit;
      home_cam_hit_r   <= i_prb_cam_hit;
      home_cam_index_r <= i_prb_cam_index;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Evaluation of the home probe
  // ------------------------------------------------------------------------------------------

  logic                 found_way;
  logic [EM_CAND_W-1:0] found_cand;
  logic                 found_sub;
  logic [ EM_WAY_W-1:0] found_way_idx;
  logic [  EM_WAYS-1:0] free0;
  logic [  EM_WAYS-1:0] free1;
  logic                 direct_sub;
  logic [ EM_WAY_W-1:0] direct_way;

  assign found_way = |home_hit_r;
  assign found_cand = em_first_set(home_hit_r);
  assign found_sub = found_cand[EM_CAND_W-1];
  assign found_way_idx = found_cand[EM_WAY_W-1:0];
  assign o_found = found_way || home_cam_hit_r;
  assign o_found_entry = found_way ? home_row_r[found_sub][found_way_idx]
                                   : i_cam_entries[home_cam_index_r];
  assign o_found_index = found_way ? place_index(
      found_sub, home_bucket_r[found_sub], found_way_idx
  ) : cam_index(
      EM_CAM_IDX_W'(home_cam_index_r)
  );
  assign direct_sub = i_op_index[ENT_W-1];
  assign direct_way = i_op_index[EM_WAY_W-1:0];
  assign o_direct_entry = home_row_r[direct_sub][direct_way];

  // Place of the found entry as a commit plan.
  always_comb begin
    o_found_plan      = '0;
    o_found_plan.kind = found_way ? EM_PLAN_HOME : EM_PLAN_CAM;
    o_found_plan.sub  = found_sub;
    o_found_plan.way  = found_way_idx;
    o_found_plan.cam  = EM_CAM_IDX_W'(home_cam_index_r);
  end

  // First free home place: the first free way of bucket 0, else of bucket 1.
  assign free0        = em_free_ways(home_row_r[0]);
  assign free1        = em_free_ways(home_row_r[1]);
  assign o_home_free  = |free0 || |free1;
  assign o_free_sub   = !(|free0);
  assign o_free_way   = EM_WAY_W'(em_first_set(EM_CANDIDATES'(|free0 ? free0 : free1)));
  assign o_free_index = place_index(o_free_sub, home_bucket_r[o_free_sub], o_free_way);

  // ------------------------------------------------------------------------------------------
  // Evaluation of victim probes and of the CAM
  // ------------------------------------------------------------------------------------------

  logic [EM_WAYS-1:0] alt_free;
  logic [EM_WAYS-1:0] sec_free;
  logic [  N_CAM-1:0] cam_free;

  assign alt_free       = em_free_ways(alt_row_r);
  assign sec_free       = em_free_ways(sec_row_r);
  assign o_alt_free     = |alt_free;
  assign o_alt_free_way = EM_WAY_W'(em_first_set(EM_CANDIDATES'(alt_free)));
  assign o_sec_free     = |sec_free;
  assign o_sec_free_way = EM_WAY_W'(em_first_set(EM_CANDIDATES'(sec_free)));
  assign o_victim_index = place_index(vic_sub, home_bucket_r[vic_sub], i_vic[EM_WAY_W-1:0]);

  always_comb begin
    o_cam_first_free = '0;
    for (int idx = N_CAM - 1; idx >= 0; idx--) begin
      cam_free[idx] = !i_cam_entries[idx].valid;
      if (cam_free[idx]) o_cam_first_free = EM_CAM_IDX_W'(idx);
    end
  end

  assign o_cam_free       = |cam_free;
  assign o_cam_free_index = cam_index(o_cam_first_free);

  // ------------------------------------------------------------------------------------------
  // Commit steps
  // ------------------------------------------------------------------------------------------

  logic           plan_alt_sub;
  ita_mac_entry_t plan_victim;  // first victim, at the home place before the move
  ita_mac_entry_t plan_second;  // second victim, in the first victim's alternate row

  assign plan_alt_sub = !i_plan.sub;
  assign plan_victim  = home_row_r[i_plan.sub][i_plan.way];
  assign plan_second  = alt_row_r[i_plan.alt_way];

  // Rows of the step; the rows a move writes are in different sub-tables.
  always_comb begin
    o_dep_valid    = '0;
    o_dep_bucket   = home_bucket_r;
    o_dep_row      = home_row_r;
    o_cam_wr_valid = 1'b0;
    o_cam_wr_index = i_plan.cam[CAM_W-1:0];
    o_cam_wr_entry = i_wr_entry;
    o_commit_ready = 1'b0;
    unique case (i_plan.kind)
      EM_PLAN_MOVE1: begin
        o_commit_ready             = !(|i_pend_busy);
        o_dep_bucket[plan_alt_sub] = alt_bucket_r;
        o_dep_row[plan_alt_sub]    = em_row_set(alt_row_r, i_plan.alt_way, plan_victim);
        o_dep_row[i_plan.sub]      = em_row_set(home_row_r[i_plan.sub], i_plan.way, i_wr_entry);
        o_dep_valid                = {EM_SUBS{o_commit_ready}};
      end
      EM_PLAN_MOVE2: begin
        o_commit_ready             = !(|i_pend_busy);
        o_dep_bucket[i_plan.sub]   = sec_bucket_r;
        o_dep_row[i_plan.sub]      = em_row_set(sec_row_r, i_plan.sec_way, plan_second);
        o_dep_bucket[plan_alt_sub] = alt_bucket_r;
        o_dep_row[plan_alt_sub]    = em_row_set(alt_row_r, i_plan.alt_way, plan_victim);
        o_dep_valid                = {EM_SUBS{o_commit_ready}};
      end
      EM_PLAN_CAM: begin
        o_commit_ready = 1'b1;
        o_cam_wr_valid = i_commit;
      end
      default: begin
        o_commit_ready          = !i_pend_busy[i_plan.sub];
        o_dep_row[i_plan.sub]   = em_row_set(home_row_r[i_plan.sub], i_plan.way, i_wr_entry);
        o_dep_valid[i_plan.sub] = o_commit_ready;
      end
    endcase
    if (!i_commit) begin
      o_dep_valid = '0;
    end
  end

  // Hit bits set after the step: the places that received an entry.
  always_comb begin
    o_set_total = {1'b0, i_wr_entry.valid};
    o_set_index = place_index(i_plan.sub, home_bucket_r[i_plan.sub], i_plan.way);
    unique case (i_plan.kind)
      EM_PLAN_MOVE1: begin
        o_set_total = 2'd2;
        if (i_set_count == 2'd0) begin
          o_set_index = place_index(plan_alt_sub, alt_bucket_r, i_plan.alt_way);
        end
      end
      EM_PLAN_MOVE2: begin
        o_set_total = 2'd2;
        o_set_index = (i_set_count == 2'd0) ? place_index(i_plan.sub, sec_bucket_r, i_plan.sec_way)
            : place_index(plan_alt_sub, alt_bucket_r, i_plan.alt_way);
      end
      EM_PLAN_CAM: o_set_index = cam_index(i_plan.cam);
      default:     ;
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A cuckoo step moves valid victims onto free places only.
  property p_move1_places;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_commit && (i_plan.kind == EM_PLAN_MOVE1)
    |-> plan_victim.valid && !alt_row_r[i_plan.alt_way].valid;
  endproperty
  a_move1_places :
  assert property (p_move1_places)
  else $error("%m: one-move step onto an occupied place or of an empty victim");

  property p_move2_places;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_commit && (i_plan.kind == EM_PLAN_MOVE2)
    |-> plan_victim.valid && plan_second.valid && !sec_row_r[i_plan.sec_way].valid;
  endproperty
  a_move2_places :
  assert property (p_move2_places)
  else $error("%m: two-move step onto an occupied place or of an empty victim");

  // Deposits only in the commit step, and a CAM step writes no bucket row.
  property p_deposit_in_commit;
    @(posedge i_clk) disable iff (!i_rst_n)
    (|o_dep_valid || o_cam_wr_valid) |-> i_commit && !(|o_dep_valid && o_cam_wr_valid);
  endproperty
  a_deposit_in_commit :
  assert property (p_deposit_in_commit)
  else $error("%m: deposit outside the commit step, or a bucket and a CAM write together");
`endif

endmodule
