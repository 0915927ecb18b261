// ita_acl_update: rule table of the ACL stage: TBL_ACL_RULE access, the staged rule, the rule
// memory and the update sequence (ACL chapter, "Rule updates").
// A write of words 1 to 6 of a rule stages its value or mask; a write of word 0 commits the
// staged value and mask with word 0's valid bit and profile to that rule. Chunk memories: the
// update reads the old rule into the override registers (the match stage then compares it
// directly), writes the new rule into the rule memory, rewrites the rule's column in every
// chunk entry through the match stage's update port (one read-modify-write per entry, in cycles
// without a lookup, retried when a lookup takes the write cycle), then ends the override and
// writes the profile index. Direct compare (acl_direct(CFG)): the rule and its profile index go
// through the update port in one cycle (ST_DIRECT), then into the rule memory; no override.
// After reset a clear sweep zeroes the rule memory and every chunk entry (o_ready).
// Rule memory: entry r holds rule r's profile, valid bit and the low ACL_KEY4_W bits of value
// and mask; with the IPv6 key entry r + W holds their high halves.
// Latency: a table access is answered 2 to 6 cycles after it is taken; a write answered TBL_OK
// while an update runs is refused TBL_ERR_BUSY (o_busy). TBL_OP_ABORT is answered TBL_OK the
// cycle after it, unless a table read or its answer is under way (it answers the abort); an
// update runs on. Handshakes: table request and response pulses; update port request/grant.
module ita_acl_update
  import ita_pkg::*;
  import ita_acl_pkg::*;
