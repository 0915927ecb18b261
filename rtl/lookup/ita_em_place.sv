// ita_em_place: placement datapath of the exact-match control (ita_em_ctrl). Captures the rows
// and hit vector of the operation's own probe (the home rows of its key or index), evaluates
// them (the found entry and its place, the entry a direct access indexes, the free home place
// of the less loaded home bucket, the first free CAM entry), and turns the commit plan of
// ita_em_ctrl into one bucket deposit or one CAM write and the place whose hit bit it sets.
// Latency: captures one cycle after the pipeline presents the probe rows (stage 2) and hits
// (stage 3); all evaluations and commit outputs are combinational from the captured rows and
// the sequencer's registers.
// Handshakes: none of its own; a deposit is offered only while i_commit, which the sequencer
// raises only when the pending register the step needs is free (o_commit_ready).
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
    input logic [MAC_INDEX_W-1:0] i_op_index,  // index of a direct access
    input logic i_commit,  // the commit step writes in this cycle
    input em_plan_t i_plan,
    input ita_mac_entry_t i_wr_entry,  // entry written at the home place or the CAM entry
    // results of the operation's probe from the lookup pipeline
    input logic i_prb_rows_valid,  // the operation's probe in stage 2
    input em_row_t [EM_SUBS-1:0] i_prb_rows,
    input logic [EM_SUBS-1:0][BKT_W-1:0] i_prb_bucket,
    input logic i_prb_hits_valid,  // the operation's probe in stage 3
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
    output logic [EM_SUBS-1:0][BKT_W-1:0] o_home_bucket,  // the probed bucket of each sub-table
    output logic o_home_free,  // a free way in either home row
    output logic o_free_sub,  // the home bucket with more free ways, sub-table 0 on a tie
    output logic [EM_WAY_W-1:0] o_free_way,
    output logic [MAC_INDEX_W-1:0] o_free_index,
    // evaluation of the CAM
    output logic o_cam_free,  // a free CAM entry
    output logic [EM_CAM_IDX_W-1:0] o_cam_first_free,
    output logic [MAC_INDEX_W-1:0] o_cam_free_index,
    // commit step
    output logic o_commit_ready,  // the step's pending register is free
    output logic [MAC_INDEX_W-1:0] o_set_index,  // place whose hit bit the step sets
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

  em_row_t [      EM_SUBS-1:0]            home_row_r;
  logic    [      EM_SUBS-1:0][BKT_W-1:0] home_bucket_r;
  logic    [EM_CANDIDATES-1:0]            home_hit_r;
  logic                                   home_cam_hit_r;
  logic    [        CAM_W-1:0]            home_cam_index_r;

  // Only the operation's own probe is captured (the search's rows go to ita_em_search).
  always_ff @(posedge i_clk) begin
    if (i_prb_rows_valid) begin
      home_row_r    <= i_prb_rows;
      home_bucket_r <= i_prb_bucket;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_prb_hits_valid) begin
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
  assign o_home_bucket = home_bucket_r;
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

  // Free home place: the lowest free way of the home bucket with more free ways (sub-table 0
  // when both have as many), so that the two sub-tables fill evenly.
  assign free0        = em_free_ways(home_row_r[0]);
  assign free1        = em_free_ways(home_row_r[1]);
  assign o_home_free  = |free0 || |free1;
  assign o_free_sub   = (em_count_ways(free1) > em_count_ways(free0));
  assign o_free_way   = EM_WAY_W'(em_first_set(EM_CANDIDATES'(o_free_sub ? free1 : free0)));
  assign o_free_index = place_index(o_free_sub, home_bucket_r[o_free_sub], o_free_way);

  // ------------------------------------------------------------------------------------------
  // Evaluation of the CAM
  // ------------------------------------------------------------------------------------------

  logic [N_CAM-1:0] cam_free;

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
  // Commit step
  // ------------------------------------------------------------------------------------------

  always_comb begin
    o_dep_valid    = '0;
    o_dep_bucket   = home_bucket_r;
    o_dep_row      = home_row_r;
    o_cam_wr_valid = 1'b0;
    o_cam_wr_index = i_plan.cam[CAM_W-1:0];
    o_cam_wr_entry = i_wr_entry;
    o_set_index    = place_index(i_plan.sub, home_bucket_r[i_plan.sub], i_plan.way);
    if (i_plan.kind == EM_PLAN_CAM) begin
      o_commit_ready = 1'b1;
      o_cam_wr_valid = i_commit;
      o_set_index    = cam_index(i_plan.cam);
    end else begin
      o_commit_ready          = !i_pend_busy[i_plan.sub];
      o_dep_row[i_plan.sub]   = em_row_set(home_row_r[i_plan.sub], i_plan.way, i_wr_entry);
      o_dep_valid[i_plan.sub] = i_commit;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A deposit only into a free pending register, and a CAM step writes no bucket row.
  property p_deposit_when_free;
    @(posedge i_clk) disable iff (!i_rst_n) |o_dep_valid |-> o_commit_ready && !o_cam_wr_valid;
  endproperty
  a_deposit_when_free :
  assert property (p_deposit_when_free)
  else $error("%m: deposit into a busy pending register, or a bucket and a CAM write together");
`endif

endmodule
