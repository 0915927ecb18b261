// ita_em_search: breadth-first search of the exact-match insert (step 3 of ita_em_ctrl's
// insert). Started when both home buckets of a key are full, it looks for a free way within
// EM_SEARCH_DEPTH moves in a tree of buckets: level 0 holds the two home buckets, the children
// of a node are the alternate buckets of the four entries of its row (node 4n + w for way w of
// node n, in the other sub-table). The nodes of a level are read by probes by bucket index,
// one per idle lookup slot and several in flight; rows return in issue order, and four hash
// units write the children of each full row into the node table (flops). The first node with
// a free way, in level then number order, ends the search. The rows of its path are then read
// again and the moves deposited from the last to the first, each setting the hit bit of the
// place it fills, so that a moved entry is always in its old place, its new place or both.
// The new entry's home place (o_root_sub, o_root_way) is written by the sequencer.
// Latency: at most 170 search probes and 3 path reads, each in an idle slot; then one cycle per
// move once its pending register and the hit-bit port are free; o_done one cycle later.
// Handshakes: i_start pulse while idle; o_done pulse with o_found; o_prb_valid held until
// i_prb_take; a deposit only while the pending register of its sub-table is free.
module ita_em_search
  import ita_pkg::*;
  import ita_em_pkg::*;
