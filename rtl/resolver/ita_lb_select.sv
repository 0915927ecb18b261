// ita_lb_select: one set of load-balancing groups (load-balancing chapter, "ECMP"): a bucket
// table of BUCKETS member indices per group and a member table of one row per group, MEMBERS
// entries of {enable, payload}, read together by {group, bucket}; the member choice takes the
// bucket's member when it is enabled, else the first enabled member after it (failover), and
// reports an empty group when none is enabled. A member is enabled when its entry's enable
// bit is set and, with MEMBER_DISABLE, its bit of i_member_disable (sampled with the row) is
// clear; without MEMBER_DISABLE the port is not read and no disable multiplexer is built.
// Table access (TABLE_GROUP by group * MEMBERS + member, TABLE_BUCKET by group * BUCKETS +
// bucket; READ and WRITE) takes cycles without a forwarding read; a write reads the member row
// (or the word of up to 32 / log2(MEMBERS) buckets) and writes it back with the entry changed.
// A clear sweep after reset zeroes every row (no member enabled); table requests wait for its
// end. The bucket table is not cleared: every value names a member.
// Latency: i_rd_valid in cycle X loads the address registers at that edge; o_valid, o_empty,
// o_member and o_payload are registered, valid in cycle X + 4 (entries registered at X + 3).
// A table access is answered three cycles after its last slot; a malformed one two cycles
// after its request. TBL_OP_ABORT drops an access that waits for a slot (a write whose read
// is done gives up its write back: the row is unchanged) and is answered like a malformed one
// (TBL_OK, zero data); an access in a slot runs to its next wait or its own answer.
// Handshakes: reads valid only, never stalled; table pulses.
module ita_lb_select
  import ita_pkg::*;
