// ita_lpm_level: one level of a prefix-match trie (or, with LEVEL = LPM_LEVEL_SHORT, the short
// table): the entry memory and a second entry memory (the other bank at the root and the short
// table, the spare node below the root), both read by lookups and by the update sequencer, the
// slot and count memories of the sequencer, the clear sweep after reset, and the level's step.
// Each entry memory has its own port, one access per cycle in this order of priority: the clear
// sweep, a lookup (i_lkp_valid, the memory named by the address's top bit), the sequencer's
// access (o_seq_grant). A memory that no lookup can read (i_free) takes the sequencer's access
// in a cycle with a lookup too; at the root and the short table a write of the live bank writes
// both banks in that cycle. The slot and count memories serve the sequencer alone.
// Latency: a lookup's address register drives the memory in the next cycle; o_rdata (macro
// output through the row and memory multiplexers) follows one cycle later and enters o_entry at
// that edge; eval (combinational, from o_entry) is the step of the cycle after. A sequencer
// read granted at edge g returns on o_seq_rdata with the o_seq_rvalid pulse in cycle g + 3.
// o_seq_follow is the part of the grant that may start the sequencer's next operation at the
// same edge: at the root and the short table, whose lookup valid is the engine's input, the
// slot and count grants and those of the bank no lookup reads.
// Handshakes: lookups valid only; sequencer request held until o_seq_grant (or withdrawn, for
// an aborted access).
module ita_lpm_level
  import ita_pkg::*;
  import ita_lpm_pkg::*;