#(
    parameter  ita_cfg_t    CFG   = ITA_CFG_EDGE_SWITCH,
    localparam int unsigned BKT_W = em_bucket_w(CFG)
) (
    input logic i_clk,
    input logic i_rst_n,
    // search request and result
    input logic i_start,  // pulse: both home buckets are full
    input logic [EM_SUBS-1:0][BKT_W-1:0] i_home_bucket,  // the key's bucket in each sub-table
    output logic o_done,  // pulse: the search (and its moves) ended
    output logic o_found,  // a path was found and moved; valid with o_done
    output logic o_root_sub,  // home place freed for the new entry
    output logic [EM_WAY_W-1:0] o_root_way,
    // probes by bucket index into the lookup pipeline
    output logic o_prb_valid,
    output logic [BKT_W-1:0] o_prb_bucket,
    input logic i_prb_take,
    input logic i_prb_rows_valid,  // a probe in stage 2
    input em_row_t [EM_SUBS-1:0] i_prb_rows,
    input logic [EM_SUBS-1:0][BKT_W-1:0] i_prb_bucket,
    // bucket deposits of the moves
    output logic [EM_SUBS-1:0] o_dep_valid,
    output logic [EM_SUBS-1:0][BKT_W-1:0] o_dep_bucket,
    output em_row_t [EM_SUBS-1:0] o_dep_row,
    input logic [EM_SUBS-1:0] i_pend_busy,
    // hit bits of the places the moves fill
    output logic o_mnt_valid,
    output logic [MAC_INDEX_W-1:0] o_mnt_index,
    input logic i_hit_busy
);

  localparam int unsigned D = EM_SEARCH_DEPTH;
  localparam int unsigned NODE_W = EM_NODE_W;
  localparam int unsigned N_NODES = EM_NODES;

  if (D != 3 || NODE_W != 7 || N_NODES != 168) begin : g_check_depth
    $error("%m: the repeat check (grandparent only) covers paths of at most three moves");
  end
  if (EM_LEVEL_W != 2 || EM_SUBS != 2) begin : g_check_level
    $error("%m: level counter or sub-table count does not match the search");
  end

  // Sub-table of node id at a level: its home sub-table, inverted at odd levels.
  function automatic logic node_sub(logic [EM_LEVEL_W-1:0] level, logic [NODE_W-1:0] id);
    return id[2*level] ^ level[0];
  endfunction

  // Way of path position pos in the normalized path (home sub-table in the top bit).
  function automatic logic [EM_WAY_W-1:0] path_way(logic [NODE_W-1:0] path,
                                                   logic [EM_LEVEL_W-1:0] pos);
    return path[NODE_W-2-2*pos-:EM_WAY_W];
  endfunction

  // ------------------------------------------------------------------------------------------
  // Phase, level and issue pointer
  // ------------------------------------------------------------------------------------------

  em_search_e                             phase_r;
  logic       [EM_LEVEL_W-1:0]            level_r;  // level probed, or path position
  logic       [    NODE_W-1:0]            ptr_r;  // next node (LEVEL) or path row (READ)
  logic                                   issued_all_r;
  logic       [   EM_SUBS-1:0][BKT_W-1:0] home_bkt_r;
  logic                                   found_r;
  logic       [EM_LEVEL_W-1:0]            found_level_r;  // moves of the path found
  logic       [    NODE_W-1:0]            found_path_r;  // node number, home sub in the top
  logic       [  EM_WAY_W-1:0]            found_way_r;  // free way of the last bucket
  logic                                   done_r;
  logic                                   inflight;
  logic                                   level_end;
  logic                                   take;
  logic                                   advance;
  logic       [    NODE_W-1:0]            ptr_last;

  // Node table: bucket and dead bit of every node of levels 1 to D.
  logic       [   N_NODES-1:0][BKT_W-1:0] node_bkt_r;
  logic       [   N_NODES-1:0]            node_dead_r;

  // Node of the level at the issue pointer.
  logic       [     BKT_W-1:0]            cur_bkt;
  logic                                   cur_dead;
  logic                                   cur_sub;

  always_comb begin
    cur_bkt  = home_bkt_r[ptr_r[0]];
    cur_dead = 1'b0;
    for (int unsigned lv = 1; lv <= D; lv++) begin
      if (32'(level_r) == lv) begin
        cur_bkt  = node_bkt_r[em_level_base(lv)+(32'(ptr_r)&(em_level_nodes(lv)-1))];
        cur_dead = node_dead_r[em_level_base(lv)+(32'(ptr_r)&(em_level_nodes(lv)-1))];
      end
    end
  end

  // Path rows to read again: position 0 is the home bucket, position j the level-j node of the
  // path (its number is the top 1 + 2j bits of the normalized path).
  logic             path_root;
  logic [BKT_W-1:0] read_bkt;

  assign path_root = found_path_r[NODE_W-1];

  always_comb begin
    read_bkt = home_bkt_r[path_root];
    for (int unsigned lv = 1; lv < D; lv++) begin
      if (32'(ptr_r) == lv) begin
        read_bkt = node_bkt_r[em_level_base(lv)+32'(found_path_r>>(EM_WAY_W*(D-lv)))];
      end
    end
  end

  assign cur_sub = (phase_r == EM_SR_READ) ? (path_root ^ ptr_r[0]) : node_sub(level_r, ptr_r);
  assign ptr_last = (phase_r == EM_SR_READ) ? NODE_W'(found_level_r - 1'b1)
                                           : NODE_W'((EM_SUBS << (EM_WAY_W * level_r)) - 1);

  always_comb begin
    o_prb_valid  = 1'b0;
    o_prb_bucket = cur_bkt;
    if (phase_r == EM_SR_LEVEL) begin
      o_prb_valid = !issued_all_r && !found_r && !cur_dead;
    end else if (phase_r == EM_SR_READ) begin
      o_prb_valid  = !issued_all_r;
      o_prb_bucket = read_bkt;
    end
  end

  // A dead node of the level is passed over without a probe.
  assign take    = o_prb_valid && i_prb_take;
  assign advance = take || ((phase_r == EM_SR_LEVEL) && !issued_all_r && !found_r && cur_dead);

  // ------------------------------------------------------------------------------------------
  // Probe delay line (stage 1, stage 2) and capture of the returned row
  // ------------------------------------------------------------------------------------------

  logic                  d1_valid_r;
  logic    [ NODE_W-1:0] d1_id_r;
  logic                  d1_sub_r;
  logic                  d2_valid_r;
  logic    [ NODE_W-1:0] d2_id_r;
  logic                  d2_sub_r;
  logic                  cap_valid_r;
  logic    [ NODE_W-1:0] cap_id_r;
  logic                  cap_sub_r;
  em_row_t               cap_row_r;
  logic    [  BKT_W-1:0] cap_bkt_r;
  logic    [EM_WAYS-1:0] cap_free;
  logic                  cap_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_valid_r  <= 1'b0;
      d2_valid_r  <= 1'b0;
      cap_valid_r <= 1'b0;
    end else begin
      d1_valid_r  <= take;
      d2_valid_r  <= d1_valid_r;
      cap_valid_r <= d2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      d1_id_r  <= ptr_r;
      d1_sub_r <= cur_sub;
    end
    if (d1_valid_r) begin
      d2_id_r  <= d1_id_r;
      d2_sub_r <= d1_sub_r;
    end
    if (d2_valid_r) begin
      cap_id_r  <= d2_id_r;
      cap_sub_r <= d2_sub_r;
      cap_row_r <= i_prb_rows[d2_sub_r];
      cap_bkt_r <= i_prb_bucket[d2_sub_r];
    end
  end

  assign inflight = d1_valid_r || d2_valid_r || cap_valid_r;
  assign cap_free = em_free_ways(cap_row_r);
  assign cap_full = !(|cap_free);

  // ------------------------------------------------------------------------------------------
  // Children of a full row: alternate buckets of its entries, dead if equal to the grandparent
  // ------------------------------------------------------------------------------------------

  logic [EM_WAYS-1:0][EM_SUBS-1:0][BKT_W-1:0] child_hash;
  logic [EM_WAYS-1:0][BKT_W-1:0] child_bkt;
  logic [EM_WAYS-1:0] child_dead;
  logic [BKT_W-1:0] grand_bkt;  // bucket of the captured node's parent
  logic children_wr;  // the captured row of levels 0 to D-1 writes its children

  for (genvar way = 0; way < EM_WAYS; way++) begin : g_child
    for (genvar sub = 0; sub < EM_SUBS; sub++) begin : g_poly
      ita_em_hash #(
          .POLY (sub == 0 ? EM_POLY_CRC32 : EM_POLY_CRC32C),
          .OUT_W(BKT_W)
      ) u_hash (
          .i_key (cap_row_r[way].key),
          .o_hash(child_hash[way][sub])
      );
    end
    assign child_bkt[way]  = child_hash[way][!cap_sub_r];
    assign child_dead[way] = (level_r != '0) && (child_bkt[way] == grand_bkt);
  end

  always_comb begin
    grand_bkt = home_bkt_r[cap_id_r[2*level_r]];
    for (int unsigned lv = 1; lv + 1 < D; lv++) begin
      if (32'(level_r) == lv + 1) begin
        grand_bkt = node_bkt_r[em_level_base(lv)+32'(cap_id_r>>EM_WAY_W)];
      end
    end
  end

  assign children_wr = (phase_r == EM_SR_LEVEL) && cap_valid_r && cap_full && (32'(level_r) < D);

  // Entry i of level lv is child (i mod 4) of node i / 4 of level lv - 1: written from its
  // parent's captured row, or marked dead when its parent is passed over.
  always_ff @(posedge i_clk) begin
    for (int unsigned lv = 1; lv <= D; lv++) begin
      for (int unsigned idx = 0; idx < em_level_nodes(lv); idx++) begin
        if (children_wr && (32'(level_r) == lv - 1) && (32'(cap_id_r) == idx / EM_WAYS)) begin
          node_bkt_r[em_level_base(lv)+idx]  <= child_bkt[idx%EM_WAYS];
          node_dead_r[em_level_base(lv)+idx] <= child_dead[idx%EM_WAYS];
        end else if (advance && !take && (32'(level_r) == lv - 1)
                     && (32'(ptr_r) == idx / EM_WAYS)) begin
          node_dead_r[em_level_base(lv)+idx] <= 1'b1;
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Path found, rows of the path
  // ------------------------------------------------------------------------------------------

  em_row_t [D:0]            path_row_r;
  logic    [D:0][BKT_W-1:0] path_bkt_r;
  logic                     found_now;

  assign found_now = (phase_r == EM_SR_LEVEL) && cap_valid_r && !cap_full && !found_r;

  always_ff @(posedge i_clk) begin
    if (found_now) begin
      found_level_r       <= level_r;
      found_path_r        <= cap_id_r << (EM_WAY_W * (D - 32'(level_r)));
      found_way_r         <= EM_WAY_W'(em_first_set(EM_CANDIDATES'(cap_free)));
      path_row_r[level_r] <= cap_row_r;
      path_bkt_r[level_r] <= cap_bkt_r;
    end else if ((phase_r == EM_SR_READ) && cap_valid_r) begin
      path_row_r[cap_id_r[EM_LEVEL_W-1:0]] <= cap_row_r;
      path_bkt_r[cap_id_r[EM_LEVEL_W-1:0]] <= cap_bkt_r;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Moves, the last one first
  // ------------------------------------------------------------------------------------------

  logic                          move_sub;
  logic           [EM_WAY_W-1:0] move_way;  // way of the bucket at the path position that is filled
  ita_mac_entry_t                move_entry;  // entry of the previous position that moves in
  logic                          move_go;

  assign move_sub = path_root ^ level_r[0];
  assign move_way = (level_r == found_level_r) ? found_way_r : path_way(found_path_r, level_r);
  assign move_entry = path_row_r[level_r-1'b1][path_way(found_path_r, level_r-1'b1)];
  assign move_go = (phase_r == EM_SR_MOVE) && (level_r != '0)
                && !i_pend_busy[move_sub] && !i_hit_busy;

  always_comb begin
    o_dep_valid           = '0;
    o_dep_bucket          = {EM_SUBS{path_bkt_r[level_r]}};
    o_dep_row             = {EM_SUBS{em_row_set(path_row_r[level_r], move_way, move_entry)}};
    o_dep_valid[move_sub] = move_go;
    o_mnt_valid           = move_go;
    o_mnt_index           = MAC_INDEX_W'({move_sub, path_bkt_r[level_r], move_way});
  end

  // ------------------------------------------------------------------------------------------
  // Phase sequencing
  // ------------------------------------------------------------------------------------------

  assign level_end = issued_all_r && !inflight;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r      <= EM_SR_IDLE;
      level_r      <= '0;
      ptr_r        <= '0;
      issued_all_r <= 1'b0;
      found_r      <= 1'b0;
      done_r       <= 1'b0;
    end else begin
      done_r <= 1'b0;
      if (advance) begin
        if (ptr_r == ptr_last) begin
          issued_all_r <= 1'b1;
        end else begin
          ptr_r <= ptr_r + 1'b1;
        end
      end
      if (found_now) begin
        found_r <= 1'b1;
      end
      unique case (phase_r)
        EM_SR_IDLE: begin
          if (i_start) begin
            phase_r      <= EM_SR_LEVEL;
            level_r      <= '0;
            ptr_r        <= '0;
            issued_all_r <= 1'b0;
            found_r      <= 1'b0;
          end
        end
        EM_SR_LEVEL: begin
          // A found node ends the level once the probes issued after it have returned.
          if ((issued_all_r || found_r) && !inflight) begin
            ptr_r        <= '0;
            issued_all_r <= 1'b0;
            if (found_r) begin
              phase_r      <= EM_SR_READ;
              issued_all_r <= (found_level_r == '0);
            end else if (32'(level_r) == D) begin
              phase_r <= EM_SR_IDLE;
              done_r  <= 1'b1;
            end else begin
              level_r <= level_r + 1'b1;
            end
          end
        end
        EM_SR_READ: begin
          if (level_end) begin
            phase_r <= EM_SR_MOVE;
            level_r <= found_level_r;
          end
        end
        default: begin
          if (level_r == '0) begin
            phase_r <= EM_SR_IDLE;
            done_r  <= 1'b1;
          end else if (move_go) begin
            level_r <= level_r - 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      home_bkt_r <= i_home_bucket;
    end
  end

  assign o_done     = done_r;
  assign o_found    = found_r;
  assign o_root_sub = path_root;
  assign o_root_way = (found_level_r == '0) ? found_way_r : path_way(found_path_r, '0);

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_rows_in_line;
    @(posedge i_clk) disable iff (!i_rst_n)
    (phase_r != EM_SR_IDLE) |-> (i_prb_rows_valid == d2_valid_r);
  endproperty
  a_rows_in_line :
  assert property (p_rows_in_line)
  else $error("%m: probe rows out of line with the search's delay line");

  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> (phase_r == EM_SR_IDLE);
  endproperty
  a_start_idle :
  assert property (p_start_idle)
  else $error("%m: search started while one runs");

  // Each move takes a valid entry onto a free place (the last) or the place of the entry that
  // moved on in the step before.
  property p_move_valid;
    @(posedge i_clk) disable iff (!i_rst_n)
    move_go |-> move_entry.valid
        && ((level_r != found_level_r) || !path_row_r[level_r][found_way_r].valid);
  endproperty
  a_move_valid :
  assert property (p_move_valid)
  else $error("%m: move of an empty entry or onto an occupied place");

  // No bucket twice on the path found: positions two apart share a sub-table.
  property p_path_distinct;
    @(posedge i_clk) disable iff (!i_rst_n)
    (phase_r == EM_SR_MOVE) && (level_r == found_level_r) && (found_level_r >= 2)
    |-> (path_bkt_r[found_level_r] != path_bkt_r[found_level_r-2])
        && ((found_level_r != 3) || (path_bkt_r[2] != path_bkt_r[0]));
  endproperty
  a_path_distinct :
  assert property (p_path_distinct)
  else $error("%m: the path found holds a bucket twice");

  property p_deposit_when_free;
    @(posedge i_clk) disable iff (!i_rst_n) |o_dep_valid |-> !(|(o_dep_valid & i_pend_busy));
  endproperty
  a_deposit_when_free :
  assert property (p_deposit_when_free)
  else $error("%m: move deposited into a busy pending register");
`endif

endmodule
