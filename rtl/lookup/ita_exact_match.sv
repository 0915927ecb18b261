// ita_exact_match: MAC/VLAN exact-match engine. Each request carries a destination and a
// source key {VID, MAC}; each key is looked up in its two candidate buckets (sub-table 0 at
// CRC-32 of the key, sub-table 1 at CRC-32C, 4 ways each) and in the overflow CAM. The
// response gives the destination port, and the source entry's port, static bit and index;
// the action resolver commits a source hit's index after the packet's end (none for a packet
// cut by a port reset), and the commit sets the entry's hit bit. Table writes (CPU accesses,
// learns, cuckoo moves) are sequenced by ita_em_ctrl, read through probes in idle slots and
// written through pending rows with read-after-write forwarding (ita_em_buckets). Learns pass an
// input register and a duplicate filter into a learn queue (ita_em_learn_in; o_learn_lost is a
// register, two cycles after the learn's pulse); the aging sweeper (ita_em_age) offers one age
// step per entry index; ita_em_learn_stats counts learn and age events and learned entries.
// Pipeline: stage 0 key select and hashes; stage 1 RAM read, CAM compare, forwarding compare;
// stage 2 way compares, CAM first match; stage 3 first hit and entry index; stage 4 response.
// A hit-bit commit is registered at the input and written in the next cycle.
// Latency: EM_LATENCY = 4 cycles from i_req_valid to o_rsp_valid, one request per cycle,
// never stalled. Handshakes: lookups valid only; i_learn_valid pulse, always taken (filtered
// or lost learns are counted); i_hit_set_valid pulse, always taken; i_tbl_req/o_tbl_rsp
// pulses (TBL_MAC, TBL_MAC_HIT).
module ita_exact_match
  import ita_pkg::*;
  import ita_em_pkg::*;