#(
    parameter ita_table_e TABLE_GROUP = TBL_ECMP_GROUP,
    parameter ita_table_e TABLE_BUCKET = TBL_ECMP_BUCKET,
    parameter int unsigned GROUPS = 512,
    parameter int unsigned MEMBERS = 16,
    parameter int unsigned BUCKETS = 64,
    parameter int unsigned PAYLOAD_W = 16,
    parameter bit MEMBER_DISABLE = 1'b1,  // i_member_disable is used
    localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1,
    localparam int unsigned MEMBER_W = $clog2(MEMBERS),
    localparam int unsigned BUCKET_W = $clog2(BUCKETS)
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    // forwarding read: a group and a bucket (the hash's low bits)
    input  logic                                      i_rd_valid,
    input  logic         [  GROUP_W-1:0]              i_rd_group,
    input  logic         [ BUCKET_W-1:0]              i_rd_bucket,
    // members taken out by registers (quasi-static), per group
    input  logic         [   GROUPS-1:0][MEMBERS-1:0] i_member_disable,
    // member choice, four cycles after the read
    output logic                                      o_valid,
    output logic                                      o_empty,           // no member enabled
    output logic         [ MEMBER_W-1:0]              o_member,
    output logic         [PAYLOAD_W-1:0]              o_payload,
    // table access
    input  ita_tbl_req_t                              i_tbl_req,
    output ita_tbl_rsp_t                              o_tbl_rsp,
    // clear sweep finished
    output logic                                      o_ready
);

  localparam int unsigned ENTRY_W = PAYLOAD_W + 1;  // {enable, payload}
  localparam int unsigned ROW_W = MEMBERS * ENTRY_W;
  localparam int unsigned BUCKET_ENTRIES = GROUPS * BUCKETS;
  localparam int unsigned MEMBER_ENTRIES = GROUPS * MEMBERS;
  // Buckets are stored BPR to a 32-bit word, so that the bucket table maps onto few deep macros.
  localparam int unsigned BPR_MAX = 32 / MEMBER_W;
  localparam int unsigned BPR = (BUCKETS < BPR_MAX) ? BUCKETS : BPR_MAX;
  localparam int unsigned BPR_W = $clog2(BPR);
  localparam int unsigned BWORDS = BUCKET_ENTRIES / BPR;
  localparam int unsigned BADDR_W = GROUP_W + BUCKET_W - BPR_W;

  if (GROUPS < 2 || !ita_is_pow2(GROUPS)) begin : g_check_groups
    $error("%m: %0d groups: a power of two of at least 2 required", GROUPS);
  end
  if (MEMBERS < 2 || !ita_is_pow2(
          MEMBERS
      ) || BUCKETS < MEMBERS || !ita_is_pow2(
          BUCKETS
      )) begin : g_check_members
    $error("%m: %0d members, %0d buckets: powers of two, buckets >= members", MEMBERS, BUCKETS);
  end
  if (ENTRY_W > TBL_DATA_W) begin : g_check_width
    $error("%m: %0d-bit member entry wider than the table data", ENTRY_W);
  end

  typedef struct packed {
    logic                 enable;
    logic [PAYLOAD_W-1:0] payload;
  } member_t;

  typedef member_t [MEMBERS-1:0] row_t;
  typedef logic [BPR-1:0][MEMBER_W-1:0] bword_t;

  // ------------------------------------------------------------------------------------------
  // Clear sweep of the member rows
  // ------------------------------------------------------------------------------------------

  // The sweep yields its cycle to a forwarding read; a read during the sweep sees a zero row.
  logic [GROUP_W:0] sweep_r;
  logic             sweeping;
  logic             sweep_step;

  assign sweeping   = (32'(sweep_r) < GROUPS);
  assign sweep_step = sweeping && !i_rd_valid;
  assign o_ready    = !sweeping;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= '0;
    end else if (sweep_step) begin
      sweep_r <= sweep_r + 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Table request: captured and checked; a member write takes two slots (row read, write back)
  // ------------------------------------------------------------------------------------------

  logic         req_take;
  logic         req_ok;
  logic         req_is_bucket;
  logic         req_pend_r;  // a slot is wanted
  logic         req_back_r;  // the wanted slot is a member write's write back
  logic         req_err_r;  // a malformed access is answered next cycle
  ita_tbl_req_t req_r;
  logic         grant;
  logic         busy_r;  // an access is open (from its capture to its response)
  logic         abort;  // TBL_OP_ABORT of the access that timed out
  logic         abort_pend_r;  // it met the access in a slot: taken at its next wait
  logic         abort_due;  // a slot's answer or the next wait is under way
  logic         abort_take;  // the open access is dropped and the abort answered

  assign req_take      = i_tbl_req.valid && (i_tbl_req.op != TBL_OP_ABORT)
                      && ((i_tbl_req.table_id == TABLE_GROUP)
                          || (i_tbl_req.table_id == TABLE_BUCKET));
  assign abort         = i_tbl_req.valid && (i_tbl_req.op == TBL_OP_ABORT)
                      && ((i_tbl_req.table_id == TABLE_GROUP)
                          || (i_tbl_req.table_id == TABLE_BUCKET));
  assign req_is_bucket = (i_tbl_req.table_id == TABLE_BUCKET);
  assign req_ok        = (i_tbl_req.op inside {TBL_OP_READ, TBL_OP_WRITE})
                      && (32'(i_tbl_req.index) < (req_is_bucket ? BUCKET_ENTRIES : MEMBER_ENTRIES));
  assign grant = req_pend_r && !sweeping && !i_rd_valid;

  logic                r_bucket;  // the open access is to the bucket table
  logic                r_write;
  logic [ GROUP_W-1:0] r_group;  // member access: the row
  logic [MEMBER_W-1:0] r_member;  // member access: the entry in the row
  logic [ BADDR_W-1:0] r_baddr;  // bucket access: the word
  logic [   BPR_W-1:0] r_bslot;  // bucket access: the entry in the word

  assign r_bucket = (req_r.table_id == TABLE_BUCKET);
  assign r_write  = (req_r.op == TBL_OP_WRITE);
  assign r_group  = GROUP_W'(req_r.index >> MEMBER_W);
  assign r_member = MEMBER_W'(req_r.index);
  assign r_baddr  = BADDR_W'(req_r.index >> BPR_W);
  assign r_bslot  = BPR_W'(req_r.index);

  // A granted access: [0] at the memory, [1] data out.
  logic [1:0] acc_r;
  logic       acc_back_r;  // the access at the memory is a write back
  logic       rmw_read_done;  // a write's read of the row or word has its data out

  assign rmw_read_done = acc_r[1] && r_write && !acc_back_r;
  assign abort_due     = grant || (acc_r != '0) || req_err_r || o_tbl_rsp.valid;
  assign abort_take    = (abort || abort_pend_r) && !abort_due;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_pend_r   <= 1'b0;
      req_back_r   <= 1'b0;
      req_err_r    <= 1'b0;
      busy_r       <= 1'b0;
      acc_r        <= '0;
      acc_back_r   <= 1'b0;
      abort_pend_r <= 1'b0;
    end else begin
      req_err_r    <= (req_take && !req_ok) || abort_take;
      acc_r        <= {acc_r[0], grant};
      abort_pend_r <= (abort || abort_pend_r) && abort_due && !o_tbl_rsp.valid;
      if (grant) acc_back_r <= req_back_r;
      if (req_take) begin
        req_pend_r <= req_ok;
        req_back_r <= 1'b0;
        busy_r     <= req_ok;
      end else if (abort_take) begin
        req_pend_r <= 1'b0;
        busy_r     <= 1'b0;
      end else if (rmw_read_done) begin
        req_pend_r <= 1'b1;
        req_back_r <= 1'b1;
      end else if (grant) begin
        req_pend_r <= 1'b0;
      end else if (acc_r[1]) begin
        busy_r <= 1'b0;
      end
    end
  end

  // An abort is answered through the error path with the open access's tag (the abort's).
  always_ff @(posedge i_clk) begin
    if (req_take) begin
      req_r <= i_tbl_req;
    end else if (abort_take) begin
      req_r.op <= TBL_OP_ABORT;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Memory ports: forwarding reads first, then the sweep or the table access
  // ------------------------------------------------------------------------------------------

  logic                 b_en_r;
  logic                 b_we_r;
  logic   [BADDR_W-1:0] b_addr_r;
  bword_t               b_wdata_r;
  bword_t               b_rdata;
  logic                 m_en_r;
  logic                 m_we_r;
  logic   [GROUP_W-1:0] m_addr_r;
  row_t                 m_wdata_r;
  row_t                 m_rdata;
  logic                 grant_b;  // the grant goes to the bucket table
  logic                 grant_m;

  assign grant_b = grant && r_bucket;
  assign grant_m = grant && !r_bucket;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_en_r <= 1'b0;
      b_we_r <= 1'b0;
      m_en_r <= 1'b0;
      m_we_r <= 1'b0;
    end else begin
      b_en_r <= i_rd_valid || grant_b;
      b_we_r <= grant_b && req_back_r;
      m_en_r <= i_rd_valid || sweep_step || grant_m;
      m_we_r <= sweep_step || (grant_m && req_back_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      b_addr_r <= BADDR_W'({i_rd_group, i_rd_bucket} >> BPR_W);
    end else if (grant_b) begin
      b_addr_r <= r_baddr;
    end
    if (rmw_read_done && r_bucket) begin
      b_wdata_r          <= b_rdata;
      b_wdata_r[r_bslot] <= MEMBER_W'(req_r.wdata);
    end
  end

  // The write-back row: the row as read with the addressed member replaced.
  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      m_addr_r <= i_rd_group;
    end else if (sweep_step) begin
      m_addr_r <= sweep_r[GROUP_W-1:0];
    end else if (grant_m) begin
      m_addr_r <= r_group;
    end
    if (sweeping) begin
      m_wdata_r <= '0;
    end else if (rmw_read_done && !r_bucket) begin
      m_wdata_r           <= m_rdata;
      m_wdata_r[r_member] <= member_t'(req_r.wdata[ENTRY_W-1:0]);
    end
  end

  ita_ram_1p #(
      .DEPTH  (BWORDS),
      .WIDTH  (BPR * MEMBER_W),
      .LATENCY(1)
  ) u_buckets (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (b_en_r),
      .i_we   (b_we_r),
      .i_addr (b_addr_r),
      .i_wdata(b_wdata_r),
      .o_rdata(b_rdata)
  );

  ita_ram_1p #(
      .DEPTH  (GROUPS),
      .WIDTH  (ROW_W),
      .LATENCY(1)
  ) u_members (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (m_en_r),
      .i_we   (m_we_r),
      .i_addr (m_addr_r),
      .i_wdata(m_wdata_r),
      .o_rdata(m_rdata)
  );

  // ------------------------------------------------------------------------------------------
  // Forwarding read: entries registered, member choice registered
  // ------------------------------------------------------------------------------------------

  // The member-disable multiplexer (GROUPS to 1) is selected by the read's group register and
  // sampled with the row, so that the choice stage starts from registers only.
  logic [         1:0]              rd_r;  // [0] at the memory, [1] data out
  logic [         1:0][GROUP_W-1:0] grp_r;  // the read's group, to the disable multiplexer
  logic [         1:0][  BPR_W-1:0] bslot_r;  // the read's bucket in its word
  logic [         1:0]              sweep_rd_r;  // the read met the sweep: its row reads as zero
  logic                             valid_q_r;
  logic [ MEMBERS-1:0]              disable_q_r;
  logic [MEMBER_W-1:0]              bucket_q_r;
  row_t                             row_q_r;
  logic [ MEMBERS-1:0]              disable_sel;

  if (MEMBER_DISABLE) begin : g_disable
    assign disable_sel = i_member_disable[grp_r[1]];
  end else begin : g_no_disable
    assign disable_sel = '0;
    logic unused_disable;
    assign unused_disable = ^{i_member_disable, grp_r[1]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_r       <= '0;
      sweep_rd_r <= '0;
      valid_q_r  <= 1'b0;
    end else begin
      rd_r       <= {rd_r[0], i_rd_valid};
      sweep_rd_r <= {sweep_rd_r[0], sweeping};
      valid_q_r  <= rd_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) grp_r[0] <= i_rd_group;
    if (rd_r[0]) grp_r[1] <= grp_r[0];
    if (i_rd_valid) bslot_r[0] <= i_rd_bucket[BPR_W-1:0];
    if (rd_r[0]) bslot_r[1] <= bslot_r[0];
    if (rd_r[1]) begin
      disable_q_r <= disable_sel;
      bucket_q_r  <= b_rdata[bslot_r[1]];
      row_q_r     <= sweep_rd_r[1] ? '0 : m_rdata;
    end
  end

  logic [ MEMBERS-1:0] enabled;
  logic [MEMBER_W-1:0] chosen;
  logic                empty;

  always_comb begin
    for (int unsigned m = 0; m < MEMBERS; m++) begin
      enabled[m] = row_q_r[m].enable && !disable_q_r[m];
    end
  end

  ita_lb_choice #(
      .MEMBERS(MEMBERS)
  ) u_choice (
      .i_enabled(enabled),
      .i_member (bucket_q_r),
      .o_member (chosen),
      .o_empty  (empty)
  );

  // Choice register: the rotation, priority encoder and payload multiplexer end here, so that
  // the routed merge starts from a register.
  logic                 out_valid_r;
  logic                 out_empty_r;
  logic [ MEMBER_W-1:0] out_member_r;
  logic [PAYLOAD_W-1:0] out_payload_r;
  logic [  MEMBERS-1:0] out_enabled_r;  // for the assertions
  logic [ MEMBER_W-1:0] out_bucket_r;  // for the assertions

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= valid_q_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_q_r) begin
      out_empty_r   <= empty;
      out_member_r  <= chosen;
      out_payload_r <= row_q_r[chosen].payload;
      out_enabled_r <= enabled;
      out_bucket_r  <= bucket_q_r;
    end
  end

  assign o_valid   = out_valid_r;
  assign o_empty   = out_empty_r;
  assign o_member  = out_member_r;
  assign o_payload = out_payload_r;

  // ------------------------------------------------------------------------------------------
  // Table response
  // ------------------------------------------------------------------------------------------

  logic rsp_now;

  assign rsp_now = acc_r[1] && !rmw_read_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tbl_rsp <= '0;
    end else begin
      o_tbl_rsp.valid <= req_err_r || rsp_now;
      if (req_err_r || rsp_now) begin
        o_tbl_rsp.tag    <= req_r.tag;
        o_tbl_rsp.index  <= req_r.index;
        o_tbl_rsp.status <= tbl_err_status(req_err_r, req_r.op);
        o_tbl_rsp.rdata  <= '0;
        if (rsp_now && !r_write) begin
          o_tbl_rsp.rdata <= r_bucket ? TBL_DATA_W'(b_rdata[r_bslot])
                                      : TBL_DATA_W'(m_rdata[r_member]);
        end
      end
    end
  end

  // The request's valid and the index bits past the tables are decoded at its capture.
  logic unused_req;
  assign unused_req = ^{req_r.valid, req_r.index, req_r.wdata};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_one_access;
    @(posedge i_clk) disable iff (!i_rst_n) req_take |-> !busy_r && !req_pend_r;
  endproperty
  a_one_access :
  assert property (p_one_access)
  else $error("%m: table request while another is open");

  property p_grant_alone;
    @(posedge i_clk) disable iff (!i_rst_n) grant |-> !i_rd_valid && !sweeping;
  endproperty
  a_grant_alone :
  assert property (p_grant_alone)
  else $error("%m: table access granted in a read or sweep cycle");

  // The choice is an enabled member unless the group is empty.
  property p_choice_enabled;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid && !o_empty |-> out_enabled_r[o_member];
  endproperty
  a_choice_enabled :
  assert property (p_choice_enabled)
  else $error("%m: member %0d chosen but not enabled", o_member);

  property p_keep_enabled;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_valid && out_enabled_r[out_bucket_r] |-> (o_member == out_bucket_r);
  endproperty
  a_keep_enabled :
  assert property (p_keep_enabled)
  else $error("%m: the bucket's enabled member was not chosen");
`endif

endmodule
