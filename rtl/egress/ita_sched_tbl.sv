// ita_sched_tbl: TBL_SCHED access and the queue-level configuration of the egress scheduler.
// Entries: 0x000 + qid (queue: weight, group, shaper), 0x100 + port (port shaper), 0x200 +
// port (DWRR group: level, shaper). READ and WRITE only (else TBL_ERR_OP); an index outside
// the three ranges is TBL_ERR_RANGE. Stage A registers the checked request; stage B writes
// the entry (bucket configuration through o_bucket_write, weights, groups and levels here) or
// selects the entry's fields and live state into the response register. Writes leave token
// counts and deficits alone.
// Latency: the response is a pulse two cycles after the request; a write is in force from the
// cycle after stage B. TBL_OP_ABORT (nothing waits here) is answered like a read, TBL_OK with
// zero data, unless the aborted access's answer is in stage A or B (it answers the abort).
// Handshakes: i_tbl_req and o_tbl_rsp pulses (the response with the request's tag and index),
// one access outstanding.
module ita_sched_tbl
  import ita_pkg::*;
  import ita_sched_pkg::*;
#(
    parameter  ita_pkg::ita_cfg_t CFG = ita_pkg::ITA_CFG_EDGE_SWITCH,
    localparam int unsigned       NA  = ita_pkg::ita_num_all_ports(CFG),
    localparam int unsigned       NQ  = ita_pkg::ita_num_queues(CFG),
    localparam int unsigned       NB  = NQ + 2 * NA                       // buckets
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    // table access
    input  ita_tbl_req_t                                 i_tbl_req,
    output ita_tbl_rsp_t                                 o_tbl_rsp,
    // bucket configuration and state (queues, then ports, then DWRR groups)
    output logic                 [NB-1:0]                o_bucket_write,
    output ita_bucket_cfg_t                              o_bucket_wdata,
    input  ita_bucket_cfg_t      [NB-1:0]                i_bucket_cfg,
    input  logic                 [NB-1:0][  TOKEN_W-1:0] i_bucket_count,
    // queue-level configuration and state
    output ita_queue_sched_cfg_t [NQ-1:0]                o_qcfg,
    output logic                 [NA-1:0][  LEVEL_W-1:0] o_level,
    input  logic                 [NQ-1:0][DEFICIT_W-1:0] i_deficit
);

  localparam int unsigned BW = $clog2(NB);
  localparam int unsigned LOW_W = TBL_SCHED_KIND_LSB;
  localparam int unsigned HIGH_LSB = TBL_SCHED_KIND_LSB + TBL_SCHED_KIND_W;
  localparam int unsigned TOKENS_W = 32;

  if (NQ > (1 << LOW_W) || NA > (1 << LOW_W)) begin : g_check_index
    $error("%m: %0d queues or %0d ports do not fit the TBL_SCHED index ranges", NQ, NA);
  end

  // ------------------------------------------------------------------------------------------
  // Stage A: check and register the request
  // ------------------------------------------------------------------------------------------

  logic                              mine;
  ita_sched_entry_e                  kind;
  logic             [     LOW_W-1:0] low;
  ita_tbl_status_e                   check;
  logic             [        BW-1:0] bucket;
  logic                              a_valid_r;
  logic                              a_write_r;
  ita_tbl_status_e                   a_status_r;
  ita_sched_entry_e                  a_kind_r;
  logic             [     LOW_W-1:0] a_low_r;
  logic             [        BW-1:0] a_bucket_r;
  logic             [ TBL_TAG_W-1:0] a_tag_r;
  logic             [TBL_DATA_W-1:0] a_wdata_r;

  logic                              abort;  // TBL_OP_ABORT of the access that timed out
  logic                              a_abort_r;
  logic                              rsp_valid_r;  // stage B: the response pulse

  assign abort = i_tbl_req.valid && (i_tbl_req.table_id == TBL_SCHED)
              && (i_tbl_req.op == TBL_OP_ABORT);
  assign mine  = i_tbl_req.valid && (i_tbl_req.table_id == TBL_SCHED)
              && !(abort && (a_valid_r || rsp_valid_r));
  assign kind = ita_sched_entry_e'(i_tbl_req.index[TBL_SCHED_KIND_LSB+:TBL_SCHED_KIND_W]);
  assign low = i_tbl_req.index[LOW_W-1:0];

  always_comb begin
    check = TBL_OK;
    if (i_tbl_req.op == TBL_OP_ABORT) begin
      check = TBL_OK;
    end else if (!(i_tbl_req.op inside {TBL_OP_READ, TBL_OP_WRITE})) begin
      check = TBL_ERR_OP;
    end else if (i_tbl_req.index[TBL_INDEX_W-1:HIGH_LSB] != '0) begin
      check = TBL_ERR_RANGE;
    end else begin
      unique case (kind)
        SCHED_ENTRY_QUEUE:                   if (32'(low) >= NQ) check = TBL_ERR_RANGE;
        SCHED_ENTRY_PORT, SCHED_ENTRY_GROUP: if (32'(low) >= NA) check = TBL_ERR_RANGE;
        default:                             check = TBL_ERR_RANGE;
      endcase
    end
  end

  always_comb begin
    unique case (kind)
      SCHED_ENTRY_PORT:  bucket = BW'(NQ + 32'(low));
      SCHED_ENTRY_GROUP: bucket = BW'(NQ + NA + 32'(low));
      default:           bucket = BW'(low);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= mine;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mine) begin
      a_write_r  <= (i_tbl_req.op == TBL_OP_WRITE);
      a_abort_r  <= abort;
      a_status_r <= check;
      a_kind_r   <= kind;
      a_low_r    <= low;
      a_bucket_r <= bucket;
      a_tag_r    <= i_tbl_req.tag;
      a_wdata_r  <= i_tbl_req.wdata;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage B: writes
  // ------------------------------------------------------------------------------------------

  logic a_ok_write;

  assign a_ok_write = a_valid_r && (a_status_r == TBL_OK) && a_write_r;

  always_comb begin
    o_bucket_wdata.enable = a_wdata_r[SCHED_ENABLE_BIT];
    o_bucket_wdata.rate   = a_wdata_r[SCHED_RATE_LSB+:RATE_W];
    o_bucket_wdata.burst  = a_wdata_r[SCHED_BURST_LSB+:BURST_W];
    for (int unsigned b = 0; b < NB; b++) begin
      o_bucket_write[b] = a_ok_write && (32'(a_bucket_r) == b);
    end
  end

  ita_queue_sched_cfg_t [NQ-1:0]              qcfg_r;
  logic                 [NA-1:0][LEVEL_W-1:0] level_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qcfg_r  <= {NQ{QUEUE_SCHED_CFG_RESET}};
      level_r <= '0;
    end else if (a_ok_write) begin
      for (int unsigned q = 0; q < NQ; q++) begin
        if ((a_kind_r == SCHED_ENTRY_QUEUE) && (32'(a_low_r) == q)) begin
          qcfg_r[q].weight <= a_wdata_r[SCHED_WEIGHT_LSB+:WEIGHT_W];
          qcfg_r[q].dwrr   <= a_wdata_r[SCHED_DWRR_BIT];
        end
      end
      for (int unsigned p = 0; p < NA; p++) begin
        if ((a_kind_r == SCHED_ENTRY_GROUP) && (32'(a_low_r) == p)) begin
          level_r[p] <= a_wdata_r[SCHED_LEVEL_LSB+:LEVEL_W];
        end
      end
    end
  end

  assign o_qcfg  = qcfg_r;
  assign o_level = level_r;

  // ------------------------------------------------------------------------------------------
  // Stage B: read select and the response register
  // ------------------------------------------------------------------------------------------

  logic         [TBL_DATA_W-1:0] rdata;
  ita_tbl_rsp_t                  rsp_r;  // payload; valid bit from rsp_valid_r

  always_comb begin
    ita_bucket_cfg_t                        sel_cfg;
    logic                 [TOKEN_INT_W-1:0] sel_count;
    ita_queue_sched_cfg_t                   sel_qcfg;
    logic                 [  DEFICIT_W-1:0] sel_deficit;
    logic                 [    LEVEL_W-1:0] sel_level;
    sel_cfg     = '0;
    sel_count   = '0;
    sel_qcfg    = '0;
    sel_deficit = '0;
    sel_level   = '0;
    for (int unsigned b = 0; b < NB; b++) begin
      if (32'(a_bucket_r) == b) begin
        sel_cfg   = i_bucket_cfg[b];
        sel_count = i_bucket_count[b][TOKEN_W-1:TOKEN_FRAC_W];
      end
    end
    for (int unsigned q = 0; q < NQ; q++) begin
      if (32'(a_low_r) == q) begin
        sel_qcfg    = qcfg_r[q];
        sel_deficit = i_deficit[q];
      end
    end
    for (int unsigned p = 0; p < NA; p++) begin
      if (32'(a_low_r) == p) sel_level = level_r[p];
    end
    rdata                             = '0;
    rdata[SCHED_ENABLE_BIT]           = sel_cfg.enable;
    rdata[SCHED_RATE_LSB+:RATE_W]     = sel_cfg.rate;
    rdata[SCHED_BURST_LSB+:BURST_W]   = sel_cfg.burst;
    // Whole bytes of the count, sign-extended.
    rdata[SCHED_TOKENS_LSB+:TOKENS_W] = TOKENS_W'($signed(sel_count));
    if (a_kind_r == SCHED_ENTRY_QUEUE) begin
      rdata[SCHED_WEIGHT_LSB+:WEIGHT_W]   = sel_qcfg.weight;
      rdata[SCHED_DWRR_BIT]               = sel_qcfg.dwrr;
      rdata[SCHED_DEFICIT_LSB+:DEFICIT_W] = sel_deficit;
    end
    if (a_kind_r == SCHED_ENTRY_GROUP) begin
      rdata[SCHED_LEVEL_LSB+:LEVEL_W] = sel_level;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= a_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_valid_r) begin
      rsp_r.valid  <= 1'b1;
      rsp_r.tag    <= a_tag_r;
      rsp_r.status <= a_status_r;
      rsp_r.index  <= TBL_INDEX_W'({a_kind_r, a_low_r});
      rsp_r.rdata  <= (a_write_r || a_abort_r || (a_status_r != TBL_OK)) ? '0 : rdata;
    end
  end

  always_comb begin
    o_tbl_rsp       = rsp_r;
    o_tbl_rsp.valid = rsp_valid_r;
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_tbl_one_outstanding;
    @(posedge i_clk) disable iff (!i_rst_n) mine && !abort |-> !a_valid_r && !rsp_valid_r;
  endproperty
  a_tbl_one_outstanding :
  assert property (p_tbl_one_outstanding)
  else $error("%m: table access while another is in progress");

  property p_bucket_write_onehot;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        o_bucket_write
    );
  endproperty
  a_bucket_write_onehot :
  assert property (p_bucket_write_onehot)
  else $error("%m: more than one bucket written");
`endif

endmodule
