// ita_lpm_trie: the route table of one family (IPv4 or IPv6): the short table and the levels of
// the multibit trie (ita_lpm_level), the lookup pipeline that walks them, the default route, and
// the update sequencer (ita_lpm_update) with its memory-operation routing.
// The root and the short table are read in the live bank (a register of the sequencer); a level
// below the root is read in the node its parent entry points to, the spare node included.
// A lookup presented in cycle 0 loads the short-table and root addresses at that edge; level k
// reads in cycle 2k + 1, its data is registered at the end of cycle 2k + 2 (when the next
// level's address is loaded from it), and its step is evaluated in cycle 2k + 3. The response
// leaves a register in cycle lpm_latency(CFG) - 1, the same for both families; the
// shallower family carries its result through plain stages to that cycle. A lookup accepted
// before the clear sweep after reset has finished (o_ready) walks nothing and misses.
// Handshakes: lookups valid only, one per cycle; table access request and response pulses.
module ita_lpm_trie
  import ita_pkg::*;
  import ita_lpm_pkg::*;
#(
    parameter ita_cfg_t CFG = ITA_CFG_EDGE_SWITCH,
    parameter bit       V6  = 1'b0
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // lookups of this family
    input  logic                         i_lkp_valid,
    input  logic         [LPM_KEY_W-1:0] i_lkp_key,
    output logic                         o_rsp_valid,
    output ita_lpm_rsp_t                 o_rsp,
    // table access of this family's route table
    input  ita_tbl_req_t                 i_tbl_req,
    output ita_tbl_rsp_t                 o_tbl_rsp,
    // clear sweep finished
    output logic                         o_ready
);

  localparam int unsigned K = lpm_levels(CFG, V6);
  localparam int unsigned W = lpm_width(V6);
  localparam int unsigned SHORT = lpm_short_bits(CFG);
  localparam int unsigned LAT = lpm_latency(CFG) - 1;  // ita_lpm adds its output register

  if (LAT < 2 * K + 2) begin : g_check_latency
    $error("%m: latency %0d below the %0d levels' pipeline", LAT, K);
  end

  // Key chunk of level k: positions [b_k, b_k + s_k).
  function automatic logic [LPM_ADDR_W-1:0] chunk(logic [LPM_KEY_W-1:0] key, int unsigned k);
    int unsigned begin_pos;
    int unsigned stride;
    begin_pos = lpm_begin(CFG, V6, k);
    stride    = lpm_stride(CFG, V6, k);
    return LPM_ADDR_W'((key >> (W - begin_pos - stride)) & ((64'd1 << stride) - 64'd1));
  endfunction

  // ------------------------------------------------------------------------------------------
  // Lookup state pipeline: st_r[c] is the lookup of cycle c (c from 1 to LAT)
  // ------------------------------------------------------------------------------------------

  ita_lpm_state_t [       LAT:1] st_r;
  ita_lpm_state_t [       LAT:1] st_nxt;
  ita_lpm_state_t                st_start;
  ita_lpm_state_t [       K-1:0] eval_in;
  ita_lpm_state_t [       K-1:0] eval_out;
  ita_lpm_state_t                short_out;
  logic                          default_valid;
  logic           [LPM_NH_W-1:0] default_nh;

  logic                          ready_r;  // every level's clear sweep has finished

  // A lookup accepted before the clear sweep has finished starts with its walk ended and no
  // result: during the sweep a level's memory port writes, its entry register keeps a word
  // read before the reset (or a random one), and a lookup's address is not read, so no step
  // of such a lookup may act on it. It misses at the response, whenever that comes.
  always_comb begin
    st_start            = '0;
    st_start.valid      = i_lkp_valid;
    st_start.alive      = ready_r;
    st_start.best_valid = default_valid && ready_r;
    st_start.best_nh    = default_nh;
    st_start.key        = i_lkp_key;
  end

  // Level k's step sits between the stages of cycles 2k + 3 and 2k + 4; the short table's
  // step comes before the root's in the same cycle.
  always_comb begin
    st_nxt[1] = st_start;
    for (int unsigned c = 2; c <= LAT; c++) begin
      st_nxt[c] = st_r[c-1];
    end
    for (int unsigned k = 0; k < K; k++) begin
      eval_in[k]    = (k == 0) ? short_out : st_r[2*k+3];
      st_nxt[2*k+4] = eval_out[k];
    end
  end

  // The valid bits are reset; the datapath fields are loaded only for a lookup.
  always_ff @(posedge i_clk) begin
    for (int unsigned c = 1; c <= LAT; c++) begin
      if (!i_rst_n) begin
        st_r[c].valid <= 1'b0;
      end else begin
        st_r[c].valid <= st_nxt[c].valid;
      end
      if (st_nxt[c].valid) begin
        st_r[c].alive      <= st_nxt[c].alive;
        st_r[c].best_valid <= st_nxt[c].best_valid;
        st_r[c].best_nh    <= st_nxt[c].best_nh;
        st_r[c].key        <= st_nxt[c].key;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Short table and levels
  // ------------------------------------------------------------------------------------------

  logic            [  K:0] level_done;  // clear sweeps finished; [K] the short table
  logic            [  K:0] seq_sel;
  logic            [  K:0] seq_grant;
  logic            [  K:0] seq_follow;
  logic            [  K:0] seq_rvalid;
  ita_lpm_entry_t  [  K:0] seq_rdata;
  ita_lpm_entry_t  [K-1:0] level_rdata;
  ita_lpm_entry_t  [K-1:0] level_entry;
  ita_lpm_entry_t          short_entry;
  ita_lpm_entry_t          short_rdata;
  logic                    mem_valid;
  ita_lpm_mem_op_t         mem_op;
  logic                    live;  // the live bank of the root and the short table
  logic            [K-1:0] spare_busy;  // a level's spare node may be read by lookups
  logic            [  1:0] top_free;  // the root's and the short table's bank no lookup reads

  assign top_free = {!live, live};

  for (genvar k = 0; k <= K; k++) begin : g_sel
    assign seq_sel[k] = mem_valid && ((k == K) ? (32'(mem_op.level) == LPM_LEVEL_SHORT) :
                                                 (32'(mem_op.level) == k));
  end

  ita_lpm_level #(
      .CFG  (CFG),
      .V6   (V6),
      .LEVEL(LPM_LEVEL_SHORT)
  ) u_short (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_lkp_valid (i_lkp_valid),
      .i_lkp_addr  ({live, SHORT'(i_lkp_key >> (W - SHORT))}),
      .o_rdata     (short_rdata),
      .o_entry     (short_entry),
      .i_eval      (st_r[3]),
      .o_eval      (short_out),
      .i_free      (top_free),
      .i_seq_valid (seq_sel[K]),
      .i_seq_op    (mem_op),
      .o_seq_grant (seq_grant[K]),
      .o_seq_follow(seq_follow[K]),
      .o_seq_rvalid(seq_rvalid[K]),
      .o_seq_rdata (seq_rdata[K]),
      .o_init_done (level_done[K])
  );

  for (genvar k = 0; k < K; k++) begin : g_level
    localparam int unsigned NODE_LOG2 = lpm_node_log2(CFG, V6, k);
    localparam int unsigned STRIDE = lpm_stride(CFG, V6, k);
    localparam int unsigned AW = NODE_LOG2 + STRIDE;

    logic        lkp_valid;
    logic [AW:0] lkp_addr;  // {second memory, node, chunk}
    logic [ 1:0] free;

    // Level 0 is addressed by the request, level k by level k - 1's read data and the key
    // chunk of the lookup in cycle 2k (both registers; the child index is the macro output).
    // A lookup reads level k only while its walk is alive after level k - 2's step (the
    // stage register of cycle 2k): a walk that has ended leaves the later levels' ports to
    // the sequencer. Level k - 1's step comes too late for level k's address register. The
    // pointer's bit above the node index names the spare node.
    if (k == 0) begin : g_root_addr
      assign lkp_valid = i_lkp_valid;
      assign lkp_addr  = {live, AW'(chunk(i_lkp_key, 0))};
      assign free      = top_free;
    end else begin : g_child_addr
      logic [LPM_ADDR_W-1:0] node_chunk;
      assign lkp_valid  = st_r[2*k].valid && st_r[2*k].alive;
      assign node_chunk = chunk(st_r[2*k].key, k);
      assign lkp_addr   = {level_rdata[k-1].link_ref[NODE_LOG2:0], node_chunk[STRIDE-1:0]};
      assign free       = {!spare_busy[k], 1'b0};

      // The chunk has STRIDE bits; the rest of the container is zero.
      logic unused_chunk;
      assign unused_chunk = ^node_chunk[LPM_ADDR_W-1:STRIDE];
    end

    ita_lpm_level #(
        .CFG  (CFG),
        .V6   (V6),
        .LEVEL(k)
    ) u_level (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_lkp_valid (lkp_valid),
        .i_lkp_addr  (lkp_addr),
        .o_rdata     (level_rdata[k]),
        .o_entry     (level_entry[k]),
        .i_eval      (eval_in[k]),
        .o_eval      (eval_out[k]),
        .i_free      (free),
        .i_seq_valid (seq_sel[k]),
        .i_seq_op    (mem_op),
        .o_seq_grant (seq_grant[k]),
        .o_seq_follow(seq_follow[k]),
        .o_seq_rvalid(seq_rvalid[k]),
        .o_seq_rdata (seq_rdata[k]),
        .o_init_done (level_done[k])
    );
  end

  // The entry registers feed the steps inside the levels; the last level's read data feeds no
  // further address.
  logic unused_entries;
  assign unused_entries = ^{level_entry, short_entry, short_rdata, level_rdata[K-1]};

  // ------------------------------------------------------------------------------------------
  // Update sequencer
  // ------------------------------------------------------------------------------------------

  logic           mem_grant;
  logic           mem_follow;
  logic           mem_rvalid;
  ita_lpm_entry_t mem_rdata;

  assign mem_grant  = |seq_grant;
  assign mem_follow = |seq_follow;
  assign mem_rvalid = |seq_rvalid;

  always_comb begin
    mem_rdata = '0;
    for (int unsigned k = 0; k <= K; k++) begin
      if (seq_rvalid[k]) mem_rdata = seq_rdata[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= &level_done;
    end
  end

  ita_lpm_update #(
      .CFG(CFG),
      .V6 (V6)
  ) u_update (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ready        (ready_r),
      .i_tbl_req      (i_tbl_req),
      .o_tbl_rsp      (o_tbl_rsp),
      .o_mem_valid    (mem_valid),
      .o_mem_op       (mem_op),
      .i_mem_grant    (mem_grant),
      .i_mem_follow   (mem_follow),
      .i_mem_rvalid   (mem_rvalid),
      .i_mem_rdata    (mem_rdata),
      .o_default_valid(default_valid),
      .o_default_nh   (default_nh),
      .o_live         (live),
      .o_spare_busy   (spare_busy)
  );

  // The root has no spare node.
  logic unused_spare;
  assign unused_spare  = spare_busy[0];

  // ------------------------------------------------------------------------------------------
  // Response
  // ------------------------------------------------------------------------------------------

  assign o_rsp_valid   = st_r[LAT].valid;
  assign o_rsp.hit     = st_r[LAT].best_valid;
  assign o_rsp.nexthop = st_r[LAT].best_nh;
  assign o_ready       = ready_r;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // At most one level answers a sequencer access, and only the addressed one.
  property p_one_grant;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        seq_grant
    ) && $onehot0(
        seq_rvalid
    );
  endproperty
  a_one_grant :
  assert property (p_one_grant)
  else $error("%m: more than one level answered a sequencer access");

  property p_level_exists;
    @(posedge i_clk) disable iff (!i_rst_n) mem_valid |-> (|seq_sel);
  endproperty
  a_level_exists :
  assert property (p_level_exists)
  else $error("%m: sequencer access to level %0d, which does not exist", mem_op.level);

  // A walk starts only when every level has finished its clear sweep, and a level's step acts
  // on its entry only for a walk that is still alive.
  property p_walk_after_sweep;
    @(posedge i_clk) disable iff (!i_rst_n) st_start.valid && st_start.alive |-> (&level_done);
  endproperty
  a_walk_after_sweep :
  assert property (p_walk_after_sweep)
  else $error("%m: lookup walk started during the clear sweep");
`endif

endmodule
