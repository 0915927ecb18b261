// ita_stats_pkg: definitions of the statistics counter engine.
// The counter banks (one per event source and counter group, so that every bank takes at
// most one update per cycle), the counter-index layout of TBL_COUNTER and TBL_SNAPSHOT, the
// 128-bit counter row (a frames and a bytes counter updated by one read-modify-write), and the
// records of the bank pipeline.
// No logic, no latency, no handshake: types, constants and constant functions only.
package ita_stats_pkg;

  import ita_pkg::*;

  localparam int unsigned CNT_W = 64;  // one counter, wraps modulo 2**64
  localparam int unsigned HALF_W = CNT_W / 2;  // split of every 64-bit add

  // One counter row: the frame and byte counters of one port, queue or reason and direction.
  typedef struct packed {
    logic [CNT_W-1:0] bytes;
    logic [CNT_W-1:0] frames;
  } ita_stats_row_t;
  localparam int unsigned ROW_W = $bits(ita_stats_row_t);

  // Event sources, in the order of the counter engine's event inputs.
  typedef enum int unsigned {
    SRC_RX    = 0,
    SRC_IDROP = 1,
    SRC_DROP  = 2,
    SRC_ENQ   = 3,
    SRC_DEQ   = 4,
    SRC_TX    = 5
  } ita_stats_src_e;
  localparam int unsigned NUM_SRCS = 6;

  // Counter banks. A port's dropped frames and bytes are the sum of two banks (drops before
  // the bus and drops at the join can hit one port in the same cycle), and so are a drop
  // reason's; every other counter is one row of one bank.
  typedef enum logic [3:0] {
    BANK_RX        = 4'd0,  // per port: received (rx events)
    BANK_TX        = 4'd1,  // per port: transmitted (tx events)
    BANK_PORT_IDRP = 4'd2,  // per port: dropped before the bus (idrop events)
    BANK_PORT_DROP = 4'd3,  // per port: dropped at the join (drop events)
    BANK_RSN_IDRP  = 4'd4,  // per reason: idrop events
    BANK_RSN_DROP  = 4'd5,  // per reason: drop events
    BANK_Q_ENQ     = 4'd6,  // per queue: enqueued (enq events)
    BANK_Q_DEQ     = 4'd7,  // per queue: dequeued (deq events)
    BANK_Q_DROP    = 4'd8   // per queue: dropped after the queue was chosen (drop events)
  } ita_stats_bank_e;
  localparam int unsigned NUM_BANKS = 9;
  // Widest row index: the latency histogram's bank (eight rows per queue) shares the bank.
  localparam int unsigned MAX_ROW_IDX_W = QID_W + 3;

  // Rows of a bank in a configuration (banks are ordered: ports, reasons, queues).
  function automatic int unsigned ita_stats_bank_rows(ita_cfg_t cfg, int unsigned bank);
    int unsigned rows;
    if (bank <= 32'(BANK_PORT_DROP)) begin
      rows = ita_num_all_ports(cfg);
    end else if (bank <= 32'(BANK_RSN_DROP)) begin
      rows = NUM_DROP_REASONS;
    end else begin
      rows = ita_num_queues(cfg);
    end
    return rows;
  endfunction

  // Counter index of TBL_COUNTER and TBL_SNAPSHOT: region in bits 11:10 (bits 23:12 zero);
  // port and queue regions: entity in bits 9:3, counter k in bits 2:0 (k = 0..5: frames and
  // bytes of three rows); reason region: reason in bits 5:1, bytes (1) or frames (0) in bit 0.
  typedef enum logic [1:0] {
    CNT_REGION_PORT   = 2'd0,  // 0x000 + port * 8 + k
    CNT_REGION_QUEUE  = 2'd1,  // 0x400 + qid * 8 + k
    CNT_REGION_REASON = 2'd2   // 0x800 + reason * 2 + k
  } ita_cnt_region_e;
  localparam int unsigned CNT_REGION_LSB = 10;
  localparam int unsigned CNT_ENTITY_LSB = 3;
  localparam int unsigned CNT_ENTITY_W = 7;
  localparam int unsigned CNT_KIND_PER_ENTITY = 6;  // k = 0..5 used, 6 and 7 out of range
  localparam int unsigned CNT_REASON_LSB = 1;
  localparam int unsigned CNT_REASON_W = 5;

  // Operations in a bank pipeline. Every operation is a read-modify-write of one row that adds
  // its increment (zero for a read or a copy); the first operation on a row after a snapshot
  // point also copies the row's value as of that point into the snapshot memory. A write
  // replaces the counters it sets with the written value before its increment (the event of
  // its cycle on the row, if any) is added.
  typedef enum logic [1:0] {
    OP_UPDATE = 2'd0,  // event: frames + 1, bytes + length
    OP_READ   = 2'd1,  // table read of the live row; the result leaves the pipeline
    OP_COPY   = 2'd2,  // background snapshot copy of one row
    OP_WRITE  = 2'd3   // table write of the live row; the result leaves the pipeline
  } ita_stats_op_e;

  // Distance to the youngest older operation on the same row that the memory read could not
  // see yet (none: the memory holds the row's last value).
  typedef enum logic [2:0] {
    FWD_NONE = 3'd0,
    FWD_1    = 3'd1,
    FWD_2    = 3'd2,
    FWD_3    = 3'd3,
    FWD_4    = 3'd4
  } ita_stats_fwd_e;

  // One operation as it moves down a bank pipeline (the valid bits are kept apart, with reset).
  typedef struct packed {
    ita_stats_op_e            op;
    logic [MAX_ROW_IDX_W-1:0] row;
    logic                     inc_frames;  // 1 for an update, 0 otherwise
    logic [STAT_BYTES_W-1:0]  inc_bytes;   // frame length for an update, 0 otherwise
    logic                     epoch;       // snapshot epoch when the operation entered
    logic                     last;        // the copy of the bank's last row
    logic                     set_frames;  // a write: the frame counter takes the written value
    logic                     set_bytes;   // a write: the byte counter takes the written value
  } ita_stats_bank_op_t;

  // Low or high halves of a row's two counters.
  typedef struct packed {
    logic [HALF_W-1:0] bytes;
    logic [HALF_W-1:0] frames;
  } ita_stats_half_t;

endpackage