#(
    parameter  ita_cfg_t    CFG = ITA_CFG_EDGE_SWITCH,
    localparam int unsigned NA  = ita_num_all_ports(CFG)
) (
    input logic i_clk,
    input logic i_rst_n,
    // lookups: valid only, fixed latency EM_LATENCY, one per cycle
    input logic i_req_valid,
    input ita_em_req_t i_req,
    output logic o_rsp_valid,
    output ita_em_rsp_t o_rsp,
    // hardware learning
    input logic i_learn_valid,
    input ita_learn_req_t i_learn,
    // source hit-bit commits from the action resolver, at most one per cycle
    input logic i_hit_set_valid,
    input logic [MAC_INDEX_W-1:0] i_hit_set_index,
    // learning and aging configuration, counters (core clock)
    input ita_port_cfg_t [NA-1:0] i_port_cfg,
    input ita_age_cfg_t i_age_cfg,
    output ita_learn_stats_t o_learn_stats,
    output logic o_learn_lost,  // pulse: a learn lost at the full queue
    // table access (TBL_MAC, TBL_MAC_HIT)
    input ita_tbl_req_t i_tbl_req,
    output ita_tbl_rsp_t o_tbl_rsp,
    // events
    output logic o_insert_fail  // pulse: an insert (CPU or learn) found no room
);

  localparam int unsigned EM_LATENCY_CYCLES = EM_LATENCY;
  localparam int unsigned N_ENT = CFG.mac_entries;
  localparam int unsigned N_CAM = CFG.mac_cam_entries;
  localparam int unsigned BKT_W = em_bucket_w(CFG);
  localparam int unsigned CAM_W = em_cam_w(CFG);
  localparam int unsigned DST = EM_COPY_DST;
  localparam int unsigned SRC = EM_COPY_SRC;

  // ------------------------------------------------------------------------------------------
  // Parameter checks
  // ------------------------------------------------------------------------------------------

  if (!ita_cfg_legal(CFG)) begin : g_check_cfg
    $error("%m: illegal configuration record");
  end
  if (N_ENT + N_CAM > (1 << MAC_INDEX_W)) begin : g_check_index
    $error("%m: %0d entries do not fit MAC_INDEX_W", N_ENT + N_CAM);
  end

  // Lowest set bit of a CAM match vector, one-hot.
  function automatic logic [N_CAM-1:0] cam_first(logic [N_CAM-1:0] match);
    logic [N_CAM-1:0] below;
    below[0] = 1'b0;
    for (int unsigned idx = 1; idx < N_CAM; idx++) begin
      below[idx] = below[idx-1] | match[idx-1];
    end
    return match & ~below;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Stage 0: key select and hashes
  // ------------------------------------------------------------------------------------------

  // Control sequencer probes.
  logic                                                 prb_valid;
  logic                                                 prb_direct;
  ita_mac_key_t                                         prb_key;
  logic         [    BKT_W-1:0]                         prb_bucket;
  logic                                                 prb_take;

  ita_mac_key_t [EM_COPIES-1:0]                         s0_key;
  logic         [EM_COPIES-1:0][EM_SUBS-1:0][BKT_W-1:0] s0_hash;
  logic         [EM_COPIES-1:0][EM_SUBS-1:0][BKT_W-1:0] s0_bucket;

  // The ingress port travels with the request for the resolver's use only.
  logic                                                 unused_req_port;
  assign unused_req_port = ^i_req.src_port;

  // A probe enters only in a slot without a request: lookups are never delayed. The source
  // copies read the probe key's rows in a probe's slot (nothing uses them), so that no RAM is
  // read at an address hashed from a request register that no request has loaded.
  assign prb_take        = prb_valid && !i_req_valid;
  assign s0_key[DST]     = i_req_valid ? i_req.dst_key : prb_key;
  assign s0_key[SRC]     = i_req_valid ? i_req.src_key : prb_key;

  for (genvar copy = 0; copy < EM_COPIES; copy++) begin : g_hash_copy
    for (genvar sub = 0; sub < EM_SUBS; sub++) begin : g_hash_sub
      ita_em_hash #(
          .POLY (sub == 0 ? EM_POLY_CRC32 : EM_POLY_CRC32C),
          .OUT_W(BKT_W)
      ) u_hash (
          .i_key (s0_key[copy]),
          .o_hash(s0_hash[copy][sub])
      );

      if (copy == DST) begin : g_direct
        assign s0_bucket[copy][sub] = (prb_take && prb_direct) ? prb_bucket : s0_hash[copy][sub];
      end else begin : g_hashed
        assign s0_bucket[copy][sub] = s0_hash[copy][sub];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 1: RAM read, CAM compare
  // ------------------------------------------------------------------------------------------

  logic                                                 s1_req_r;
  logic                                                 s1_prb_r;
  ita_mac_key_t [EM_COPIES-1:0]                         s1_key_r;
  logic         [EM_COPIES-1:0][EM_SUBS-1:0][BKT_W-1:0] s1_bucket_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_req_r <= 1'b0;
      s1_prb_r <= 1'b0;
    end else begin
      s1_req_r <= i_req_valid;
      s1_prb_r <= prb_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_req_valid || prb_take) begin
      s1_key_r    <= s0_key;
      s1_bucket_r <= s0_bucket;
    end
  end

  // Bucket memory: reads in stage 1, forwarded rows in stage 2.
  em_row_t [EM_COPIES-1:0][EM_SUBS-1:0] s2_row;
  logic    [  EM_SUBS-1:0]              dep_valid;
  logic    [  EM_SUBS-1:0][  BKT_W-1:0] dep_bucket;
  em_row_t [  EM_SUBS-1:0]              dep_row;
  logic    [  EM_SUBS-1:0]              pend_busy;
  logic                                 init_done;

  ita_em_buckets #(
      .CFG(CFG)
  ) u_buckets (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rd_valid      (s1_req_r || s1_prb_r),
      .i_rd_valid_next (i_req_valid || prb_take),
      .i_rd_bucket     (s1_bucket_r),
      .i_rd_bucket_next(s0_bucket),
      .o_row           (s2_row),
      .i_dep_valid     (dep_valid),
      .i_dep_bucket    (dep_bucket),
      .i_dep_row       (dep_row),
      .o_pend_busy     (pend_busy),
      .o_init_done     (init_done)
  );

  // CAM: compared in the same cycle as the bucket read, so that a CAM write and a bucket
  // deposit become visible to the same requests (those whose stage 1 is in the write's cycle
  // or later).
  logic                                      cam_wr_valid;
  logic           [    CAM_W-1:0]            cam_wr_index;
  ita_mac_entry_t                            cam_wr_entry;
  ita_mac_entry_t [    N_CAM-1:0]            cam_entries;
  logic           [EM_COPIES-1:0][N_CAM-1:0] s1_cam_match;

  ita_em_cam #(
      .CFG(CFG)
  ) u_cam (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_key     (s1_key_r),
      .o_match   (s1_cam_match),
      .i_wr_valid(cam_wr_valid),
      .i_wr_index(cam_wr_index),
      .i_wr_entry(cam_wr_entry),
      .o_entries (cam_entries)
  );

  // ------------------------------------------------------------------------------------------
  // Stage 2: way compares, CAM first match
  // ------------------------------------------------------------------------------------------

  logic                                                 s2_req_r;
  logic                                                 s2_prb_r;
  ita_mac_key_t [EM_COPIES-1:0]                         s2_key_r;
  logic         [EM_COPIES-1:0][EM_SUBS-1:0][BKT_W-1:0] s2_bucket_r;
  logic         [EM_COPIES-1:0][  N_CAM-1:0]            s2_cam_match_r;
  // The CAM's data fields as they were at the compare (a write in the compare cycle
  // included): a CAM write right after the compare must not change the port returned.
  ita_port_t    [    N_CAM-1:0]                         s2_cam_port_r;
  logic         [    N_CAM-1:0]                         s2_cam_static_r;
  em_dact_t     [    N_CAM-1:0]                         s2_cam_dact_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_req_r <= 1'b0;
      s2_prb_r <= 1'b0;
    end else begin
      s2_req_r <= s1_req_r;
      s2_prb_r <= s1_prb_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_req_r || s1_prb_r) begin
      s2_key_r       <= s1_key_r;
      s2_bucket_r    <= s1_bucket_r;
      s2_cam_match_r <= s1_cam_match;
      for (int unsigned idx = 0; idx < N_CAM; idx++) begin
        if (cam_wr_valid && (cam_wr_index == CAM_W'(idx))) begin
          s2_cam_port_r[idx]   <= cam_wr_entry.port;
          s2_cam_static_r[idx] <= cam_wr_entry.is_static;
          s2_cam_dact_r[idx]   <= em_dact(cam_wr_entry);
        end else begin
          s2_cam_port_r[idx]   <= cam_entries[idx].port;
          s2_cam_static_r[idx] <= cam_entries[idx].is_static;
          s2_cam_dact_r[idx]   <= em_dact(cam_entries[idx]);
        end
      end
    end
  end

  logic      [    EM_COPIES-1:0][EM_CANDIDATES-1:0] s2_way_hit;
  ita_port_t [    EM_COPIES-1:0][EM_CANDIDATES-1:0] s2_way_port;
  logic      [EM_CANDIDATES-1:0]                    s2_way_static;
  em_dact_t  [EM_CANDIDATES-1:0]                    s2_way_dact;  // destination key only
  em_dact_t                                         s2_cam_dact;
  logic      [    EM_COPIES-1:0][        N_CAM-1:0] s2_cam_onehot;
  logic      [    EM_COPIES-1:0]                    s2_cam_hit;
  ita_port_t [    EM_COPIES-1:0]                    s2_cam_port;
  logic                                             s2_cam_static;
  logic      [    EM_COPIES-1:0][        CAM_W-1:0] s2_cam_index;

  // Candidate c = sub * EM_WAYS + way: sub-table 0 first, as in the entry index.
  always_comb begin
    for (int unsigned copy = 0; copy < EM_COPIES; copy++) begin
      for (int unsigned sub = 0; sub < EM_SUBS; sub++) begin
        for (int unsigned way = 0; way < EM_WAYS; way++) begin
          s2_way_hit[copy][sub*EM_WAYS+way] = s2_row[copy][sub][way].valid
              && (s2_row[copy][sub][way].key == s2_key_r[copy]);
          s2_way_port[copy][sub*EM_WAYS+way] = s2_row[copy][sub][way].port;
        end
      end
    end
    for (int unsigned sub = 0; sub < EM_SUBS; sub++) begin
      for (int unsigned way = 0; way < EM_WAYS; way++) begin
        s2_way_dact[sub*EM_WAYS+way] = em_dact(s2_row[DST][sub][way]);
      end
    end
    for (int unsigned sub = 0; sub < EM_SUBS; sub++) begin
      for (int unsigned way = 0; way < EM_WAYS; way++) begin
        s2_way_static[sub*EM_WAYS+way] = s2_row[SRC][sub][way].is_static;
      end
    end
  end

  // The CAM match with the lowest index wins (duplicates only arise from writes by index).
  always_comb begin
    s2_cam_static = 1'b0;
    s2_cam_dact   = '0;
    for (int unsigned copy = 0; copy < EM_COPIES; copy++) begin
      s2_cam_onehot[copy] = cam_first(s2_cam_match_r[copy]);
      s2_cam_hit[copy]    = |s2_cam_match_r[copy];
      s2_cam_port[copy]   = '0;
      s2_cam_index[copy]  = '0;
      for (int unsigned idx = 0; idx < N_CAM; idx++) begin
        if (s2_cam_onehot[copy][idx]) begin
          s2_cam_port[copy]  = s2_cam_port[copy] | s2_cam_port_r[idx];
          s2_cam_index[copy] = s2_cam_index[copy] | CAM_W'(idx);
          if (copy == SRC) s2_cam_static = s2_cam_static | s2_cam_static_r[idx];
          if (copy == DST) s2_cam_dact = s2_cam_dact | s2_cam_dact_r[idx];
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 3: first hit and entry index
  // ------------------------------------------------------------------------------------------

  logic                                                        s3_req_r;
  logic                                                        s3_prb_r;
  logic      [    EM_COPIES-1:0][EM_CANDIDATES-1:0]            s3_way_hit_r;
  ita_port_t [    EM_COPIES-1:0][EM_CANDIDATES-1:0]            s3_way_port_r;
  logic      [EM_CANDIDATES-1:0]                               s3_way_static_r;
  logic      [    EM_COPIES-1:0]                               s3_cam_hit_r;
  ita_port_t [    EM_COPIES-1:0]                               s3_cam_port_r;
  logic                                                        s3_cam_static_r;
  em_dact_t  [EM_CANDIDATES-1:0]                               s3_way_dact_r;
  em_dact_t                                                    s3_cam_dact_r;
  logic      [    EM_COPIES-1:0][        CAM_W-1:0]            s3_cam_index_r;
  logic      [    EM_COPIES-1:0][      EM_SUBS-1:0][BKT_W-1:0] s3_bucket_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_req_r <= 1'b0;
      s3_prb_r <= 1'b0;
    end else begin
      s3_req_r <= s2_req_r;
      s3_prb_r <= s2_prb_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_req_r || s2_prb_r) begin
      s3_way_hit_r    <= s2_way_hit;
      s3_way_port_r   <= s2_way_port;
      s3_way_static_r <= s2_way_static;
      s3_cam_hit_r    <= s2_cam_hit;
      s3_cam_port_r   <= s2_cam_port;
      s3_cam_static_r <= s2_cam_static;
      s3_way_dact_r   <= s2_way_dact;
      s3_cam_dact_r   <= s2_cam_dact;
      s3_cam_index_r  <= s2_cam_index;
      s3_bucket_r     <= s2_bucket_r;
    end
  end

  logic      [  EM_COPIES-1:0]                s3_way_any;
  logic      [  EM_COPIES-1:0][EM_CAND_W-1:0] s3_way_first;
  logic      [  EM_COPIES-1:0]                s3_hit;
  ita_port_t [  EM_COPIES-1:0]                s3_port;
  logic      [MAC_INDEX_W-1:0]                s3_src_index;
  logic      [MAC_INDEX_W-1:0]                s3_dst_index;
  logic                                       s3_src_static;
  logic                                       s3_first_sub;
  em_dact_t                                   s3_dst_dact;

  // Bucket ways before the CAM, lowest candidate first.
  always_comb begin
    for (int unsigned copy = 0; copy < EM_COPIES; copy++) begin
      s3_way_any[copy] = |s3_way_hit_r[copy];
      s3_way_first[copy] = em_first_set(s3_way_hit_r[copy]);
      s3_hit[copy] = s3_way_any[copy] || s3_cam_hit_r[copy];
      s3_port[copy] = s3_way_any[copy] ? s3_way_port_r[copy][s3_way_first[copy]]
                    : (s3_cam_hit_r[copy] ? s3_cam_port_r[copy] : '0);
    end
    s3_first_sub = s3_way_first[SRC][EM_CAND_W-1];
    s3_dst_dact = s3_way_any[DST] ? s3_way_dact_r[s3_way_first[DST]]
                : (s3_cam_hit_r[DST] ? s3_cam_dact_r : '0);
    s3_src_static = s3_way_any[SRC] ? s3_way_static_r[s3_way_first[SRC]]
                  : (s3_cam_hit_r[SRC] && s3_cam_static_r);
    if (s3_way_any[SRC]) begin
      s3_src_index = MAC_INDEX_W'({
        s3_first_sub, s3_bucket_r[SRC][s3_first_sub], s3_way_first[SRC][EM_WAY_W-1:0]
      });
    end else if (s3_cam_hit_r[SRC]) begin
      s3_src_index = MAC_INDEX_W'(N_ENT) + MAC_INDEX_W'(s3_cam_index_r[SRC]);
    end else begin
      s3_src_index = '0;
    end
    // The destination index is reported to the packet tracer only.
    if (s3_way_any[DST]) begin
      s3_dst_index = MAC_INDEX_W'({
        s3_way_first[DST][EM_CAND_W-1],
        s3_bucket_r[DST][s3_way_first[DST][EM_CAND_W-1]],
        s3_way_first[DST][EM_WAY_W-1:0]
      });
    end else if (s3_cam_hit_r[DST]) begin
      s3_dst_index = MAC_INDEX_W'(N_ENT) + MAC_INDEX_W'(s3_cam_index_r[DST]);
    end else begin
      s3_dst_index = '0;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 4: response; hit-bit commits
  // ------------------------------------------------------------------------------------------

  logic                          rsp_valid_r;
  ita_em_rsp_t                   rsp_r;
  logic                          set_valid_r;
  logic        [MAC_INDEX_W-1:0] set_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
      set_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= s3_req_r;
      set_valid_r <= i_hit_set_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_req_r) begin
      rsp_r.dst_hit    <= s3_hit[DST];
      rsp_r.dst_port   <= s3_port[DST];
      rsp_r.dst_mcast  <= s3_dst_dact.mcast;
      rsp_r.dst_group  <= s3_dst_dact.group;
      rsp_r.dst_mirror <= s3_dst_dact.mirror;
      rsp_r.src_hit    <= s3_hit[SRC];
      rsp_r.src_port   <= s3_port[SRC];
      rsp_r.src_static <= s3_src_static;
      rsp_r.src_index  <= s3_src_index;
      rsp_r.dst_index  <= s3_dst_index;
    end
  end

  // The commit arrives from the resolver's register and is registered again here, so that the
  // hit-bit RAM's write pins come from a register of this unit.
  always_ff @(posedge i_clk) begin
    if (i_hit_set_valid) begin
      set_index_r <= i_hit_set_index;
    end
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp       = rsp_r;

  // Hit bits.
  logic                   mnt_valid;
  logic [MAC_INDEX_W-1:0] mnt_index;
  logic                   mnt_value;
  logic                   hit_rd_req;
  logic [MAC_INDEX_W-1:0] hit_rd_index;
  logic                   hit_rd_valid;
  logic                   hit_rd_bit;
  logic                   hit_busy;

  ita_em_hitbits #(
      .CFG(CFG)
  ) u_hitbits (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_set_valid(set_valid_r),
      .i_set_index(set_index_r),
      .i_mnt_valid(mnt_valid),
      .i_mnt_index(mnt_index),
      .i_mnt_value(mnt_value),
      .i_rd_valid (hit_rd_req),
      .i_rd_index (hit_rd_index),
      .o_rd_valid (hit_rd_valid),
      .o_rd_bit   (hit_rd_bit),
      .o_busy     (hit_busy)
  );

  // ------------------------------------------------------------------------------------------
  // Learn queue and control sequencer
  // ------------------------------------------------------------------------------------------

  logic           lq_valid;
  ita_learn_req_t lq_head;
  logic           lq_pop;
  logic           evt_filtered;
  logic           evt_lost_queue;

  ita_em_learn_in u_learn_in (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_learn_valid (i_learn_valid),
      .i_learn       (i_learn),
      .o_lq_valid    (lq_valid),
      .o_lq_head     (lq_head),
      .i_lq_pop      (lq_pop),
      .o_evt_filtered(evt_filtered),
      .o_evt_lost    (evt_lost_queue),
      .o_learn_lost  (o_learn_lost)
  );

  // Aging sweeper.
  logic                   age_valid;
  logic [MAC_INDEX_W-1:0] age_index;
  logic                   age_done;
  logic                   age_busy;
  logic                   evt_sweep;

  ita_em_age #(
      .CFG(CFG)
  ) u_age (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_age_cfg   (i_age_cfg),
      .o_step_valid(age_valid),
      .o_step_index(age_index),
      .i_step_done (age_done),
      .o_busy      (age_busy),
      .o_evt_sweep (evt_sweep)
  );

  // Learn and age counters, learned entries per port.
  logic      [        NA-1:0] at_limit;
  logic                       add_valid;
  ita_port_t                  add_port;
  logic                       sub_valid;
  ita_port_t                  sub_port;
  logic      [LEARN_EVTS-1:0] learn_evt;

  ita_em_learn_stats #(
      .CFG(CFG)
  ) u_learn_stats (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_evt      (learn_evt),
      .i_add_valid(add_valid),
      .i_add_port (add_port),
      .i_sub_valid(sub_valid),
      .i_sub_port (sub_port),
      .i_port_cfg (i_port_cfg),
      .o_at_limit (at_limit),
      .o_stats    (o_learn_stats),
      .i_age_busy (age_busy)
  );

  assign learn_evt[LEARN_EVT_FILTERED]   = evt_filtered;
  assign learn_evt[LEARN_EVT_LOST_QUEUE] = evt_lost_queue;
  assign learn_evt[LEARN_EVT_AGE_SWEEP]  = evt_sweep;

  ita_em_ctrl #(
      .CFG(CFG)
  ) u_ctrl (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_tbl_req       (i_tbl_req),
      .o_tbl_rsp       (o_tbl_rsp),
      .o_insert_fail   (o_insert_fail),
      .i_learn_valid   (lq_valid),
      .i_learn         (lq_head),
      .o_learn_pop     (lq_pop),
      .i_at_limit      (at_limit),
      .i_age_valid     (age_valid),
      .i_age_index     (age_index),
      .o_age_done      (age_done),
      .o_add_valid     (add_valid),
      .o_add_port      (add_port),
      .o_sub_valid     (sub_valid),
      .o_sub_port      (sub_port),
      .o_evt_new       (learn_evt[LEARN_EVT_NEW]),
      .o_evt_move      (learn_evt[LEARN_EVT_MOVE]),
      .o_evt_lost_limit(learn_evt[LEARN_EVT_LOST_LIMIT]),
      .o_evt_lost_full (learn_evt[LEARN_EVT_LOST_FULL]),
      .o_evt_age_del   (learn_evt[LEARN_EVT_AGE_DEL]),
      .i_init_done     (init_done),
      .o_prb_valid     (prb_valid),
      .o_prb_direct    (prb_direct),
      .o_prb_key       (prb_key),
      .o_prb_bucket    (prb_bucket),
      .i_prb_take      (prb_take),
      .i_prb_rows_valid(s2_prb_r),
      .i_prb_rows      (s2_row[DST]),
      .i_prb_bucket    (s2_bucket_r[DST]),
      .i_prb_hits_valid(s3_prb_r),
      .i_prb_way_hit   (s3_way_hit_r[DST]),
      .i_prb_cam_hit   (s3_cam_hit_r[DST]),
      .i_prb_cam_index (s3_cam_index_r[DST]),
      .o_dep_valid     (dep_valid),
      .o_dep_bucket    (dep_bucket),
      .o_dep_row       (dep_row),
      .i_pend_busy     (pend_busy),
      .o_cam_wr_valid  (cam_wr_valid),
      .o_cam_wr_index  (cam_wr_index),
      .o_cam_wr_entry  (cam_wr_entry),
      .i_cam_entries   (cam_entries),
      .o_mnt_valid     (mnt_valid),
      .o_mnt_index     (mnt_index),
      .o_mnt_value     (mnt_value),
      .o_hit_rd_valid  (hit_rd_req),
      .o_hit_rd_index  (hit_rd_index),
      .i_hit_rd_valid  (hit_rd_valid),
      .i_hit_rd_bit    (hit_rd_bit),
      .i_hit_busy      (hit_busy)
  );

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Request history, reset with the pipeline.
  logic [EM_LATENCY_CYCLES-1:0] req_hist_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_hist_r <= '0;
    end else begin
      req_hist_r <= {req_hist_r[EM_LATENCY_CYCLES-2:0], i_req_valid};
    end
  end

  property p_fixed_latency;
    @(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid == req_hist_r[EM_LATENCY_CYCLES-1];
  endproperty
  a_fixed_latency :
  assert property (p_fixed_latency)
  else $error("%m: response not exactly %0d cycles after its request", EM_LATENCY_CYCLES);

  property p_slot_single_use;
    @(posedge i_clk) disable iff (!i_rst_n) !(s1_req_r && s1_prb_r);
  endproperty
  a_slot_single_use :
  assert property (p_slot_single_use)
  else $error("%m: a probe shares a slot with a request");

  property p_src_index_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid && o_rsp.src_hit |-> (32'(o_rsp.src_index) < N_ENT + N_CAM);
  endproperty
  a_src_index_range :
  assert property (p_src_index_range)
  else $error("%m: source index beyond the table");

  property p_hit_set_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_hit_set_valid |-> (32'(i_hit_set_index) < N_ENT + N_CAM);
  endproperty
  a_hit_set_range :
  assert property (p_hit_set_range)
  else $error("%m: hit-bit commit beyond the table");

  property p_cam_onehot;
    @(posedge i_clk) disable iff (!i_rst_n) (s2_req_r || s2_prb_r) |-> $onehot0(
        s2_cam_onehot[DST]
    ) && $onehot0(
        s2_cam_onehot[SRC]
    );
  endproperty
  a_cam_onehot :
  assert property (p_cam_onehot)
  else $error("%m: CAM first match not one-hot");
`endif

endmodule
