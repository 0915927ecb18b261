// ita_obs_hist: latency histogram of the observability unit, core clock.
// Every dequeue response of the queue manager counts one copy (and its frame bytes) in one of
// eight bins of its queue, by its queueing delay d = now - enqueue timestamp (modulo 2**24):
// bin 0 below the base B, bin k (1..6) from B + (k-1) * 2**S up to B + k * 2**S, bin 7 from
// B + 6 * 2**S; a copy that waited 2**24 cycles or more (i_aged, from ita_obs_age, in the
// third stage) counts in bin 7. Pipeline: delay subtract, base subtract, shift and clamp; the
// bin counts are rows qid * 8 + bin of a counter bank (ita_stats_bank: live and snapshot
// RAMs, read-modify-write with forwarding, one event per cycle), which takes part in the
// counter snapshot through the counter engine's epoch, clear and copy start.
// Table access (TBL_HIST: READ; WRITE of a live bin): index[9:0] row, index[12] snapshot;
// rdata and wdata [63:0] copies, [127:64] bytes. A write enters the bank in a cycle without a
// binned dequeue on another row, merged with that cycle's dequeue (the written value, then its
// increment), and answers the bin as after it. A snapshot read while a snapshot runs answers
// TBL_ERR_BUSY; one before the first snapshot reads zero. While i_freeze is high no dequeue is
// counted.
// Latency: dequeue to bank four cycles; table response about nine cycles (live, bank idle)
// or five (snapshot); a write's answer nine cycles after the dequeue response it meets.
// Handshakes: pulses; the bank's live read or write is held until taken.
module ita_obs_hist #(
    parameter ita_pkg::ita_cfg_t CFG = ita_pkg::ITA_CFG_EDGE_SWITCH
) (
    input  logic                       i_clk,         // core clock
    input  logic                       i_rst_n,       // core reset, synchronous, active low
    // dequeue responses (queue manager)
    input  logic                       i_deq_valid,
    input  ita_pkg::ita_deq_desc_t     i_deq,
    input  ita_pkg::ita_timestamp_t    i_now,         // core cycles since reset
    input  logic                       i_aged_valid,  // ita_obs_age: a verdict, for the
    input  logic                       i_aged,        // dequeue response of 2 cycles ago
    input  ita_obs_pkg::ita_hist_cfg_t i_cfg,         // HIST_CFG
    input  logic                       i_freeze,
    // counter snapshot (counter engine)
    input  logic                       i_epoch,
    input  logic                       i_clear,
    input  logic                       i_copy_start,  // pulse
    output logic                       o_copy_done,   // pulse
    input  logic                       i_snap_busy,
    input  logic                       i_snap_valid,  // a snapshot has completed
    // table access (TBL_HIST)
    input  ita_pkg::ita_tbl_req_t      i_tbl_req,
    output ita_pkg::ita_tbl_rsp_t      o_tbl_rsp
);

  import ita_pkg::*;
  import ita_stats_pkg::*;
  import ita_obs_pkg::*;

  localparam int unsigned NQ = ita_num_queues(CFG);
  localparam int unsigned ROWS = NQ * HIST_BINS;
  localparam int unsigned RW = $clog2(ROWS);
  localparam int unsigned ROW_IDX_W = QID_W + HIST_BIN_W;  // index[9:0]
  localparam int unsigned SNAP_IDX_BIT = 12;
  localparam logic [HIST_BIN_W-1:0] LAST_BIN = HIST_BIN_W'(HIST_BINS - 1);

  // ------------------------------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------------------------------

  // Binning pipeline (valid bits reset, fields loaded with their valid).
  logic                               h1_v_r;
  ita_qid_t                           h1_qid_r;
  ita_len_t                           h1_len_r;
  ita_timestamp_t                     h1_delay_r;
  logic                               h2_v_r;
  ita_qid_t                           h2_qid_r;
  ita_len_t                           h2_len_r;
  logic                               h2_below_r;  // delay below the base
  ita_timestamp_t                     h2_excess_r;  // delay - base
  logic                               h3_v_r;
  ita_qid_t                           h3_qid_r;
  ita_len_t                           h3_len_r;
  logic            [  HIST_BIN_W-1:0] h3_bin_r;
  logic            [   TIMESTAMP_W:0] excess2;
  logic            [HIST_SHIFT_W-1:0] shift2;
  ita_timestamp_t                     steps2;
  logic            [  HIST_BIN_W-1:0] bin2;
  logic            [   ROW_IDX_W-1:0] evt_row;
  // Bank.
  logic                               rd_req;  // the table port's read request
  logic                               live_rd_req;
  logic                               rd_grant;
  logic                               snap_cp_r;  // the snapshot row is read
  logic                               rd_taken;
  logic                               wr_go;  // the write enters the bank
  logic            [  TBL_DATA_W-1:0] wdata_r;  // the held request's write data
  logic                               rd_valid;
  ita_stats_row_t                     rd_data;
  logic                               snap_rd_en;
  ita_stats_row_t                     snap_rd_data;
  // Table read.
  logic                               req_decode;
  ita_tbl_op_e                        req_op;
  logic            [ TBL_INDEX_W-1:0] req_index;
  logic                               req_snap;
  logic            [   ROW_IDX_W-1:0] req_row;
  ita_tbl_status_e                    dec_status;
  ita_stats_row_t                     tbl_rd_data;

  // ------------------------------------------------------------------------------------------
  // Binning: delay, excess over the base, bin
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      h1_v_r <= 1'b0;
      h2_v_r <= 1'b0;
      h3_v_r <= 1'b0;
    end else begin
      h1_v_r <= i_deq_valid && !i_freeze;
      h2_v_r <= h1_v_r;
      h3_v_r <= h2_v_r;
    end
  end

  // Stage 1: the queueing delay (modulo 2**24, the timestamp's wrap).
  always_ff @(posedge i_clk) begin
    if (i_deq_valid) begin
      h1_qid_r   <= i_deq.qid;
      h1_len_r   <= i_deq.frame_len;
      h1_delay_r <= i_now - i_deq.timestamp;
    end
  end

  // Stage 2: the delay's excess over the base, and whether it is below it.
  assign excess2 = {1'b0, h1_delay_r} - {1'b0, i_cfg.base};

  always_ff @(posedge i_clk) begin
    if (h1_v_r) begin
      h2_qid_r    <= h1_qid_r;
      h2_len_r    <= h1_len_r;
      h2_below_r  <= excess2[TIMESTAMP_W];
      h2_excess_r <= excess2[TIMESTAMP_W-1:0];
    end
  end

  // Stage 3: steps of 2**S above the base, clamped to the last bin.
  assign shift2 = (i_cfg.shift > HIST_SHIFT_W'(HIST_SHIFT_MAX)) ? HIST_SHIFT_W'(HIST_SHIFT_MAX)
                                                                 : i_cfg.shift;
  assign steps2 = h2_excess_r >> shift2;

  // A copy that waited 2^24 cycles or more (its delay wrapped) saturates into the top bin.
  always_comb begin
    if (i_aged) begin
      bin2 = LAST_BIN;
    end else if (h2_below_r) begin
      bin2 = '0;
    end else if (steps2 >= TIMESTAMP_W'(HIST_BINS - 2)) begin
      bin2 = LAST_BIN;
    end else begin
      bin2 = HIST_BIN_W'(steps2) + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (h2_v_r) begin
      h3_qid_r <= h2_qid_r;
      h3_len_r <= h2_len_r;
      h3_bin_r <= bin2;
    end
  end

  assign evt_row = {h3_qid_r, h3_bin_r};

  // ------------------------------------------------------------------------------------------
  // Bin counters
  // ------------------------------------------------------------------------------------------

  ita_stats_bank #(
      .ROWS(ROWS)
  ) u_bank (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_evt_valid   (h3_v_r),
      .i_evt_row     (evt_row[RW-1:0]),
      .i_evt_bytes   (STAT_BYTES_W'(h3_len_r)),
      .i_rd_req      (live_rd_req),
      .i_rd_row      (req_row[RW-1:0]),
      .o_rd_taken    (rd_taken),
      .o_rd_valid    (rd_valid),
      .o_rd_data     (rd_data),
      .i_wr_go       (wr_go),
      .i_wr_frames   (1'b1),
      .i_wr_bytes    (1'b1),
      .i_wr_data     (ita_stats_row_t'(wdata_r)),
      .i_epoch       (i_epoch),
      .i_clear       (i_clear),
      .i_copy_start  (i_copy_start),
      .o_copy_done   (o_copy_done),
      .i_snap_rd_en  (snap_rd_en),
      .i_snap_rd_row (req_row[RW-1:0]),
      .o_snap_rd_data(snap_rd_data)
  );

  // ------------------------------------------------------------------------------------------
  // Table read
  // ------------------------------------------------------------------------------------------

  assign req_snap = req_index[SNAP_IDX_BIT];
  assign req_row  = req_index[ROW_IDX_W-1:0];

  always_comb begin
    logic [TBL_INDEX_W-1:0] other_bits;
    other_bits                = req_index;
    other_bits[SNAP_IDX_BIT]  = 1'b0;
    other_bits[ROW_IDX_W-1:0] = '0;
    dec_status                = TBL_OK;
    if (!((req_op == TBL_OP_READ) || ((req_op == TBL_OP_WRITE) && !req_snap))) begin
      dec_status = TBL_ERR_OP;
    end else if ((other_bits != '0) || (32'(req_row) >= ROWS)) begin
      dec_status = TBL_ERR_RANGE;
    end else if (req_snap && i_snap_busy) begin
      dec_status = TBL_ERR_BUSY;
    end
  end

  // A live read waits for an idle slot of the bank (o_rd_taken) and its read-modify-write
  // pipeline (o_rd_valid); a write for a cycle whose binned dequeue, if any, is on its row; a
  // snapshot read is one RAM read, granted at once.
  assign live_rd_req = rd_req && !req_snap && (req_op == TBL_OP_READ);
  assign wr_go       = rd_req && (req_op == TBL_OP_WRITE) && (!h3_v_r || (evt_row == req_row));
  assign snap_rd_en  = rd_req && req_snap;
  assign rd_grant    = rd_req && (req_snap || rd_taken || wr_go);

  // The write data of a request (an abort carries none and keeps it).
  always_ff @(posedge i_clk) begin
    if (i_tbl_req.valid && (i_tbl_req.table_id == TBL_HIST) && (i_tbl_req.op != TBL_OP_ABORT)) begin
      wdata_r <= i_tbl_req.wdata;
    end
  end
  assign tbl_rd_data = req_snap ? (i_snap_valid ? snap_rd_data : '0) : rd_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_cp_r <= 1'b0;
    end else begin
      snap_cp_r <= snap_rd_en;
    end
  end

  ita_obs_tbl_port #(
      .TABLE(TBL_HIST)
  ) u_tbl_port (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_tbl_req (i_tbl_req),
      .o_tbl_rsp (o_tbl_rsp),
      .o_decode  (req_decode),
      .o_op      (req_op),
      .o_index   (req_index),
      .i_status  (dec_status),
      .o_rd_req  (rd_req),
      .i_rd_grant(rd_grant),
      .i_rd_valid(req_snap ? snap_cp_r : rd_valid),
      .i_rd_data (TBL_DATA_W'(tbl_rd_data))
  );

  logic unused_decode;
  assign unused_decode = req_decode;

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------

  if (ROWS > (1 << ROW_IDX_W)) begin : g_check_rows
    $error("%m: %0d histogram rows exceed the TBL_HIST index", ROWS);
  end
  if ($bits(ita_stats_row_t) > TBL_DATA_W) begin : g_check_row
    $error("%m: a histogram row does not fit the table data");
  end

  // Dequeue fields the histogram does not use; row bits above the bank's index.
  logic unused_deq;
  assign unused_deq = ^{i_deq.head_cell, i_deq.cell_count, i_deq.src_port, i_deq.action,
                        i_deq.trap_reason, i_deq.mirror, i_deq.trace, i_deq.copy,
                        i_deq.edit_idx, i_deq.hdr, i_deq.bridged, i_deq.vid, i_deq.dscp,
                        evt_row, req_row};

`ifndef SYNTHESIS

  property p_qid_range;
    @(posedge i_clk) disable iff (!i_rst_n) h1_v_r |-> (32'(h1_qid_r) < NQ);
  endproperty
  a_qid_range :
  assert property (p_qid_range)
  else $error("%m: dequeue of a queue that does not exist");
  // The age verdict of every counted dequeue arrives with the bin stage.
  property p_aged_aligned;
    @(posedge i_clk) disable iff (!i_rst_n) h2_v_r |-> i_aged_valid;
  endproperty
  a_aged_aligned :
  assert property (p_aged_aligned)
  else $error("%m: no age verdict for the dequeue in the bin stage");
`endif

endmodule