#(
    parameter ita_cfg_t CFG = ITA_CFG_EDGE_SWITCH,
    parameter bit V6 = 1'b0,
    parameter int unsigned LEVEL = 0,  // or LPM_LEVEL_SHORT
    localparam bit IS_SHORT = (LEVEL == LPM_LEVEL_SHORT),
    localparam bit IS_TOP = IS_SHORT || (LEVEL == 0),  // two banks
    localparam int unsigned STRIDE = IS_SHORT ? lpm_short_bits(CFG) : lpm_stride(CFG, V6, LEVEL),
    localparam int unsigned NODE_LOG2 = IS_SHORT ? 0 : lpm_node_log2(CFG, V6, LEVEL),
    localparam int unsigned ENTRY_AW = NODE_LOG2 + STRIDE
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // lookup
    input  logic                         i_lkp_valid,   // a lookup reads this level
    input  logic            [ENTRY_AW:0] i_lkp_addr,    // {second memory, node, chunk}
    output ita_lpm_entry_t               o_rdata,       // memory output, unregistered
    output ita_lpm_entry_t               o_entry,       // registered read data
    input  ita_lpm_state_t               i_eval,        // lookup state before this level
    output ita_lpm_state_t               o_eval,        // and after it
    // [0] the entry memory, [1] the second one: no lookup reads it (registered)
    input  logic            [       1:0] i_free,
    // update sequencer
    input  logic                         i_seq_valid,   // i_seq_op is for this level
    input  ita_lpm_mem_op_t              i_seq_op,
    output logic                         o_seq_grant,   // i_seq_op taken at this edge
    output logic                         o_seq_follow,  // and the next may follow at it
    output logic                         o_seq_rvalid,  // pulse: a granted read's data
    output ita_lpm_entry_t               o_seq_rdata,
    // clear sweep
    output logic                         o_init_done
);

  localparam int unsigned W = lpm_width(V6);
  localparam int unsigned BEGIN = IS_SHORT ? 0 : lpm_begin(CFG, V6, LEVEL);
  localparam int unsigned END = BEGIN + STRIDE;
  // Stored entry: the fields above the tail (the result alone in the short table) and the
  // tail's low TAIL_W bits, key positions [END, W).
  localparam int unsigned TAIL_W = IS_SHORT ? 0 : lpm_tail_w(CFG, V6, LEVEL);
  localparam int unsigned TOP_W = IS_SHORT ? LPM_RES_W : LPM_FIXED_W;
  localparam int unsigned ENTRY_W = TOP_W + TAIL_W;
  localparam bit HAS_COUNT = !IS_SHORT && (LEVEL != 0);
  localparam int unsigned SLOT_AW = ENTRY_AW + 1;
  localparam int unsigned COUNT_AW = (NODE_LOG2 > 0) ? NODE_LOG2 : 1;
  localparam int unsigned SWEEP_W = SLOT_AW + 1;
  // Second memory: the other bank (as deep as the first), or the spare node's entries.
  localparam int unsigned ALT_AW = IS_TOP ? ENTRY_AW : STRIDE;

  // ------------------------------------------------------------------------------------------
  // Parameter checks
  // ------------------------------------------------------------------------------------------

  if (!IS_SHORT && LEVEL >= lpm_levels(CFG, V6)) begin : g_check_level
    $error("%m: level %0d beyond the plan's %0d levels", LEVEL, lpm_levels(CFG, V6));
  end
  if (STRIDE < 1 || ENTRY_AW + 1 > LPM_ADDR_W || SLOT_AW > LPM_ADDR_W) begin : g_check_geometry
    $error("%m: stride %0d and %0d node bits do not fit the sequencer address", STRIDE, NODE_LOG2);
  end
  if (NODE_LOG2 + 1 > LPM_PTR_W) begin : g_check_spare
    $error("%m: %0d node bits leave no pointer bit for the spare node", NODE_LOG2);
  end
  if (TAIL_W > LPM_TAIL_MAX || TAIL_W + END != (IS_SHORT ? END : W)) begin : g_check_tail
    $error("%m: leaf tail of %0d bits does not fit LPM_TAIL_MAX or the key", TAIL_W);
  end
  if (HAS_COUNT && (NODE_LOG2 < 1 || STRIDE > LPM_NODE_IDX_W)) begin : g_check_count
    $error(
        "%m: a level with contents records needs two nodes or more and a stride of at most %0d",
        LPM_NODE_IDX_W
    );
  end

  // ------------------------------------------------------------------------------------------
  // Clear sweep: every memory written empty once after reset, all in parallel
  // ------------------------------------------------------------------------------------------

  logic [SWEEP_W-1:0] sweep_r;
  logic               sweeping;
  logic               sweep_entry;  // the sweep's step writes the entry memories

  assign sweeping    = !sweep_r[SWEEP_W-1];
  assign o_init_done = !sweeping;
  // The sweep covers the entry memories in the first half of its count (the second memory's
  // addresses repeat at a level below the root).
  assign sweep_entry = !sweep_r[SWEEP_W-2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= '0;
    end else if (sweeping) begin
      sweep_r <= sweep_r + SWEEP_W'(1);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Entry memory ports: sweep, lookup, sequencer
  // ------------------------------------------------------------------------------------------

  logic                         seq_entry;
  logic                         seq_side;  // slot or count access
  logic                         op_alt;  // the sequencer's access is to the second memory
  logic                         op_free;  // and no lookup reads that memory
  logic                         op_both;  // a write of the live bank: both banks
  logic                         lkp_alt;  // the lookup reads the second memory
  logic                         grant_entry;
  logic                         grant_free;  // granted whatever the lookup input
  logic                         grant_side;
  logic                         seq_main;  // the sequencer's access takes the entry memory
  logic                         seq_alt;  // and the second memory
  logic           [ENTRY_W-1:0] seq_wdata;  // the sequencer's entry as stored
  logic           [ENTRY_W-1:0] main_rdata;
  logic           [ENTRY_W-1:0] alt_rdata;
  ita_lpm_entry_t               main_word;
  ita_lpm_entry_t               alt_word;
  logic           [        1:0] lkp_rd_r;  // a lookup's read: [0] at the port, [1] data out
  logic           [        1:0] seq_rd_r;  // a granted read: [0] at the memory, [1] data out
  ita_lpm_entry_t               entry_r;

  // Stored width to and from the record.
  if (TAIL_W > 0) begin : g_store_tail
    assign seq_wdata = {
      i_seq_op.wdata[LPM_ENTRY_MAX_W-1-:TOP_W], i_seq_op.wdata.link_tail[TAIL_W-1:0]
    };
    assign main_word = ita_lpm_entry_t'({
      main_rdata[ENTRY_W-1-:TOP_W], (LPM_ENTRY_MAX_W - TOP_W)'(main_rdata[TAIL_W-1:0])
    });
    assign alt_word = ita_lpm_entry_t'({
      alt_rdata[ENTRY_W-1-:TOP_W], (LPM_ENTRY_MAX_W - TOP_W)'(alt_rdata[TAIL_W-1:0])
    });
  end else begin : g_store_top
    assign seq_wdata = i_seq_op.wdata[LPM_ENTRY_MAX_W-1-:TOP_W];
    assign main_word = ita_lpm_entry_t'(LPM_ENTRY_MAX_W'(main_rdata) << (LPM_ENTRY_MAX_W - TOP_W));
    assign alt_word  = ita_lpm_entry_t'(LPM_ENTRY_MAX_W'(alt_rdata) << (LPM_ENTRY_MAX_W - TOP_W));
  end

  assign seq_entry   = i_seq_valid && (i_seq_op.space == SPACE_ENTRY);
  assign seq_side    = i_seq_valid && (i_seq_op.space != SPACE_ENTRY);
  assign op_alt      = i_seq_op.addr[ENTRY_AW];
  assign op_free     = i_free[op_alt];
  assign op_both     = IS_TOP && i_seq_op.we && !op_free;
  assign lkp_alt     = i_lkp_addr[ENTRY_AW];
  // The lookup input is a register below the root and the engine's request port at the root
  // and the short table; i_free is a register everywhere. A lookup's memory bit below the root
  // is the level above's read data: it reaches only the enables, never the grant.
  assign grant_entry = seq_entry && !sweeping && (!i_lkp_valid || op_free);
  assign grant_free  = seq_entry && !sweeping && op_free;
  assign grant_side  = seq_side && !sweeping;
  assign o_seq_grant = grant_entry || grant_side;
  assign seq_main    = grant_entry && (!op_alt || op_both);
  assign seq_alt     = grant_entry && (op_alt || op_both);
  // The root's and the short table's lookup valid comes from the engine's request port; the
  // sequencer's next-operation select is kept off it, so that input reaches only this level's
  // port registers and the grant's own register.
  if (IS_TOP) begin : g_follow_free
    assign o_seq_follow = grant_side || grant_free;
  end else begin : g_follow_all
    logic unused_grant_free;
    assign o_seq_follow      = o_seq_grant;
    assign unused_grant_free = grant_free;
  end

  // The two entry memories: [0] the level's (bank 0 at the root and the short table), [1] the
  // second (bank 1, or the spare node). A lookup owns a memory's address register unless the
  // memory is free of lookups; below the root the level's register takes the lookup's address
  // even when it reads the spare (the level's memory is not enabled then).
  logic [1:0]              seq_mem;  // the sequencer's access takes the memory
  logic [1:0]              lkp_mem;  // the lookup reads the memory
  logic [1:0][ENTRY_W-1:0] mem_rdata;

  assign seq_mem    = {seq_alt, seq_main};
  assign lkp_mem    = {i_lkp_valid && lkp_alt, i_lkp_valid && !lkp_alt};
  assign main_rdata = mem_rdata[0];
  assign alt_rdata  = mem_rdata[1];

  for (genvar m = 0; m < 2; m++) begin : g_mem
    localparam int unsigned AW = (m == 0) ? ENTRY_AW : ALT_AW;

    logic               en_r;
    logic               we_r;
    logic [     AW-1:0] addr_r;
    logic [ENTRY_W-1:0] wdata_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        en_r <= 1'b0;
        we_r <= 1'b0;
      end else begin
        en_r <= sweeping ? sweep_entry : (lkp_mem[m] || seq_mem[m]);
        we_r <= sweeping || (seq_mem[m] && i_seq_op.we);
      end
    end

    always_ff @(posedge i_clk) begin
      if (sweeping) begin
        addr_r  <= sweep_r[AW-1:0];
        wdata_r <= '0;
      end else if (i_lkp_valid && !i_free[m]) begin
        addr_r <= i_lkp_addr[AW-1:0];
      end else if (seq_mem[m]) begin
        addr_r  <= i_seq_op.addr[AW-1:0];
        wdata_r <= seq_wdata;
      end
    end

    ita_ram_1p #(
        .DEPTH  (1 << AW),
        .WIDTH  (ENTRY_W),
        .LATENCY(1)
    ) u_entries (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (en_r),
        .i_we   (we_r),
        .i_addr (addr_r),
        .i_wdata(wdata_r),
        .o_rdata(mem_rdata[m])
    );
  end

  // Which memory each read took: [0] at the port registers, [1] at the access, when the data
  // leaves the memory (reads of consecutive cycles each keep their own).
  logic [1:0] lkp_rd_alt_r;
  logic [1:0] seq_rd_alt_r;

  always_ff @(posedge i_clk) begin
    if (i_lkp_valid) lkp_rd_alt_r[0] <= lkp_alt;
    if (grant_entry && !i_seq_op.we) seq_rd_alt_r[0] <= op_alt;
    if (lkp_rd_r[0]) lkp_rd_alt_r[1] <= lkp_rd_alt_r[0];
    if (seq_rd_r[0]) seq_rd_alt_r[1] <= seq_rd_alt_r[0];
  end

  assign o_rdata = lkp_rd_alt_r[1] ? alt_word : main_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lkp_rd_r <= '0;
    end else begin
      lkp_rd_r <= {lkp_rd_r[0], i_lkp_valid && !sweeping};
    end
  end

  always_ff @(posedge i_clk) begin
    if (lkp_rd_r[1]) begin
      entry_r <= o_rdata;
    end
  end

  assign o_entry = entry_r;

  // ------------------------------------------------------------------------------------------
  // Slot and count memories (sequencer only)
  // ------------------------------------------------------------------------------------------

  logic                            slot_en_r;
  logic                            count_en_r;
  logic                            side_we_r;
  logic           [   SLOT_AW-1:0] side_addr_r;
  ita_lpm_entry_t                  side_wdata_r;
  logic           [LPM_SLOT_W-1:0] slot_rdata;
  logic           [ LPM_CNT_W-1:0] count_rdata;
  logic           [LPM_SLOT_W-1:0] slot_q_r;
  logic           [ LPM_CNT_W-1:0] count_q_r;
  logic                            count_sweep;

  // The sweep covers the count memory in its first 2^COUNT_AW steps.
  assign count_sweep = sweeping && (sweep_r[SWEEP_W-2:COUNT_AW] == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_en_r  <= 1'b0;
      count_en_r <= 1'b0;
      side_we_r  <= 1'b0;
    end else begin
      slot_en_r  <= sweeping || (grant_side && (i_seq_op.space == SPACE_SLOT));
      count_en_r <= HAS_COUNT && (count_sweep || (grant_side && (i_seq_op.space == SPACE_COUNT)));
      side_we_r  <= sweeping || (grant_side && i_seq_op.we);
    end
  end

  always_ff @(posedge i_clk) begin
    if (sweeping) begin
      side_addr_r  <= sweep_r[SLOT_AW-1:0];
      side_wdata_r <= '0;
    end else if (grant_side) begin
      side_addr_r  <= i_seq_op.addr[SLOT_AW-1:0];
      side_wdata_r <= i_seq_op.wdata;
    end
  end

  ita_ram_1p #(
      .DEPTH  (1 << SLOT_AW),
      .WIDTH  (LPM_SLOT_W),
      .LATENCY(1)
  ) u_slots (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (slot_en_r),
      .i_we   (side_we_r),
      .i_addr (side_addr_r),
      .i_wdata(side_wdata_r[LPM_SLOT_W-1:0]),
      .o_rdata(slot_rdata)
  );

  if (HAS_COUNT) begin : g_counts
    ita_ram_1p #(
        .DEPTH  (1 << COUNT_AW),
        .WIDTH  (LPM_CNT_W),
        .LATENCY(1)
    ) u_counts (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (count_en_r),
        .i_we   (side_we_r),
        .i_addr (side_addr_r[COUNT_AW-1:0]),
        .i_wdata(side_wdata_r[LPM_CNT_W-1:0]),
        .o_rdata(count_rdata)
    );
  end else begin : g_no_counts
    logic unused_count_en;
    assign count_rdata     = '0;
    assign unused_count_en = count_en_r;
  end

  // Slot and count words use the low bits of the entry container.
  logic unused_side_wdata;
  assign unused_side_wdata = ^side_wdata_r[LPM_ENTRY_MAX_W-1:LPM_SLOT_W];

  // ------------------------------------------------------------------------------------------
  // Sequencer read return: data registered from the memory, then offered for one cycle
  // ------------------------------------------------------------------------------------------

  ita_lpm_space_e seq_rd_space_r;
  ita_lpm_space_e seq_rd_space_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_rd_r <= '0;
    end else begin
      seq_rd_r <= {seq_rd_r[0], o_seq_grant && !i_seq_op.we};
    end
  end

  // The read data leaves the memory in cycle g + 2 and is registered here (the entry register
  // of the lookup path is overwritten by the next lookup, so the sequencer keeps its own copy);
  // the sequencer samples it in cycle g + 3.
  ita_lpm_entry_t seq_entry_q_r;
  logic           seq_rvalid_r;

  always_ff @(posedge i_clk) begin
    if (o_seq_grant && !i_seq_op.we) begin
      seq_rd_space_r <= i_seq_op.space;
    end
    if (seq_rd_r[1]) begin
      seq_rd_space_q_r <= seq_rd_space_r;
      seq_entry_q_r    <= seq_rd_alt_r[1] ? alt_word : main_word;
      slot_q_r         <= slot_rdata;
      count_q_r        <= count_rdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_rvalid_r <= 1'b0;
    end else begin
      seq_rvalid_r <= seq_rd_r[1];
    end
  end

  always_comb begin
    o_seq_rdata = '0;
    unique case (seq_rd_space_q_r)
      SPACE_ENTRY: o_seq_rdata = seq_entry_q_r;
      SPACE_SLOT:  o_seq_rdata[LPM_SLOT_W-1:0] = slot_q_r;
      default:     o_seq_rdata[LPM_CNT_W-1:0] = count_q_r;
    endcase
  end

  assign o_seq_rvalid = seq_rvalid_r;

  // ------------------------------------------------------------------------------------------
  // Lookup step: result, leaf compare, link
  // ------------------------------------------------------------------------------------------

  // Leaf compare: tail bit j (key position W - 1 - j, at or after END) counts when the position
  // lies before the leaf's length.
  logic [LPM_TAIL_MAX-1:0] tail_mask;
  logic                    leaf_match;

  if (TAIL_W > 0) begin : g_tail_mask
    always_comb begin
      tail_mask = '0;
      for (int unsigned j = 0; j < TAIL_W; j++) begin
        tail_mask[j] = (LPM_LEN_W'(W - 1 - j) < entry_r.link_len);
      end
    end
  end else begin : g_no_tail
    assign tail_mask = '0;
  end

  assign leaf_match = ((LPM_TAIL_MAX'(i_eval.key) ^ entry_r.link_tail) & tail_mask) == '0;

  always_comb begin
    o_eval = i_eval;
    if (i_eval.valid && i_eval.alive && entry_r.res_valid) begin
      o_eval.best_valid = 1'b1;
      o_eval.best_nh    = entry_r.res_nh;
    end
    if (!IS_SHORT) begin
      o_eval.alive = i_eval.alive && (entry_r.link == LINK_CHILD);
      if (i_eval.valid && i_eval.alive && (entry_r.link == LINK_LEAF) && leaf_match) begin
        o_eval.best_valid = 1'b1;
        o_eval.best_nh    = entry_r.link_ref;
      end
    end
  end

  // Bits the level never reads: key bits above the tail (the path and the family's width),
  // the unstored part of the sequencer's entry.
  logic unused_key;
  assign unused_key = ^{i_eval.key[LPM_KEY_W-1:LPM_TAIL_MAX], i_seq_op.wdata.link_tail, BEGIN[0]};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A sequencer access to an entry memory is never taken over a lookup of that memory.
  property p_grant_no_lookup;
    @(posedge i_clk) disable iff (!i_rst_n)
    grant_entry |-> (!i_lkp_valid || op_free) && !sweeping &&
        !(seq_main && i_lkp_valid && !lkp_alt);
  endproperty
  a_grant_no_lookup :
  assert property (p_grant_no_lookup)
  else $error("%m: sequencer access granted over a lookup");

  if (IS_TOP) begin : g_top_banks
    // Exactly one bank is live, and a lookup reads it.
    property p_one_live;
      @(posedge i_clk) disable iff (!i_rst_n) $onehot(
          i_free
      ) && !(i_lkp_valid && i_free[lkp_alt]) && !(seq_alt && i_lkp_valid && lkp_alt);
    endproperty
    a_one_live :
    assert property (p_one_live)
    else $error("%m: banks free %b, lookup of bank %0d", i_free, lkp_alt);
  end else begin : g_spare
    // Below the root the level's memory is always read by lookups; a walk still alive at this
    // level's step read a memory that lookups may read (the spare only while it is linked).
    logic [2:0] rd_free_r;  // the lookup's memory was free, from its address to its step

    always_ff @(posedge i_clk) begin
      rd_free_r <= {rd_free_r[1:0], i_lkp_valid && i_free[lkp_alt]};
    end

    property p_spare_linked;
      @(posedge i_clk) disable iff (!i_rst_n)
      !i_free[0] && !(i_eval.valid && i_eval.alive && rd_free_r[2]);
    endproperty
    a_spare_linked :
    assert property (p_spare_linked)
    else $error("%m: a walk read the spare node while it was not linked");
  end

  // The sequencer holds its request unchanged until it is granted (or withdraws it, for an
  // aborted access: the memory port's own assertion covers when).
  property p_seq_held;
    @(posedge i_clk) disable iff (!i_rst_n) i_seq_valid && !o_seq_grant |=> !i_seq_valid || $stable(
        i_seq_op
    );
  endproperty
  a_seq_held :
  assert property (p_seq_held)
  else $error("%m: sequencer request changed before its grant");

  // A leaf never sits in the last level: its length would exceed the key width.
  if (!IS_SHORT && (LEVEL == lpm_levels(CFG, V6) - 1)) begin : g_last_level
    property p_no_leaf_at_last;
      @(posedge i_clk) disable iff (!i_rst_n)
      (i_eval.valid && i_eval.alive) |-> entry_r.link != LINK_LEAF;
    endproperty
    a_no_leaf_at_last :
    assert property (p_no_leaf_at_last)
    else $error("%m: leaf read at the last level");
  end

  // A leaf is longer than the level's end.
  property p_leaf_length;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_eval.valid && i_eval.alive && !IS_SHORT && entry_r.link == LINK_LEAF) |->
        (32'(entry_r.link_len) > END) && (32'(entry_r.link_len) <= W);
  endproperty
  a_leaf_length :
  assert property (p_leaf_length)
  else $error("%m: leaf of length %0d at a level ending at %0d", entry_r.link_len, END);
`endif

endmodule