#(
    parameter  ita_cfg_t    CFG  = ITA_CFG_EDGE_SWITCH,
    localparam int unsigned R4   = acl_rules4(CFG),
    localparam int unsigned RI_W = $clog2(R4),
    localparam int unsigned CW   = acl_chunk_w(CFG)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_ipv6,         // key mode (quasi-static)
    // table access
    input  ita_tbl_req_t                     i_tbl_req,
    output ita_tbl_rsp_t                     o_tbl_rsp,
    output logic                             o_ready,        // clear sweep done
    output logic                             o_busy,         // an update runs
    // update port of the match stage
    output logic                             o_up_req,
    output logic                             o_up_we,
    output logic         [           CW-1:0] o_up_entry,
    input  logic                             i_up_grant,
    output logic                             o_up_clear,
    output logic         [         RI_W-1:0] o_up_rule,
    output logic                             o_up_valid,
    output logic         [   ACL_KEY6_W-1:0] o_up_value,
    output logic         [   ACL_KEY6_W-1:0] o_up_mask,
    // old rule while it is being rewritten
    output logic                             o_ovr_active,
    output logic         [         RI_W-1:0] o_ovr_rule,
    output logic                             o_ovr_valid,
    output logic         [   ACL_KEY6_W-1:0] o_ovr_value,
    output logic         [   ACL_KEY6_W-1:0] o_ovr_mask,
    output logic         [ACL_PROFILE_W-1:0] o_ovr_profile,
    // profile index of the rewritten rule
    output logic                             o_prof_we,
    output logic         [         RI_W-1:0] o_prof_rule,
    output logic         [ACL_PROFILE_W-1:0] o_prof_index
);

  localparam bit DIRECT = acl_direct(CFG);  // rule written in one cycle, no chunk loop
  localparam int unsigned W = R4 / 2;
  localparam int unsigned D = 1 << CW;
  localparam int unsigned HALF_W = ACL_KEY4_W;
  localparam int unsigned RR_W = ACL_PROFILE_W + 1 + 2 * HALF_W;  // rule memory entry
  localparam int unsigned DATA_W = TBL_DATA_W;

  typedef struct packed {
    logic [ACL_PROFILE_W-1:0] profile;
    logic                     valid;
    logic [HALF_W-1:0]        mask;
    logic [HALF_W-1:0]        value;
  } rule_entry_t;

  typedef enum logic [3:0] {
    ST_INIT_RULES,  // clear the rule memory
    ST_INIT_VEC,    // clear every chunk entry
    ST_IDLE,
    ST_RD_LO,       // table read: low entry
    ST_RD_HI,       // table read: high entry (IPv6 key)
    ST_RD_WAIT,     // table read data, then the response
    ST_OLD_LO,      // update: read the old rule
    ST_OLD_HI,
    ST_OLD_WAIT,    // old rule captured: override on
    ST_NEW_LO,      // write the new rule
    ST_NEW_HI,
    ST_VEC,         // rewrite the column in every chunk entry
    ST_RELEASE,     // override off, profile index written
    ST_DIRECT       // direct compare: rule and profile index written in one cycle
  } state_e;

  typedef enum logic [1:0] {
    VS_RD   = 2'd0,  // read the entry
    VS_WAIT = 2'd1,  // memory access
    VS_WR   = 2'd2   // write it back from the match stage's data register
  } vec_state_e;

  // ------------------------------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------------------------------

  state_e                           state_r;
  state_e                           state_nxt;
  vec_state_e                       vs_r;
  vec_state_e                       vs_nxt;
  logic         [           CW-1:0] entry_r;
  logic         [           RI_W:0] init_idx_r;
  logic                             vec_loop;
  logic                             vec_done;
  // Request being served.
  logic                             req_acl;
  ita_tbl_req_t                     req_r;
  logic         [         RI_W-1:0] req_rule;
  logic         [   ACL_WORD_W-1:0] req_word;
  logic                             req_in_range;
  // Staged rule and the update's rule.
  logic         [   ACL_KEY6_W-1:0] stage_value_r;
  logic         [   ACL_KEY6_W-1:0] stage_mask_r;
  logic         [         RI_W-1:0] rule_r;
  logic                             new_valid_r;
  logic         [ACL_PROFILE_W-1:0] new_prof_r;
  logic                             stage_write;
  logic                             req_pending_r;
  // Rule memory request registers and read pipeline.
  logic                             rr_en_r;
  logic                             rr_we_r;
  logic         [         RI_W-1:0] rr_addr_r;
  rule_entry_t                      rr_wdata_r;
  logic                             rr_en_nxt;
  logic                             rr_we_nxt;
  logic         [         RI_W-1:0] rr_addr_nxt;
  rule_entry_t                      rr_wdata_nxt;
  rule_entry_t                      rr_rdata;
  logic                             rd_op_r;  // a read is at the memory
  logic                             rd_op_hi_r;
  logic                             rd_data_r;  // its data is at the memory output
  logic                             rd_data_hi_r;
  // Captured rule (old rule of an update, or the rule a table read returns).
  rule_entry_t                      cap_lo_r;
  logic         [       HALF_W-1:0] cap_hi_value_r;
  logic         [       HALF_W-1:0] cap_hi_mask_r;
  logic                             ovr_active_r;
  // Response.
  ita_tbl_rsp_t                     rsp_nxt;
  logic         [   ACL_KEY6_W-1:0] cap_value;
  logic         [   ACL_KEY6_W-1:0] cap_mask;

  // ------------------------------------------------------------------------------------------
  // Request decode
  // ------------------------------------------------------------------------------------------

  logic                             req_abort;  // TBL_OP_ABORT of the access that timed out
  logic                             rd_busy;  // a table read is under way

  assign rd_busy = (state_r inside {ST_RD_LO, ST_RD_HI, ST_RD_WAIT}) || req_pending_r
                || o_tbl_rsp.valid;
  assign req_abort = i_tbl_req.valid && (i_tbl_req.table_id == TBL_ACL_RULE)
                  && (i_tbl_req.op == TBL_OP_ABORT);
  assign req_acl = i_tbl_req.valid && (i_tbl_req.table_id == TBL_ACL_RULE)
                && !(req_abort && rd_busy);
  assign req_rule = req_r.index[ACL_WORD_W+:RI_W];
  assign req_word = req_r.index[ACL_WORD_W-1:0];
  assign req_in_range = (req_r.index < TBL_INDEX_W'((i_ipv6 ? W : R4) << ACL_WORD_W))
                     && (32'(req_word) < ACL_WORDS);

  // The control unit has one access outstanding: a request arrives only in ST_IDLE or while
  // the unit is busy (answered at once).
  always_ff @(posedge i_clk) begin
    if (req_acl) begin
      req_r <= i_tbl_req;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_pending_r <= 1'b0;
    end else begin
      req_pending_r <= req_acl;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Sequencer
  // ------------------------------------------------------------------------------------------

  assign vec_loop = (state_r == ST_VEC) || (state_r == ST_INIT_VEC);
  assign vec_done = vec_loop && (vs_r == VS_WR) && i_up_grant && (entry_r == CW'(D - 1));

  always_comb begin : p_state_nxt
    state_nxt = state_r;
    unique case (state_r)
      ST_INIT_RULES: begin
        if (init_idx_r == (RI_W + 1)'(R4 - 1)) state_nxt = DIRECT ? ST_IDLE : ST_INIT_VEC;
      end
      ST_INIT_VEC: if (vec_done) state_nxt = ST_IDLE;
      ST_IDLE: begin
        if (req_pending_r && req_in_range && (req_r.op == TBL_OP_READ)) begin
          state_nxt = ST_RD_LO;
        end else if (stage_write && (req_word == '0)) begin
          state_nxt = DIRECT ? ST_DIRECT : ST_OLD_LO;
        end
      end
      ST_RD_LO:    state_nxt = i_ipv6 ? ST_RD_HI : ST_RD_WAIT;
      ST_RD_HI:    state_nxt = ST_RD_WAIT;
      ST_RD_WAIT:  if (!rd_op_r && !rd_data_r) state_nxt = ST_IDLE;
      ST_OLD_LO:   state_nxt = i_ipv6 ? ST_OLD_HI : ST_OLD_WAIT;
      ST_OLD_HI:   state_nxt = ST_OLD_WAIT;
      ST_OLD_WAIT: if (!rd_op_r && !rd_data_r) state_nxt = ST_NEW_LO;
      ST_DIRECT:   state_nxt = ST_NEW_LO;
      ST_NEW_LO:   state_nxt = i_ipv6 ? ST_NEW_HI : (DIRECT ? ST_IDLE : ST_VEC);
      ST_NEW_HI:   state_nxt = DIRECT ? ST_IDLE : ST_VEC;
      ST_VEC:      if (vec_done) state_nxt = ST_RELEASE;
      ST_RELEASE:  state_nxt = ST_IDLE;
      default:     state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_INIT_RULES;
    end else begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_idx_r <= '0;
    end else if (state_r == ST_INIT_RULES) begin
      init_idx_r <= init_idx_r + 1'b1;
    end
  end

  // Read-modify-write of one chunk entry: a read, the access, the write-back in the cycle
  // after; a lookup that takes the write cycle overwrites the match stage's data register, so
  // the entry is read again.
  always_comb begin : p_vs_nxt
    vs_nxt = vs_r;
    unique case (vs_r)
      VS_RD:   if (i_up_grant) vs_nxt = VS_WAIT;
      VS_WAIT: vs_nxt = VS_WR;
      default: vs_nxt = VS_RD;
    endcase
    if (!vec_loop) vs_nxt = VS_RD;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vs_r    <= VS_RD;
      entry_r <= '0;
    end else begin
      vs_r <= vs_nxt;
      if (vec_loop && (vs_r == VS_WR) && i_up_grant) begin
        entry_r <= entry_r + 1'b1;
      end
    end
  end

  // The direct compare's rule write is the update port's write in ST_DIRECT.
  assign o_up_req = (vec_loop && ((vs_r == VS_RD) || (vs_r == VS_WR))) || (state_r == ST_DIRECT);
  assign o_up_we = (vs_r == VS_WR) || (state_r == ST_DIRECT);
  assign o_up_entry = entry_r;
  assign o_up_clear = (state_r == ST_INIT_VEC);
  assign o_up_rule = rule_r;
  assign o_up_valid = new_valid_r;
  assign o_up_value = stage_value_r;
  assign o_up_mask = stage_mask_r;
  assign o_ready = (state_r != ST_INIT_RULES) && (state_r != ST_INIT_VEC);
  assign o_busy = (state_r != ST_IDLE);

  // ------------------------------------------------------------------------------------------
  // Staged rule and the rule of the update
  // ------------------------------------------------------------------------------------------

  // Words 1-3 stage the value, 4-6 the mask, 128 bits each from bit 0 of the IPv6 layout.
  assign stage_write = req_pending_r && (state_r == ST_IDLE) && o_ready && req_in_range
                    && (req_r.op == TBL_OP_WRITE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_value_r <= '0;
      stage_mask_r  <= '0;
    end else if (stage_write) begin
      unique case (req_word)
        3'd1:    stage_value_r[0+:DATA_W] <= req_r.wdata;
        3'd2:    stage_value_r[DATA_W+:DATA_W] <= req_r.wdata;
        3'd3:    stage_value_r[ACL_KEY6_W-1:2*DATA_W] <= req_r.wdata[ACL_KEY6_W-2*DATA_W-1:0];
        3'd4:    stage_mask_r[0+:DATA_W] <= req_r.wdata;
        3'd5:    stage_mask_r[DATA_W+:DATA_W] <= req_r.wdata;
        3'd6:    stage_mask_r[ACL_KEY6_W-1:2*DATA_W] <= req_r.wdata[ACL_KEY6_W-2*DATA_W-1:0];
        default: ;
      endcase
    end
  end

  // The rule of a table read or an update, loaded as the sequence leaves ST_IDLE.
  always_ff @(posedge i_clk) begin
    if ((state_r == ST_IDLE) && (state_nxt != ST_IDLE)) begin
      rule_r      <= req_rule;
      new_valid_r <= req_r.wdata[ACL_W0_VALID];
      new_prof_r  <= req_r.wdata[ACL_W0_PROFILE+:ACL_PROFILE_W];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Rule memory
  // ------------------------------------------------------------------------------------------

  always_comb begin : p_rr_nxt
    rr_en_nxt    = 1'b0;
    rr_we_nxt    = 1'b0;
    rr_addr_nxt  = '0;
    rr_wdata_nxt = '0;
    unique case (state_r)
      ST_INIT_RULES: begin
        rr_en_nxt   = 1'b1;
        rr_we_nxt   = 1'b1;
        rr_addr_nxt = init_idx_r[RI_W-1:0];
      end
      ST_IDLE: begin
        rr_addr_nxt = req_rule;
        rr_en_nxt   = (state_nxt == ST_RD_LO) || (state_nxt == ST_OLD_LO);
      end
      ST_RD_LO, ST_OLD_LO: begin
        rr_addr_nxt = rule_r | RI_W'(W);
        rr_en_nxt   = i_ipv6;
      end
      ST_OLD_WAIT, ST_DIRECT: begin
        rr_addr_nxt          = rule_r;
        rr_en_nxt            = (state_nxt == ST_NEW_LO);
        rr_we_nxt            = 1'b1;
        rr_wdata_nxt.profile = new_prof_r;
        rr_wdata_nxt.valid   = new_valid_r;
        rr_wdata_nxt.mask    = stage_mask_r[HALF_W-1:0];
        rr_wdata_nxt.value   = stage_value_r[HALF_W-1:0];
      end
      ST_NEW_LO: begin
        rr_addr_nxt        = rule_r | RI_W'(W);
        rr_en_nxt          = i_ipv6;
        rr_we_nxt          = 1'b1;
        rr_wdata_nxt.mask  = stage_mask_r[ACL_KEY6_W-1:HALF_W];
        rr_wdata_nxt.value = stage_value_r[ACL_KEY6_W-1:HALF_W];
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_en_r   <= 1'b0;
      rd_op_r   <= 1'b0;
      rd_data_r <= 1'b0;
    end else begin
      rr_en_r   <= rr_en_nxt;
      rd_op_r   <= rr_en_nxt && !rr_we_nxt;
      rd_data_r <= rd_op_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rr_en_nxt) begin
      rr_we_r    <= rr_we_nxt;
      rr_addr_r  <= rr_addr_nxt;
      rr_wdata_r <= rr_wdata_nxt;
      rd_op_hi_r <= (state_r == ST_RD_LO) || (state_r == ST_OLD_LO);
    end
    rd_data_hi_r <= rd_op_hi_r;
  end

  ita_ram_1p #(
      .DEPTH   (R4),
      .WIDTH   (RR_W),
      .LATENCY (1),
      .REQ_PIPE(1'b0)
  ) u_rules (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (rr_en_r),
      .i_we   (rr_we_r),
      .i_addr (rr_addr_r),
      .i_wdata(rr_wdata_r),
      .o_rdata(rr_rdata)
  );

  // Captured rule: the old rule of an update is the override; the high halves are zero with
  // the IPv4 key.
  always_ff @(posedge i_clk) begin
    if ((state_r == ST_IDLE) && (state_nxt != ST_IDLE)) begin
      cap_hi_value_r <= '0;
      cap_hi_mask_r  <= '0;
    end else if (rd_data_r && rd_data_hi_r) begin
      cap_hi_value_r <= rr_rdata.value;
      cap_hi_mask_r  <= rr_rdata.mask;
    end
    if (rd_data_r && !rd_data_hi_r) begin
      cap_lo_r <= rr_rdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ovr_active_r <= 1'b0;
    end else if ((state_r == ST_OLD_WAIT) && (state_nxt == ST_NEW_LO)) begin
      ovr_active_r <= 1'b1;
    end else if (state_r == ST_RELEASE) begin
      ovr_active_r <= 1'b0;
    end
  end

  assign cap_value     = {cap_hi_value_r, cap_lo_r.value};
  assign cap_mask      = {cap_hi_mask_r, cap_lo_r.mask};
  assign o_ovr_active  = ovr_active_r;
  assign o_ovr_rule    = rule_r;
  assign o_ovr_valid   = cap_lo_r.valid;
  assign o_ovr_value   = cap_value;
  assign o_ovr_mask    = cap_mask;
  assign o_ovr_profile = cap_lo_r.profile;
  assign o_prof_we     = (state_r == ST_RELEASE) || (state_r == ST_DIRECT);
  assign o_prof_rule   = rule_r;
  assign o_prof_index  = new_prof_r;

  // ------------------------------------------------------------------------------------------
  // Responses
  // ------------------------------------------------------------------------------------------

  always_comb begin : p_rsp_nxt
    rsp_nxt       = '0;
    rsp_nxt.tag   = req_r.tag;
    rsp_nxt.index = req_r.index;
    if (req_pending_r) begin
      if (req_r.op == TBL_OP_ABORT) begin
        rsp_nxt.valid  = 1'b1;
        rsp_nxt.status = TBL_OK;
      end else if ((state_r != ST_IDLE) || !o_ready) begin
        rsp_nxt.valid  = 1'b1;
        rsp_nxt.status = TBL_ERR_BUSY;
      end else if ((req_r.op != TBL_OP_READ) && (req_r.op != TBL_OP_WRITE)) begin
        rsp_nxt.valid  = 1'b1;
        rsp_nxt.status = TBL_ERR_OP;
      end else if (!req_in_range) begin
        rsp_nxt.valid  = 1'b1;
        rsp_nxt.status = TBL_ERR_RANGE;
      end else if (req_r.op == TBL_OP_WRITE) begin
        rsp_nxt.valid  = 1'b1;
        rsp_nxt.status = TBL_OK;
      end
    end
    if ((state_r == ST_RD_WAIT) && (state_nxt == ST_IDLE)) begin
      rsp_nxt.valid  = 1'b1;
      rsp_nxt.status = TBL_OK;
      unique case (req_word)
        3'd0: begin
          rsp_nxt.rdata[ACL_W0_VALID]                  = cap_lo_r.valid;
          rsp_nxt.rdata[ACL_W0_PROFILE+:ACL_PROFILE_W] = cap_lo_r.profile;
        end
        3'd1:    rsp_nxt.rdata = DATA_W'(cap_value);
        3'd2:    rsp_nxt.rdata = DATA_W'(cap_value >> DATA_W);
        3'd3:    rsp_nxt.rdata = DATA_W'(cap_value >> (2 * DATA_W));
        3'd4:    rsp_nxt.rdata = DATA_W'(cap_mask);
        3'd5:    rsp_nxt.rdata = DATA_W'(cap_mask >> DATA_W);
        3'd6:    rsp_nxt.rdata = DATA_W'(cap_mask >> (2 * DATA_W));
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tbl_rsp <= '0;
    end else begin
      o_tbl_rsp <= rsp_nxt;
    end
  end

  logic unused_req;
  assign unused_req = ^{req_r.table_id, req_r.valid};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The override covers every chunk write of an update.
  property p_override_covers;
    @(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_VEC) && o_up_req && o_up_we |-> ovr_active_r;
  endproperty
  a_override_covers :
  assert property (p_override_covers);

  // One request at a time: none arrives while one waits for its first decision.
  property p_one_request;
    @(posedge i_clk) disable iff (!i_rst_n) req_pending_r |-> !(req_acl && !req_abort);
  endproperty
  a_one_request :
  assert property (p_one_request);

  // The direct compare's update has no override and no chunk loop.
  if (DIRECT) begin : g_direct_checks
    property p_direct_states;
      @(posedge i_clk) disable iff (!i_rst_n)
      !ovr_active_r && !vec_loop && !(state_r inside {ST_OLD_LO, ST_OLD_HI, ST_OLD_WAIT});
    endproperty
    a_direct_states :
    assert property (p_direct_states);
  end

  // The chunk loop only runs in the clear sweep and in an update.
  property p_vec_state;
    @(posedge i_clk) disable iff (!i_rst_n) (vs_r != VS_RD) |-> vec_loop;
  endproperty
  a_vec_state :
  assert property (p_vec_state);
`endif

endmodule
