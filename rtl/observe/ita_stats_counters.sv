// ita_stats_counters: statistics counter engine of the observability unit, core clock.
// 64-bit frame and byte counters per port, per queue and per drop reason, in nine banks
// (ita_stats_bank), one per event source and counter group, so that each bank takes at most
// one update per cycle: rx, tx, port drops before the bus (idrop) and at the join (drop),
// reason drops from idrop and from drop, queue enqueue, dequeue and drop. An idrop event
// updates two banks, a drop event two or three, in the same cycle. A port's or a reason's drop
// counter is the sum of its two banks, added when it is read.
// Table access (TBL_COUNTER live: READ and WRITE; TBL_SNAPSHOT: READ), index layout of the
// interfaces chapter; rdata[63:0] the addressed counter and, for a frame counter (even index),
// rdata[127:64] the byte counter of the same row, so one read returns a whole row. A live read
// takes an idle slot of the bank pipelines, a snapshot read uses the snapshot memories' own
// read ports. A write of an even index sets the row (frames wdata[63:0], bytes wdata[127:64]),
// of an odd index the byte counter alone; it enters every bank of the counter in one cycle
// without an event on another row, merged with that cycle's event (the written value, then the
// event's increment), and answers the counter as after that cycle. Out-of-range indices answer
// TBL_ERR_RANGE, other ops TBL_ERR_OP. A snapshot read before the first snapshot returns zero.
// Snapshot: i_snap_go (ignored while one runs) toggles the epoch, so that every event taken
// from the next cycle on belongs to the new interval, and starts the copiers; o_snap_done
// pulses when every bank has copied every row. i_snap_clear (sampled with go) restarts the
// live counters from zero at the snapshot point. The histogram bank outside this module takes
// part through o_snap_epoch, o_snap_clr, o_copy_start and i_copy_done. A TBL_SNAPSHOT read
// while a snapshot is being copied answers TBL_ERR_BUSY.
// Latency: events reach the banks one cycle after the input; a response pulse follows the
// request by 10 cycles (live, bank idle) or 6 (snapshot); a write's answer leaves nine cycles
// after the input cycle of the events it meets. Handshakes: all pulses.
module ita_stats_counters #(
    parameter ita_pkg::ita_cfg_t CFG = ita_pkg::ITA_CFG_EDGE_SWITCH
) (
    input  logic                   i_clk,         // core clock
    input  logic                   i_rst_n,       // core reset, synchronous, active low
    // statistics events, one per source per cycle
    input  ita_pkg::ita_stat_evt_t i_evt_rx,      // frame entered the core bus
    input  ita_pkg::ita_stat_evt_t i_evt_idrop,   // frame dropped before the bus
    input  ita_pkg::ita_stat_evt_t i_evt_drop,    // frame dropped at the join
    input  ita_pkg::ita_stat_evt_t i_evt_enq,     // copy enqueued
    input  ita_pkg::ita_stat_evt_t i_evt_deq,     // copy dequeued
    input  ita_pkg::ita_stat_evt_t i_evt_tx,      // frame left on a port
    // snapshot control
    input  logic                   i_snap_go,     // pulse
    input  logic                   i_snap_clear,  // sampled with i_snap_go
    output logic                   o_snap_done,   // pulse
    // snapshot of the histogram bank, which copies with the counter banks
    output logic                   o_snap_epoch,  // current snapshot epoch
    output logic                   o_snap_clr,    // the current snapshot clears live rows
    output logic                   o_copy_start,  // pulse: start the copier
    input  logic                   i_copy_done,   // pulse: its last row is copied
    output logic                   o_snap_busy,   // a snapshot is being copied
    output logic                   o_snap_valid,  // a snapshot has completed
    // table access (TBL_COUNTER, TBL_SNAPSHOT)
    input  ita_pkg::ita_tbl_req_t  i_tbl_req,
    output ita_pkg::ita_tbl_rsp_t  o_tbl_rsp
);

  import ita_pkg::*;
  import ita_stats_pkg::*;

  localparam int unsigned NA = ita_num_all_ports(CFG);
  localparam int unsigned NQ = ita_num_queues(CFG);
  localparam int unsigned BANK_W = $bits(ita_stats_bank_e);

  // Table read sequence.
  typedef enum logic [2:0] {
    TS_IDLE    = 3'd0,
    TS_DECODE  = 3'd1,
    TS_LIVE    = 3'd2,
    TS_SNAP_RD = 3'd3,
    TS_SNAP_CP = 3'd4,
    TS_ADD_LO  = 3'd5,
    TS_ADD_HI  = 3'd6,
    TS_ERROR   = 3'd7
  } ita_tbl_state_e;

  // ------------------------------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------------------------------

  // Registered events (valid bits apart, with reset).
  ita_stat_evt_t   [     NUM_SRCS-1:0]                    evt_in;
  logic            [     NUM_SRCS-1:0]                    evt_valid_r;
  ita_stat_evt_t   [     NUM_SRCS-1:0]                    evt_data_r;
  ita_stat_evt_t                                          rx_r;
  ita_stat_evt_t                                          idrop_r;
  ita_stat_evt_t                                          drop_r;
  ita_stat_evt_t                                          enq_r;
  ita_stat_evt_t                                          deq_r;
  ita_stat_evt_t                                          tx_r;
  logic                                                   rx_port_ok;
  logic                                                   tx_port_ok;
  logic                                                   idrop_port_ok;
  logic                                                   drop_port_ok;
  logic                                                   drop_qid_ok;
  logic                                                   enq_qid_ok;
  logic                                                   deq_qid_ok;
  // Bank inputs and outputs.
  logic            [    NUM_BANKS-1:0]                    bank_evt_valid;
  logic            [    NUM_BANKS-1:0][MAX_ROW_IDX_W-1:0] bank_evt_row;
  logic            [    NUM_BANKS-1:0][ STAT_BYTES_W-1:0] bank_evt_bytes;
  logic            [    NUM_BANKS-1:0]                    bank_rd_req_r;
  logic            [    NUM_BANKS-1:0]                    bank_rd_taken;
  logic            [    NUM_BANKS-1:0]                    bank_rd_valid;
  ita_stats_row_t  [    NUM_BANKS-1:0]                    bank_rd_data;
  logic            [    NUM_BANKS-1:0]                    bank_wr_go;
  logic            [    NUM_BANKS-1:0]                    bank_taken;  // read or write entered
  logic            [    NUM_BANKS-1:0]                    bank_copy_done;
  logic            [    NUM_BANKS-1:0]                    bank_snap_rd_en;
  ita_stats_row_t  [    NUM_BANKS-1:0]                    bank_snap_rd_data;
  // Snapshot control.
  logic                                                   snap_busy_r;
  logic                                                   snap_valid_r;  // a snapshot completed
  logic                                                   epoch_r;
  logic                                                   clear_r;
  logic                                                   copy_start_r;
  logic            [    NUM_BANKS-1:0]                    copy_seen_r;
  logic                                                   ext_seen_r;  // histogram bank copied
  logic                                                   snap_start;
  logic                                                   snap_finish;
  logic                                                   snap_done_r;
  // Table read.
  ita_tbl_state_e                                         ts_r;
  ita_tbl_state_e                                         ts_nxt;
  logic                                                   req_take;
  logic                                                   req_snapshot_r;  // TBL_SNAPSHOT
  ita_tbl_op_e                                            req_op_r;
  logic            [  TBL_INDEX_W-1:0]                    req_index_r;
  ita_stats_row_t                                         wr_row_r;  // the written bank's row
  logic            [    NUM_BANKS-1:0]                    wr_sel_r;  // banks of the write
  logic            [    NUM_BANKS-1:0]                    wr_val_r;  // the bank that takes wdata
  logic                                                   wr_pend_r;  // waits for its cycle
  logic            [    NUM_BANKS-1:0]                    bank_wr_ok;  // no event on another row
  logic                                                   wr_go;
  ita_tbl_status_e                                        dec_status;
  ita_stats_bank_e                                        dec_bank_a;
  ita_stats_bank_e                                        dec_bank_b;
  logic                                                   dec_has_b;
  logic                                                   dec_bytes;
  logic            [MAX_ROW_IDX_W-1:0]                    dec_row;
  ita_tbl_status_e                                        status_r;
  ita_stats_bank_e                                        bank_a_r;
  ita_stats_bank_e                                        bank_b_r;
  logic                                                   has_b_r;
  logic                                                   bytes_r;  // byte (1) or frame counter
  logic            [MAX_ROW_IDX_W-1:0]                    row_r;
  logic                                                   got_a_r;
  logic                                                   got_b_r;
  logic            [        CNT_W-1:0]                    val_a_r;
  logic            [        CNT_W-1:0]                    val_b_r;
  logic            [       HALF_W-1:0]                    sum_lo_r;
  logic                                                   sum_carry_r;
  logic            [        CNT_W-1:0]                    row_a_r;  // byte counter of the row
  logic            [        CNT_W-1:0]                    row_b_r;
  logic            [       HALF_W-1:0]                    row_lo_r;
  logic                                                   row_carry_r;
  logic            [        CNT_W-1:0]                    live_a;
  logic            [        CNT_W-1:0]                    live_b;
  logic            [        CNT_W-1:0]                    snap_a;
  logic            [        CNT_W-1:0]                    snap_b;
  ita_tbl_rsp_t                                           rsp_r;
  logic            [    TBL_TAG_W-1:0]                    req_tag_r;

  // Frame or byte counter of a row.
  function automatic logic [CNT_W-1:0] pick(ita_stats_row_t row, logic bytes);
    return bytes ? row.bytes : row.frames;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Events: registered, then mapped onto the banks
  // ------------------------------------------------------------------------------------------

  always_comb begin
    evt_in[SRC_RX]    = i_evt_rx;
    evt_in[SRC_IDROP] = i_evt_idrop;
    evt_in[SRC_DROP]  = i_evt_drop;
    evt_in[SRC_ENQ]   = i_evt_enq;
    evt_in[SRC_DEQ]   = i_evt_deq;
    evt_in[SRC_TX]    = i_evt_tx;
  end

  for (genvar src = 0; src < NUM_SRCS; src++) begin : g_evt_reg
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        evt_valid_r[src] <= 1'b0;
      end else begin
        evt_valid_r[src] <= evt_in[src].valid;
      end
    end

    // Event fields are datapath: loaded with their valid bit.
    always_ff @(posedge i_clk) begin
      if (evt_in[src].valid) evt_data_r[src] <= evt_in[src];
    end
  end

  // The registered events with their reset valid bits.
  always_comb begin
    rx_r          = evt_data_r[SRC_RX];
    rx_r.valid    = evt_valid_r[SRC_RX];
    idrop_r       = evt_data_r[SRC_IDROP];
    idrop_r.valid = evt_valid_r[SRC_IDROP];
    drop_r        = evt_data_r[SRC_DROP];
    drop_r.valid  = evt_valid_r[SRC_DROP];
    enq_r         = evt_data_r[SRC_ENQ];
    enq_r.valid   = evt_valid_r[SRC_ENQ];
    deq_r         = evt_data_r[SRC_DEQ];
    deq_r.valid   = evt_valid_r[SRC_DEQ];
    tx_r          = evt_data_r[SRC_TX];
    tx_r.valid    = evt_valid_r[SRC_TX];
  end

  // An event naming a port or queue that does not exist is not counted (and asserted on).
  assign rx_port_ok    = (32'(rx_r.port) < NA);
  assign tx_port_ok    = (32'(tx_r.port) < NA);
  assign idrop_port_ok = (32'(idrop_r.port) < NA);
  assign drop_port_ok  = (32'(drop_r.port) < NA);
  assign drop_qid_ok   = (32'(drop_r.qid) < NQ);
  assign enq_qid_ok    = (32'(enq_r.qid) < NQ);
  assign deq_qid_ok    = (32'(deq_r.qid) < NQ);

  always_comb begin
    bank_evt_valid                 = '0;
    bank_evt_row                   = '0;
    bank_evt_bytes                 = '0;
    // Received and transmitted frames and bytes per port.
    bank_evt_valid[BANK_RX]        = rx_r.valid && rx_port_ok;
    bank_evt_row[BANK_RX]          = MAX_ROW_IDX_W'(rx_r.port);
    bank_evt_bytes[BANK_RX]        = rx_r.bytes;
    bank_evt_valid[BANK_TX]        = tx_r.valid && tx_port_ok;
    bank_evt_row[BANK_TX]          = MAX_ROW_IDX_W'(tx_r.port);
    bank_evt_bytes[BANK_TX]        = tx_r.bytes;
    // A drop before the bus: its ingress port and its reason.
    bank_evt_valid[BANK_PORT_IDRP] = idrop_r.valid && idrop_port_ok;
    bank_evt_row[BANK_PORT_IDRP]   = MAX_ROW_IDX_W'(idrop_r.port);
    bank_evt_bytes[BANK_PORT_IDRP] = idrop_r.bytes;
    bank_evt_valid[BANK_RSN_IDRP]  = idrop_r.valid;
    bank_evt_row[BANK_RSN_IDRP]    = MAX_ROW_IDX_W'(idrop_r.reason);
    bank_evt_bytes[BANK_RSN_IDRP]  = idrop_r.bytes;
    // A drop at the join: its ingress port, its reason and, once chosen, its queue.
    bank_evt_valid[BANK_PORT_DROP] = drop_r.valid && drop_port_ok;
    bank_evt_row[BANK_PORT_DROP]   = MAX_ROW_IDX_W'(drop_r.port);
    bank_evt_bytes[BANK_PORT_DROP] = drop_r.bytes;
    bank_evt_valid[BANK_RSN_DROP]  = drop_r.valid;
    bank_evt_row[BANK_RSN_DROP]    = MAX_ROW_IDX_W'(drop_r.reason);
    bank_evt_bytes[BANK_RSN_DROP]  = drop_r.bytes;
    bank_evt_valid[BANK_Q_DROP]    = drop_r.valid && drop_r.has_qid && drop_qid_ok;
    bank_evt_row[BANK_Q_DROP]      = MAX_ROW_IDX_W'(drop_r.qid);
    bank_evt_bytes[BANK_Q_DROP]    = drop_r.bytes;
    // Enqueued and dequeued copies per queue.
    bank_evt_valid[BANK_Q_ENQ]     = enq_r.valid && enq_qid_ok;
    bank_evt_row[BANK_Q_ENQ]       = MAX_ROW_IDX_W'(enq_r.qid);
    bank_evt_bytes[BANK_Q_ENQ]     = enq_r.bytes;
    bank_evt_valid[BANK_Q_DEQ]     = deq_r.valid && deq_qid_ok;
    bank_evt_row[BANK_Q_DEQ]       = MAX_ROW_IDX_W'(deq_r.qid);
    bank_evt_bytes[BANK_Q_DEQ]     = deq_r.bytes;
  end

  // ------------------------------------------------------------------------------------------
  // Banks
  // ------------------------------------------------------------------------------------------

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    localparam int unsigned ROWS = ita_stats_bank_rows(CFG, bank);
    localparam int unsigned RW = $clog2(ROWS);

    ita_stats_bank #(
        .ROWS(ROWS)
    ) u_bank (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_evt_valid   (bank_evt_valid[bank]),
        .i_evt_row     (bank_evt_row[bank][RW-1:0]),
        .i_evt_bytes   (bank_evt_bytes[bank]),
        .i_rd_req      (bank_rd_req_r[bank]),
        .i_rd_row      (row_r[RW-1:0]),
        .o_rd_taken    (bank_rd_taken[bank]),
        .o_rd_valid    (bank_rd_valid[bank]),
        .o_rd_data     (bank_rd_data[bank]),
        .i_wr_go       (bank_wr_go[bank]),
        .i_wr_frames   (!bytes_r),
        .i_wr_bytes    (1'b1),
        .i_wr_data     (wr_val_r[bank] ? wr_row_r : '0),
        .i_epoch       (epoch_r),
        .i_clear       (clear_r),
        .i_copy_start  (copy_start_r),
        .o_copy_done   (bank_copy_done[bank]),
        .i_snap_rd_en  (bank_snap_rd_en[bank]),
        .i_snap_rd_row (row_r[RW-1:0]),
        .o_snap_rd_data(bank_snap_rd_data[bank])
    );

    // Upper row bits are zero by construction (range checks above and at decode).
    if (RW < MAX_ROW_IDX_W) begin : g_unused_row
      logic unused_row;
      assign unused_row = ^bank_evt_row[bank][MAX_ROW_IDX_W-1:RW];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Snapshot control
  // ------------------------------------------------------------------------------------------

  assign snap_start  = i_snap_go && !snap_busy_r;
  assign snap_finish = snap_busy_r && (&copy_seen_r) && ext_seen_r && !copy_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_busy_r  <= 1'b0;
      snap_valid_r <= 1'b0;
      epoch_r      <= 1'b0;
      clear_r      <= 1'b0;
      copy_start_r <= 1'b0;
      copy_seen_r  <= '0;
      ext_seen_r   <= 1'b0;
      snap_done_r  <= 1'b0;
    end else begin
      copy_start_r <= snap_start;
      snap_done_r  <= snap_finish;
      if (snap_start) begin
        snap_busy_r <= 1'b1;
        epoch_r     <= !epoch_r;
        clear_r     <= i_snap_clear;
        copy_seen_r <= '0;
        ext_seen_r  <= 1'b0;
      end else begin
        copy_seen_r <= copy_seen_r | bank_copy_done;
        ext_seen_r  <= ext_seen_r | i_copy_done;
        if (snap_finish) begin
          snap_busy_r  <= 1'b0;
          snap_valid_r <= 1'b1;
        end
      end
    end
  end

  assign o_snap_done  = snap_done_r;
  assign o_snap_epoch = epoch_r;
  assign o_snap_clr   = clear_r;
  assign o_copy_start = copy_start_r;
  assign o_snap_busy  = snap_busy_r;
  assign o_snap_valid = snap_valid_r;

  // ------------------------------------------------------------------------------------------
  // Table read: decode the counter index
  // ------------------------------------------------------------------------------------------

  always_comb begin
    logic            [CNT_ENTITY_W-1:0] entity;
    logic            [             2:0] kind;
    logic            [CNT_REASON_W-1:0] reason;
    ita_cnt_region_e                    region;
    entity     = req_index_r[CNT_ENTITY_LSB+:CNT_ENTITY_W];
    kind       = req_index_r[2:0];
    reason     = req_index_r[CNT_REASON_LSB+:CNT_REASON_W];
    region     = ita_cnt_region_e'(req_index_r[CNT_REGION_LSB+:2]);
    dec_status = TBL_OK;
    dec_bank_a = BANK_RX;
    dec_bank_b = BANK_RX;
    dec_has_b  = 1'b0;
    dec_bytes  = kind[0];
    dec_row    = MAX_ROW_IDX_W'(entity);
    if (!((req_op_r == TBL_OP_READ) || ((req_op_r == TBL_OP_WRITE) && !req_snapshot_r))) begin
      dec_status = TBL_ERR_OP;
    end else if (req_index_r[TBL_INDEX_W-1:CNT_REGION_LSB+2] != '0) begin
      dec_status = TBL_ERR_RANGE;
    end else begin
      unique case (region)
        CNT_REGION_PORT: begin
          if (32'(entity) >= NA || 32'(kind) >= CNT_KIND_PER_ENTITY) dec_status = TBL_ERR_RANGE;
          unique case (kind[2:1])
            2'd0: dec_bank_a = BANK_RX;
            2'd1: dec_bank_a = BANK_TX;
            default: begin
              dec_bank_a = BANK_PORT_IDRP;
              dec_bank_b = BANK_PORT_DROP;
              dec_has_b  = 1'b1;
            end
          endcase
        end
        CNT_REGION_QUEUE: begin
          if (32'(entity) >= NQ || 32'(kind) >= CNT_KIND_PER_ENTITY) dec_status = TBL_ERR_RANGE;
          unique case (kind[2:1])
            2'd0:    dec_bank_a = BANK_Q_ENQ;
            2'd1:    dec_bank_a = BANK_Q_DEQ;
            default: dec_bank_a = BANK_Q_DROP;
          endcase
        end
        CNT_REGION_REASON: begin
          // Reason counters are two per reason: bits 9:6 of the index must be zero.
          if (req_index_r[CNT_REGION_LSB-1:CNT_REASON_LSB+CNT_REASON_W] != '0) begin
            dec_status = TBL_ERR_RANGE;
          end
          dec_bank_a = BANK_RSN_IDRP;
          dec_bank_b = BANK_RSN_DROP;
          dec_has_b  = 1'b1;
          dec_bytes  = req_index_r[0];
          dec_row    = MAX_ROW_IDX_W'(reason);
        end
        default: dec_status = TBL_ERR_RANGE;
      endcase
      // A snapshot read while the copy runs would mix old and new rows.
      if ((dec_status == TBL_OK) && req_snapshot_r && snap_busy_r) dec_status = TBL_ERR_BUSY;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Table read: sequence
  // ------------------------------------------------------------------------------------------

  // One access is outstanding at a time on the table bus, so a request never finds this
  // sequence busy (asserted below). TBL_OP_ABORT: from idle it is answered at once (TBL_OK,
  // zero data, through TS_ERROR), unless the aborted read's answer is on the output in its
  // cycle. A live read that waits for its banks withdraws the reads not yet taken, lets the
  // taken ones return (rd_out_r) and then answers the abort; every other state is a fixed
  // number of cycles from its own answer, which answers the abort.
  logic                 req_abort;
  logic                 abort_r;  // a live read is being aborted
  logic                 abort_live;
  logic [NUM_BANKS-1:0] rd_out_r;  // a taken live read has not returned

  assign req_take = i_tbl_req.valid && (ts_r == TS_IDLE)
                 && (i_tbl_req.table_id inside {TBL_COUNTER, TBL_SNAPSHOT})
                 && !(req_abort && rsp_r.valid);

  assign req_abort  = i_tbl_req.valid && (i_tbl_req.op == TBL_OP_ABORT)
                   && (i_tbl_req.table_id inside {TBL_COUNTER, TBL_SNAPSHOT});
  assign abort_live = (ts_r == TS_LIVE) && (req_abort || abort_r);
  assign bank_taken = bank_rd_taken | bank_wr_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_r  <= 1'b0;
      rd_out_r <= '0;
    end else begin
      abort_r  <= abort_live && (ts_nxt == TS_LIVE);
      rd_out_r <= (rd_out_r | bank_taken) & ~bank_rd_valid;
    end
  end

  always_comb begin
    ts_nxt = ts_r;
    unique case (ts_r)
      // Waits for a request for one of this engine's tables.
      TS_IDLE: begin
        if (req_take) ts_nxt = req_abort ? TS_ERROR : TS_DECODE;
      end
      // Decodes the index; starts a live read or a snapshot memory read.
      TS_DECODE: begin
        if (dec_status != TBL_OK) begin
          ts_nxt = TS_ERROR;
        end else if (req_snapshot_r) begin
          ts_nxt = TS_SNAP_RD;
        end else begin
          ts_nxt = TS_LIVE;
        end
      end
      // Waits until every addressed bank has returned its row.
      TS_LIVE: begin
        if ((got_a_r || bank_rd_valid[bank_a_r])
            && (!has_b_r || got_b_r || bank_rd_valid[bank_b_r])) begin
          ts_nxt = TS_ADD_LO;
        end else if (abort_live && (rd_out_r == '0) && ((bank_rd_req_r & bank_rd_taken) == '0)
                     && !wr_go) begin
          ts_nxt = TS_ERROR;
        end
      end
      // Snapshot memory read, then capture.
      TS_SNAP_RD: ts_nxt = TS_SNAP_CP;
      TS_SNAP_CP: ts_nxt = TS_ADD_LO;
      // Sum of the two banks' counters, low then high half.
      TS_ADD_LO:  ts_nxt = TS_ADD_HI;
      TS_ADD_HI:  ts_nxt = TS_IDLE;
      // Range or operation error: answered without data.
      TS_ERROR:   ts_nxt = TS_IDLE;
      default:    ts_nxt = TS_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ts_r <= TS_IDLE;
    end else begin
      ts_r <= ts_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_take) begin
      req_snapshot_r <= (i_tbl_req.table_id == TBL_SNAPSHOT);
      req_op_r <= i_tbl_req.op;
      req_index_r <= i_tbl_req.index;
      req_tag_r <= i_tbl_req.tag;
      // Every region has the byte counter at the odd indices: an odd index writes it alone.
      wr_row_r.frames <= i_tbl_req.wdata[CNT_W-1:0];
      wr_row_r.bytes  <= i_tbl_req.index[0] ? i_tbl_req.wdata[CNT_W-1:0]
                                            : i_tbl_req.wdata[2*CNT_W-1:CNT_W];
    end
    if (req_take && req_abort) begin
      status_r <= TBL_OK;
    end
    if (ts_r == TS_DECODE) begin
      status_r <= dec_status;
      bank_a_r <= dec_bank_a;
      bank_b_r <= dec_bank_b;
      has_b_r  <= dec_has_b;
      bytes_r  <= dec_bytes;
      row_r    <= dec_row;
    end
  end

  // A write enters every bank of its counter in one cycle: the first in which each of them has
  // no event or an event on the written row (that event's increment then follows the written
  // value). The bank of drops before the bus takes the value, the other one zero.
  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      bank_wr_ok[b] = !bank_evt_valid[b] || (bank_evt_row[b] == row_r);
    end
  end

  assign wr_go      = wr_pend_r && ((bank_wr_ok | ~wr_sel_r) == '1) && !abort_live;
  assign bank_wr_go = wr_go ? wr_sel_r : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_pend_r <= 1'b0;
    end else if ((ts_r == TS_DECODE) && (dec_status == TBL_OK) && !req_snapshot_r) begin
      wr_pend_r <= (req_op_r == TBL_OP_WRITE);
    end else if (wr_go || abort_live) begin
      wr_pend_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ts_r == TS_DECODE) begin
      wr_sel_r             <= '0;
      wr_val_r             <= '0;
      wr_sel_r[dec_bank_a] <= 1'b1;
      wr_val_r[dec_bank_a] <= 1'b1;
      if (dec_has_b) wr_sel_r[dec_bank_b] <= 1'b1;
    end
  end

  // Live read requests: raised at decode, held until the bank takes them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_rd_req_r <= '0;
      got_a_r       <= 1'b0;
      got_b_r       <= 1'b0;
    end else begin
      bank_rd_req_r <= bank_rd_req_r & ~bank_rd_taken & ~{NUM_BANKS{abort_live}};
      if ((ts_r == TS_DECODE) && (dec_status == TBL_OK) && !req_snapshot_r
          && (req_op_r == TBL_OP_READ)) begin
        bank_rd_req_r[dec_bank_a] <= 1'b1;
        if (dec_has_b) bank_rd_req_r[dec_bank_b] <= 1'b1;
      end
      if (ts_r == TS_DECODE) begin
        got_a_r <= 1'b0;
        got_b_r <= 1'b0;
      end else if (ts_r == TS_LIVE) begin
        if (bank_rd_valid[bank_a_r]) got_a_r <= 1'b1;
        if (bank_rd_valid[bank_b_r]) got_b_r <= 1'b1;
      end
    end
  end

  always_comb begin
    bank_snap_rd_en = '0;
    if (ts_r == TS_SNAP_RD) begin
      bank_snap_rd_en[bank_a_r] = 1'b1;
      if (has_b_r) bank_snap_rd_en[bank_b_r] = 1'b1;
    end
  end

  assign live_a = pick(bank_rd_data[bank_a_r], bytes_r);
  assign live_b = has_b_r ? pick(bank_rd_data[bank_b_r], bytes_r) : '0;
  assign snap_a = snap_valid_r ? pick(bank_snap_rd_data[bank_a_r], bytes_r) : '0;
  assign snap_b = (snap_valid_r && has_b_r) ? pick(bank_snap_rd_data[bank_b_r], bytes_r) : '0;

  // Operands: each bank's value captured when it arrives; for a frame counter also the row's
  // byte counter (the second half of the row read), else zero.
  always_ff @(posedge i_clk) begin
    if (ts_r == TS_DECODE) begin
      val_b_r <= '0;
      row_a_r <= '0;
      row_b_r <= '0;
    end
    if ((ts_r == TS_LIVE) && bank_rd_valid[bank_a_r]) begin
      val_a_r <= live_a;
      row_a_r <= bytes_r ? '0 : bank_rd_data[bank_a_r].bytes;
    end
    if ((ts_r == TS_LIVE) && has_b_r && bank_rd_valid[bank_b_r]) begin
      val_b_r <= live_b;
      row_b_r <= bytes_r ? '0 : bank_rd_data[bank_b_r].bytes;
    end
    if (ts_r == TS_SNAP_CP) begin
      val_a_r <= snap_a;
      val_b_r <= snap_b;
      row_a_r <= (bytes_r || !snap_valid_r) ? '0 : bank_snap_rd_data[bank_a_r].bytes;
      row_b_r <= (bytes_r || !snap_valid_r || !has_b_r) ? '0 : bank_snap_rd_data[bank_b_r].bytes;
    end
  end

  // 64-bit sums in two 32-bit stages, the two counters of the row side by side.
  always_ff @(posedge i_clk) begin
    if (ts_r == TS_ADD_LO) begin
      {sum_carry_r, sum_lo_r} <= {1'b0, val_a_r[HALF_W-1:0]} + {1'b0, val_b_r[HALF_W-1:0]};
      {row_carry_r, row_lo_r} <= {1'b0, row_a_r[HALF_W-1:0]} + {1'b0, row_b_r[HALF_W-1:0]};
    end
  end

  // Response pulse, one per request.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r.valid <= 1'b0;
    end else begin
      rsp_r.valid <= (ts_r == TS_ADD_HI) || (ts_r == TS_ERROR);
    end
  end

  always_ff @(posedge i_clk) begin
    if ((ts_r == TS_ADD_HI) || (ts_r == TS_ERROR)) begin
      rsp_r.status <= status_r;
      rsp_r.index  <= req_index_r;
      rsp_r.tag    <= req_tag_r;
      rsp_r.rdata  <= '0;
      if (ts_r == TS_ADD_HI) begin
        rsp_r.rdata[CNT_W-1:0] <= {
          val_a_r[CNT_W-1:HALF_W] + val_b_r[CNT_W-1:HALF_W] + HALF_W'(sum_carry_r), sum_lo_r
        };
        rsp_r.rdata[2*CNT_W-1:CNT_W] <= {
          row_a_r[CNT_W-1:HALF_W] + row_b_r[CNT_W-1:HALF_W] + HALF_W'(row_carry_r), row_lo_r
        };
      end
    end
  end

  // All fields are zero outside the pulse.
  assign o_tbl_rsp = rsp_r.valid ? rsp_r : '0;

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------

  if (NA > (1 << CNT_ENTITY_W) || NQ > (1 << CNT_ENTITY_W)) begin : g_check_entities
    $error("%m: %0d ports or %0d queues exceed the counter index layout", NA, NQ);
  end
  if (NUM_BANKS > (1 << BANK_W)) begin : g_check_banks
    $error("%m: bank index too narrow");
  end

  // Fields of the events that no bank uses; row bits above the widest bank's index.
  logic unused_evt;
  assign unused_evt = ^{rx_r.qid, rx_r.has_qid, rx_r.reason, tx_r.qid, tx_r.has_qid,
                        tx_r.reason, idrop_r.qid, idrop_r.has_qid, enq_r.port, enq_r.has_qid,
                        enq_r.reason, deq_r.port, deq_r.has_qid, deq_r.reason,
                        row_r};

`ifndef SYNTHESIS
  property p_req_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_tbl_req.valid && (i_tbl_req.table_id inside {TBL_COUNTER, TBL_SNAPSHOT}) && !req_abort
      |-> (ts_r == TS_IDLE);
  endproperty
  a_req_when_idle :
  assert property (p_req_when_idle)
  else $error("%m: counter table request while one is outstanding");

  property p_rsp_pulse;
    @(posedge i_clk) disable iff (!i_rst_n) o_tbl_rsp.valid |=> !o_tbl_rsp.valid;
  endproperty
  a_rsp_pulse :
  assert property (p_rsp_pulse)
  else $error("%m: table response longer than one cycle");

  property p_evt_ports;
    @(posedge i_clk) disable iff (!i_rst_n)
      (!rx_r.valid || rx_port_ok) && (!tx_r.valid || tx_port_ok)
      && (!idrop_r.valid || idrop_port_ok) && (!drop_r.valid || drop_port_ok);
  endproperty
  a_evt_ports :
  assert property (p_evt_ports)
  else $error("%m: statistics event names a port that does not exist");

  property p_evt_queues;
    @(posedge i_clk) disable iff (!i_rst_n)
      (!enq_r.valid || enq_qid_ok) && (!deq_r.valid || deq_qid_ok)
      && (!(drop_r.valid && drop_r.has_qid) || drop_qid_ok);
  endproperty
  a_evt_queues :
  assert property (p_evt_queues)
  else $error("%m: statistics event names a queue that does not exist");

  property p_live_read_once;
    @(posedge i_clk) disable iff (!i_rst_n) (ts_r != TS_LIVE) |-> (bank_rd_valid == '0);
  endproperty
  a_live_read_once :
  assert property (p_live_read_once)
  else $error("%m: a bank returned a live row outside a read");
`endif

endmodule
