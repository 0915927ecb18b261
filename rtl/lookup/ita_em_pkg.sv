// ita_em_pkg: constants, types and constant functions of the exact-match engine.
// Holds the bucket geometry derived from a configuration record, the two hash polynomials and
// the CRC used to build the hash XOR matrices at elaboration, the bucket row type, the index
// layout of TBL_MAC ({sub_table, bucket, way}, then the CAM) and the control sequencer states.
// No logic, no latency, no handshake.
package ita_em_pkg;

  // ------------------------------------------------------------------------------------------
  // Geometry
  // ------------------------------------------------------------------------------------------

  localparam int unsigned EM_WAYS = 4;  // entries per bucket
  localparam int unsigned EM_WAY_W = 2;
  localparam int unsigned EM_SUBS = 2;  // sub-tables, one per hash function
  localparam int unsigned EM_COPIES = 2;  // copies of each sub-table
  localparam int unsigned EM_COPY_DST = 0;  // copy read by destination lookups and probes
  localparam int unsigned EM_COPY_SRC = 1;  // copy read by source lookups
  localparam int unsigned EM_CANDIDATES = EM_SUBS * EM_WAYS;  // bucket places of one key
  localparam int unsigned EM_CAND_W = 3;
  localparam int unsigned EM_KEY_W = $bits(ita_pkg::ita_mac_key_t);
  localparam int unsigned EM_ENTRY_W = $bits(ita_pkg::ita_mac_entry_t);
  localparam int unsigned EM_ROW_W = EM_WAYS * EM_ENTRY_W;

  // Request to response, in cycles: hash, RAM read, compare, select.
  localparam int unsigned EM_LATENCY = 4;

  // Learn requests waiting for the control sequencer.
  localparam int unsigned EM_LEARN_DEPTH = 16;

  // Duplicate filter of the learn input: recent learns, each live for 2 to 3 ticks of
  // 2**EM_FILTER_TICK_W cycles after it was queued (128 to 192 cycles).
  localparam int unsigned EM_FILTER_SLOTS = 8;
  localparam int unsigned EM_FILTER_LIFE_W = 2;
  localparam int unsigned EM_FILTER_TICK_W = 6;

  // The functions read only the record fields and the bits they need.
  /* verilator lint_off UNUSEDSIGNAL */

  // Buckets of one sub-table.
  function automatic int unsigned em_sub_buckets(ita_pkg::ita_cfg_t cfg);
    return cfg.mac_entries / (EM_SUBS * EM_WAYS);
  endfunction

  // Bucket index width of one sub-table.
  function automatic int unsigned em_bucket_w(ita_pkg::ita_cfg_t cfg);
    return $clog2(em_sub_buckets(cfg));
  endfunction

  // CAM entry index as stored by the control sequencer (the largest legal CAM has 32).
  localparam int unsigned EM_CAM_IDX_W = 5;

  // CAM entry index width (at least one bit).
  function automatic int unsigned em_cam_w(ita_pkg::ita_cfg_t cfg);
    return (cfg.mac_cam_entries > 1) ? $clog2(cfg.mac_cam_entries) : 1;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Hash functions
  // ------------------------------------------------------------------------------------------

  // Hash 0 picks the bucket of sub-table 0, hash 1 that of sub-table 1.
  localparam logic [31:0] EM_POLY_CRC32 = 32'h04C1_1DB7;  // IEEE 802.3
  localparam logic [31:0] EM_POLY_CRC32C = 32'h1EDC_6F41;  // Castagnoli
  localparam logic [31:0] EM_CRC_INIT = 32'hFFFF_FFFF;

  // CRC register after shifting in the 60-bit key {VID, MAC}, key bit 59 first, no reflection,
  // no final inversion. The bucket index is the low bits of the register.
  function automatic logic [31:0] em_crc(logic [EM_KEY_W-1:0] key, logic [31:0] poly,
                                         logic [31:0] init);
    logic [31:0] crc;
    logic        feedback;
    crc = init;
    for (int bit_idx = EM_KEY_W - 1; bit_idx >= 0; bit_idx--) begin
      feedback = crc[31] ^ key[bit_idx];
      crc      = {crc[30:0], 1'b0};
      if (feedback) crc = crc ^ poly;
    end
    return crc;
  endfunction

  // Key bits whose XOR (with em_crc_invert) gives CRC register bit out_bit: the CRC is linear
  // in the key, so column k of the matrix is the CRC of the unit key k with a zero start.
  function automatic logic [EM_KEY_W-1:0] em_crc_taps(logic [31:0] poly, int unsigned out_bit);
    logic [EM_KEY_W-1:0] taps;
    logic [        31:0] column;
    taps = '0;
    for (int unsigned key_bit = 0; key_bit < EM_KEY_W; key_bit++) begin
      column        = em_crc(EM_KEY_W'(1) << key_bit, poly, 32'h0);
      taps[key_bit] = column[out_bit];
    end
    return taps;
  endfunction

  // Constant part of CRC register bit out_bit: the contribution of the all-ones start value.
  function automatic logic em_crc_invert(logic [31:0] poly, int unsigned out_bit);
    logic [31:0] offset;
    offset = em_crc('0, poly, EM_CRC_INIT);
    return offset[out_bit];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // ------------------------------------------------------------------------------------------
  // Bucket rows and entry indices
  // ------------------------------------------------------------------------------------------

  // One bucket: way 0 in the low bits.
  typedef ita_pkg::ita_mac_entry_t [EM_WAYS-1:0] em_row_t;

  // Destination actions of an entry, returned for the destination key only.
  typedef struct packed {
    logic                              mirror;
    logic [ita_pkg::MCAST_GROUP_W-1:0] group;
    logic                              mcast;
  } em_dact_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic em_dact_t em_dact(ita_pkg::ita_mac_entry_t entry);
    return '{mirror: entry.mirror, group: entry.group, mcast: entry.mcast};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Ways of a row that hold no valid entry.
  function automatic logic [EM_WAYS-1:0] em_free_ways(em_row_t row);
    logic [EM_WAYS-1:0] free;
    for (int unsigned way = 0; way < EM_WAYS; way++) begin
      free[way] = !row[way].valid;
    end
    return free;
  endfunction

  // Number of set bits of a way vector.
  function automatic logic [EM_WAY_W:0] em_count_ways(logic [EM_WAYS-1:0] ways);
    logic [EM_WAY_W:0] count;
    count = '0;
    for (int unsigned way = 0; way < EM_WAYS; way++) begin
      count += (EM_WAY_W + 1)'(ways[way]);
    end
    return count;
  endfunction

  // Lowest set bit of a vector of EM_WAYS or EM_CANDIDATES bits, as a binary index.
  function automatic logic [EM_CAND_W-1:0] em_first_set(logic [EM_CANDIDATES-1:0] vector);
    logic [EM_CAND_W-1:0] first;
    first = '0;
    for (int idx = EM_CANDIDATES - 1; idx >= 0; idx--) begin
      if (vector[idx]) first = EM_CAND_W'(idx);
    end
    return first;
  endfunction

  // Lowest set bit of a vector, kept as a one-hot vector (prefix OR, no encoder).
  function automatic logic [EM_CANDIDATES-1:0] em_first_onehot(logic [EM_CANDIDATES-1:0] vector);
    logic [EM_CANDIDATES-1:0] below;
    below[0] = 1'b0;
    for (int unsigned idx = 1; idx < EM_CANDIDATES; idx++) begin
      below[idx] = below[idx-1] | vector[idx-1];
    end
    return vector & ~below;
  endfunction

  // A row with one way replaced.
  function automatic em_row_t em_row_set(em_row_t row, logic [EM_WAY_W-1:0] way,
                                         ita_pkg::ita_mac_entry_t entry);
    em_row_t result;
    result      = row;
    result[way] = entry;
    return result;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Control sequencer
  // ------------------------------------------------------------------------------------------

  typedef enum logic [3:0] {
    EM_ST_INIT       = 4'd0,   // waits for the clear sweeps of the buckets and hit bits
    EM_ST_IDLE       = 4'd1,   // waits for a table request or a queued learn
    EM_ST_PROBE      = 4'd2,   // offers a probe; the pipeline takes it in an idle slot
    EM_ST_PROBE_WAIT = 4'd3,   // waits for the probe's rows and hit vector
    EM_ST_DECIDE     = 4'd4,   // evaluates the probe of the operation's own key or index
    EM_ST_SEARCH     = 4'd5,   // breadth-first search and moves (ita_em_search)
    EM_ST_CAM_TRY    = 4'd7,   // no bucket place: takes a free CAM entry or fails
    EM_ST_COMMIT     = 4'd8,   // deposits the step's row or CAM entry and sets its hit bit
    EM_ST_HIT_ACCESS = 4'd10,  // reads or writes one hit bit once the hit-bit port is free
    EM_ST_HIT_WAIT   = 4'd11,  // waits for the hit-bit read data
    EM_ST_RESPOND    = 4'd12   // answers the table access (a learn ends without answer)
  } em_state_e;

  // The operation the sequencer runs, loaded when it starts (ita_em_op_in).
  typedef struct packed {
    logic                            learn;      // a learn: an insert with learn rules
    logic                            age;        // an age step: hit read, then delete
    logic                            hit;        // TBL_MAC_HIT (or an age step)
    ita_pkg::ita_tbl_op_e            code;
    logic                            direct;     // the home probe reads by index
    logic [ita_pkg::MAC_INDEX_W-1:0] index;
    ita_pkg::ita_mac_entry_t         entry;      // entry to write, or the key
    logic                            hit_value;  // TBL_MAC_HIT write data
    logic [ita_pkg::TBL_TAG_W-1:0]   tag;        // returned with the answer
  } em_op_t;

  // Rows deposited by one commit step.
  typedef enum logic {
    EM_PLAN_HOME = 1'b0,  // home row of sub-table plan_sub, way plan_way := write entry
    EM_PLAN_CAM  = 1'b1   // CAM entry plan_cam := write entry
  } em_plan_e;

  // One commit step: a place of the bucket probed for the operation, or a CAM entry.
  typedef struct packed {
    em_plan_e                kind;
    logic                    sub;   // sub-table of the home place
    logic [EM_WAY_W-1:0]     way;   // way of the home place
    logic [EM_CAM_IDX_W-1:0] cam;   // CAM entry of EM_PLAN_CAM
  } em_plan_t;

  // ------------------------------------------------------------------------------------------
  // Breadth-first search of the insert (ita_em_search)
  // ------------------------------------------------------------------------------------------

  // Moves of the longest path searched; levels 0 (the two home buckets) to EM_SEARCH_DEPTH.
  localparam int unsigned EM_SEARCH_DEPTH = 3;
  localparam int unsigned EM_LEVEL_W = 2;
  // Node number at the deepest level: home sub-table, then one way per level.
  localparam int unsigned EM_NODE_W = 1 + EM_WAY_W * EM_SEARCH_DEPTH;

  // Nodes of one level: 2 * 4^level.
  function automatic int unsigned em_level_nodes(int unsigned level);
    return EM_SUBS << (EM_WAY_W * level);
  endfunction

  // Position of a level's first node in the node table, which holds levels 1 to the depth.
  function automatic int unsigned em_level_base(int unsigned level);
    int unsigned base;
    base = 0;
    for (int unsigned idx = 1; idx < level; idx++) begin
      base += em_level_nodes(idx);
    end
    return base;
  endfunction

  localparam int unsigned EM_NODES = em_level_base(EM_SEARCH_DEPTH + 1);

  typedef enum logic [1:0] {
    EM_SR_IDLE  = 2'd0,  // no search
    EM_SR_LEVEL = 2'd1,  // probes the nodes of one level
    EM_SR_READ  = 2'd2,  // reads the rows of the path found
    EM_SR_MOVE  = 2'd3   // deposits the moves, the last one first
  } em_search_e;

endpackage
