// ita_sched_pkg: widths, limits and the TBL_SCHED entry layout of the egress scheduler.
// Token counts are signed, in units of 2^-TOKEN_FRAC_W byte; deficits are signed bytes.
// No logic, no latency, no handshake: types and constants only.
package ita_sched_pkg;

  // Token buckets.
  localparam int unsigned TOKEN_FRAC_W = 13;  // fraction bits of a token count
  localparam int unsigned TOKEN_INT_W = 18;  // integer bits of a token count, sign included
  localparam int unsigned TOKEN_W = TOKEN_INT_W + TOKEN_FRAC_W;
  localparam int unsigned RATE_W = 26;  // refill increment per time-base tick
  localparam int unsigned BURST_W = 16;  // bucket limit in bytes
  localparam int unsigned TIMEBASE_MIN = 8;  // shortest refill period in core cycles

  // Charged lengths: frame_len plus an overhead of at most 255 bytes.
  localparam int unsigned CHARGE_W = ita_pkg::LEN_W + 1;
  localparam int unsigned CHARGE_MAX = ita_pkg::FRAME_MAX_BYTES + 255;

  // DWRR.
  localparam int unsigned WEIGHT_W = 7;  // weights 0 to 127, 0 acts as 1
  localparam int unsigned QSHIFT_MAX = (1 << ita_pkg::SCHED_QSHIFT_W) - 1;
  localparam int unsigned QUANTUM_W = WEIGHT_W + QSHIFT_MAX;
  localparam int unsigned QUANTUM_MAX = ((1 << WEIGHT_W) - 1) << QSHIFT_MAX;
  localparam int unsigned DEFICIT_W = 16;  // signed
  localparam int unsigned LEVEL_W = 4;  // DWRR group placement, 0 to queues_per_port

  // A held port must see its dequeue response within this many cycles.
  localparam int unsigned HOLD_TIMEOUT = 64;

  // TBL_SCHED index ranges: queue entries, port shapers, DWRR groups.
  localparam int unsigned TBL_SCHED_KIND_LSB = 8;
  localparam int unsigned TBL_SCHED_KIND_W = 2;
  typedef enum logic [TBL_SCHED_KIND_W-1:0] {
    SCHED_ENTRY_QUEUE = 2'd0,  // index 0x000 + qid
    SCHED_ENTRY_PORT  = 2'd1,  // index 0x100 + port
    SCHED_ENTRY_GROUP = 2'd2   // index 0x200 + port
  } ita_sched_entry_e;

  // TBL_SCHED wdata/rdata bit positions.
  localparam int unsigned SCHED_ENABLE_BIT = 0;
  localparam int unsigned SCHED_WEIGHT_LSB = 8;
  localparam int unsigned SCHED_DWRR_BIT = 15;
  localparam int unsigned SCHED_LEVEL_LSB = 16;
  localparam int unsigned SCHED_RATE_LSB = 32;
  localparam int unsigned SCHED_BURST_LSB = 64;
  localparam int unsigned SCHED_DEFICIT_LSB = 80;  // read only
  localparam int unsigned SCHED_TOKENS_LSB = 96;  // read only, whole bytes, 32 bits

  // Configuration of one token bucket.
  typedef struct packed {
    logic               enable;
    logic [RATE_W-1:0]  rate;
    logic [BURST_W-1:0] burst;
  } ita_bucket_cfg_t;

  // Group membership and weight of one queue.
  typedef struct packed {
    logic                dwrr;    // member of the DWRR group (else strict priority)
    logic [WEIGHT_W-1:0] weight;
  } ita_queue_sched_cfg_t;

  localparam ita_queue_sched_cfg_t QUEUE_SCHED_CFG_RESET = '{dwrr: 1'b0, weight: WEIGHT_W'(1)};

endpackage
