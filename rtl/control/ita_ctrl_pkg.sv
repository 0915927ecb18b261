// ita_ctrl_pkg: definitions of the control unit.
// Register byte addresses and field positions of the register map (the register reference and
// sw/ita_regs.rdl hold the same map), the register-access records that cross between the
// control clock and the core clock through the request and response FIFOs, the access
// timeouts, and the AXI4-Lite response codes.
// No logic, no latency, no handshake: types and constants only.
package ita_ctrl_pkg;

  // ------------------------------------------------------------------------------------------
  // AXI4-Lite
  // ------------------------------------------------------------------------------------------

  localparam int unsigned AXIL_ADDR_W = 16;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned AXIL_STRB_W = AXIL_DATA_W / 8;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_SLVERR = 2'b10
  } ita_axi_resp_e;

  // ------------------------------------------------------------------------------------------
  // Register map (byte addresses; bits 1:0 of an access address are ignored)
  // ------------------------------------------------------------------------------------------

  localparam int unsigned REG_WORD_W = AXIL_ADDR_W - 2;  // word address width
  typedef logic [REG_WORD_W-1:0] ita_reg_word_t;

  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_VERSION = 16'h0004;
  localparam logic [15:0] REG_CFG_PORTS = 16'h0008;
  localparam logic [15:0] REG_CFG_BUFFER = 16'h000C;
  localparam logic [15:0] REG_CFG_MAC = 16'h0010;
  localparam logic [15:0] REG_CFG_ROUTES = 16'h0014;
  localparam logic [15:0] REG_CFG_TABLES = 16'h0018;
  localparam logic [15:0] REG_CFG_CAPTURE = 16'h001C;
  localparam logic [15:0] REG_SCRATCH = 16'h0020;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0100;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0104;
  localparam logic [15:0] REG_IRQ_RAW = 16'h0108;
  localparam logic [15:0] REG_MISS_POLICY = 16'h0200;
  localparam logic [15:0] REG_FREE_CELLS = 16'h0204;
  localparam logic [15:0] REG_AGE_CTRL = 16'h0300;
  localparam logic [15:0] REG_AGE_TIME = 16'h0304;
  localparam logic [15:0] REG_AGE_STATUS = 16'h0308;
  localparam logic [15:0] REG_LEARN_EVT_FIRST = 16'h0310;  // LEARN_NEW, ita_learn_evt_e order
  localparam logic [15:0] REG_LEARN_EVT_LAST = 16'h032C;  // AGE_SWEEPS
  localparam logic [15:0] REG_PORT_BASE = 16'h0400;  // PORT_CTRL[0]
  localparam logic [15:0] REG_L3_BASE = 16'h0500;  // routing registers
  localparam logic [15:0] REG_MCAST_BASE = 16'h0700;  // multicast and mirroring registers
  localparam logic [15:0] REG_EDIT_BASE = 16'h0A00;  // packet editor registers
  localparam logic [15:0] REG_PARSE_BASE = 16'h0F00;  // header parser registers
  localparam logic [15:0] REG_VLAN_BASE = 16'h0E00;  // 802.1Q bridging registers
  localparam logic [15:0] REG_ACL_BASE = 16'h1100;  // ternary ACL registers
  localparam logic [15:0] REG_HASH_BASE = 16'h1000;  // flow-hash registers
  localparam logic [15:0] REG_TBL_CMD = 16'h0800;
  localparam logic [15:0] REG_TBL_INDEX = 16'h0804;
  localparam logic [15:0] REG_TBL_WDATA0 = 16'h0810;
  localparam logic [15:0] REG_TBL_RDATA0 = 16'h0820;
  localparam logic [15:0] REG_TBL_STATUS = 16'h0830;
  localparam logic [15:0] REG_TBL_RESULT_INDEX = 16'h0834;
  localparam logic [15:0] REG_SNAP_CTRL = 16'h0900;
  localparam logic [15:0] REG_QM_BASE = 16'h0D00;  // queue stop and flush registers
  // Fast table reads: FAST_CTRL, FAST_INDEX, FAST_STATUS, FAST_RDATA0..3.
  localparam logic [15:0] REG_FAST_CTRL = 16'h1200;
  localparam logic [15:0] REG_FAST_INDEX = 16'h1204;
  localparam logic [15:0] REG_FAST_STATUS = 16'h1208;
  localparam logic [15:0] REG_FAST_RDATA0 = 16'h1210;
  // Snapshot window: TBL_SNAPSHOT counter i at 0x8000 + 8 * i (low word first), i < 0xC00.
  localparam logic [15:0] REG_SNAP_WIN_BASE = 16'h8000;
  localparam logic [15:0] REG_SNAP_WIN_LAST = 16'hDFFC;
  // Observability registers, served by the observability unit: 128 words from 0x0B00.
  localparam logic [15:0] REG_OBS_BASE = 16'h0B00;
  localparam logic [15:0] REG_OBS_LAST = 16'h0CFC;
  localparam int unsigned OBS_ADDR_W = 7;  // word offset within the range
  // Egress scheduler: SCHED_TIMEBASE, SCHED_OVERHEAD, SCHED_QUANTUM at words 0, 1, 2.
  localparam logic [15:0] REG_SCHED_BASE = 16'h0600;
  localparam int unsigned SCHED_REG_WORDS = 3;
  localparam logic [9:0] SCHED_TIMEBASE_RESET = 10'd128;
  localparam logic [7:0] SCHED_SHAPER_OVERHEAD_RESET = 8'd24;  // FCS, preamble, gap
  localparam logic [7:0] SCHED_DWRR_OVERHEAD_RESET = 8'd0;
  localparam logic [2:0] SCHED_QUANTUM_SHIFT_RESET = 3'd6;  // 64 bytes per unit of weight

  // Per-port block: PORT_CTRL at offset 0, PORT_VLAN at offset 4, one block per 0x10 bytes.
  localparam int unsigned PORT_STRIDE = 16;
  localparam logic [3:0] PORT_OFS_CTRL = 4'h0;
  localparam logic [3:0] PORT_OFS_VLAN = 4'h4;
  localparam logic [3:0] PORT_OFS_LEARN_LIMIT = 4'h8;
  localparam int unsigned TBL_DATA_WORDS = 4;  // TBL_WDATA0..3, TBL_RDATA0..3

  // Constant register values.
  localparam logic [31:0] ITA_ID_VALUE = 32'h4954_4153;  // "ITAS"
  localparam logic [31:0] ITA_VERSION_VALUE = 32'h0001_0000;

  // Interrupt sources: bit positions of IRQ_STATUS, IRQ_ENABLE and IRQ_RAW.
  typedef enum int unsigned {
    IRQ_TBL_TIMEOUT = 0,  // an indirect table access was not answered in time
    IRQ_INSERT_FAIL = 1,  // the exact-match engine could not place an entry
    IRQ_INGRESS_OVF = 2,  // a frame was dropped for ingress FIFO overflow
    IRQ_BUFFER_EXH  = 3,  // a frame was dropped for buffer exhaustion (start or middle)
    IRQ_SNAP_DONE   = 4,  // a counter snapshot completed
    IRQ_LEARN_LOST  = 5,  // a learn was lost at the exact-match engine's full learn queue
    IRQ_CAP_TRIGGER = 6,  // the capture trigger frame was recorded
    IRQ_CAP_DONE    = 7,  // capture recording stopped (full, or the frames after the trigger)
    IRQ_TRACE_DONE  = 8,  // a packet-trace record was written
    IRQ_QUEUE_FLUSH = 10  // a queue's stop-and-flush command completed
  } ita_irq_e;
  localparam int unsigned IRQ_W = 11;
  // The bits of IRQ_STATUS, IRQ_ENABLE and IRQ_RAW that exist (the rest read 0, ignore writes).
  localparam logic [IRQ_W-1:0] IRQ_IMPL = 11'b101_1111_1111;
  localparam int unsigned OBS_IRQ_W = 3;  // sources of the observability unit, from bit 6
  localparam int unsigned OBS_IRQ_LSB = IRQ_CAP_TRIGGER;

  // Table codes that ita_table_e defines; any other code, and a defined code whose owner is
  // absent (TBL_OWNED), ends at once with TBL_ERR_OP.
  function automatic bit tbl_defined(ita_pkg::ita_table_e table_id);
    return table_id <= ita_pkg::TBL_LAG_BUCKET;
  endfunction

  // Owners of the tables on the table-access bus: one table port each, serving one access at
  // a time (control unit chapter, "Request tracking per owner"). OWN_NONE: the tables that
  // never use the bus (TBL_PORT_CFG, undefined codes); its response input is tied off.
  typedef enum logic [3:0] {
    OWN_EXACT_MATCH = 4'd0,
    OWN_BUFFER      = 4'd1,
    OWN_QUEUE       = 4'd2,
    OWN_OBSERVE     = 4'd3,
    OWN_PREFIX      = 4'd4,
    OWN_NEXTHOP     = 4'd5,
    OWN_MCAST       = 4'd6,
    OWN_SCHED       = 4'd7,
    OWN_VLAN        = 4'd8,
    OWN_ACL         = 4'd9,
    OWN_MULTIPATH   = 4'd10,
    OWN_NONE        = 4'd11
  } ita_tbl_owner_e;
  localparam int unsigned NUM_TBL_OWNERS = 12;
  // The owners' responses, one per owner.
  typedef ita_pkg::ita_tbl_rsp_t [NUM_TBL_OWNERS-1:0] ita_tbl_rsp_own_t;

  // Written as comparisons rather than a case, which tools may turn into a lookup table.
  function automatic ita_tbl_owner_e tbl_owner(logic [4:0] table_id);
    ita_tbl_owner_e owner;
    owner = OWN_NONE;
    if (table_id inside {ita_pkg::TBL_MAC, ita_pkg::TBL_MAC_HIT}) begin
      owner = OWN_EXACT_MATCH;
    end else if (table_id inside {ita_pkg::TBL_BUFFER_CELL, ita_pkg::TBL_CELL_LINK,
                                  ita_pkg::TBL_FREE_LIST}) begin
      owner = OWN_BUFFER;
    end else if (table_id inside {ita_pkg::TBL_QUEUE, ita_pkg::TBL_DESC}) begin
      owner = OWN_QUEUE;
    end else if (table_id inside {ita_pkg::TBL_COUNTER, ita_pkg::TBL_SNAPSHOT,
                                  ita_pkg::TBL_CAPTURE, ita_pkg::TBL_TRACE,
                                  ita_pkg::TBL_WATERMARK, ita_pkg::TBL_HIST}) begin
      owner = OWN_OBSERVE;
    end else if (table_id inside {ita_pkg::TBL_ROUTE_V4, ita_pkg::TBL_ROUTE_V6}) begin
      owner = OWN_PREFIX;
    end else if (table_id == ita_pkg::TBL_NEXTHOP) begin
      owner = OWN_NEXTHOP;
    end else if (table_id inside {ita_pkg::TBL_MCAST, ita_pkg::TBL_MCAST_LIST}) begin
      owner = OWN_MCAST;
    end else if (table_id == ita_pkg::TBL_SCHED) begin
      owner = OWN_SCHED;
    end else if (table_id == ita_pkg::TBL_VLAN) begin
      owner = OWN_VLAN;
    end else if (table_id inside {ita_pkg::TBL_ACL_RULE, ita_pkg::TBL_ACL_COUNTER}) begin
      owner = OWN_ACL;
    end else if (table_id inside {ita_pkg::TBL_ECMP_GROUP, ita_pkg::TBL_ECMP_BUCKET,
                                  ita_pkg::TBL_LAG_GROUP, ita_pkg::TBL_LAG_BUCKET}) begin
      owner = OWN_MULTIPATH;
    end
    return owner;
  endfunction

  // TBL_CMD fields.
  localparam int unsigned TBL_CMD_TABLE_LSB = 0;  // [4:0] ita_table_e
  localparam int unsigned TBL_CMD_OP_LSB = 8;  // [10:8] ita_tbl_op_e
  localparam int unsigned TBL_CMD_GO_BIT = 31;
  // TBL_STATUS fields.
  localparam int unsigned TBL_STATUS_BUSY_BIT = 0;
  localparam int unsigned TBL_STATUS_DONE_BIT = 1;
  localparam int unsigned TBL_STATUS_CODE_LSB = 2;  // [4:2] ita_tbl_status_e
  // SNAP_CTRL fields.
  localparam int unsigned SNAP_GO_BIT = 0;
  localparam int unsigned SNAP_CLEAR_BIT = 1;
  localparam int unsigned SNAP_BUSY_BIT = 8;
  // PORT_CTRL fields.
  localparam int unsigned PORT_CTRL_ENABLE_BIT = 0;
  localparam int unsigned PORT_CTRL_LEARN_BIT = 1;
  localparam int unsigned PORT_CTRL_MOVE_TRAP_BIT = 2;
  // PORT_LEARN_LIMIT fields.
  localparam int unsigned PORT_LEARNED_LSB = 16;  // [31:16] learned entries, read only
  // FAST_CTRL fields.
  localparam int unsigned FAST_CTRL_TABLE_LSB = 0;  // [4:0] ita_table_e
  localparam int unsigned FAST_CTRL_STEP_LSB = 16;  // [23:16] index increment
  localparam int unsigned FAST_CTRL_STEP_W = 8;
  localparam int unsigned FAST_CTRL_LAST_LSB = 24;  // [25:24] word whose read advances
  // AGE_CTRL and AGE_STATUS fields.
  localparam int unsigned AGE_CTRL_ENABLE_BIT = 0;
  localparam int unsigned AGE_STATUS_BUSY_BIT = 0;

  // Reset values of the per-port configuration.
  localparam logic PORT_ENABLE_RESET = 1'b1;
  localparam logic PORT_LEARN_RESET = 1'b0;
  localparam logic [11:0] PORT_VID_RESET = 12'd1;
  localparam logic PORT_MOVE_TRAP_RESET = 1'b0;
  localparam logic [15:0] PORT_LEARN_LIMIT_RESET = 16'hFFFF;
  // AGE_TIME reset: 300 s in units of 1024 core cycles at 625 MHz.
  localparam logic [31:0] AGE_TIME_RESET = 32'd183105;

  // Register selected by a decoded access address (core-clock register file).
  typedef enum logic [5:0] {
    SEL_NONE             = 6'd0,   // unmapped: SLVERR
    SEL_ID               = 6'd1,
    SEL_VERSION          = 6'd2,
    SEL_CFG_PORTS        = 6'd3,
    SEL_CFG_BUFFER       = 6'd4,
    SEL_CFG_MAC          = 6'd5,
    SEL_CFG_ROUTES       = 6'd6,
    SEL_CFG_TABLES       = 6'd7,
    SEL_CFG_CAPTURE      = 6'd8,
    SEL_SCRATCH          = 6'd9,
    SEL_IRQ_STATUS       = 6'd10,
    SEL_IRQ_ENABLE       = 6'd11,
    SEL_IRQ_RAW          = 6'd12,
    SEL_MISS_POLICY      = 6'd13,
    SEL_ADM              = 6'd14,  // admission registers, by address
    SEL_PORT_CTRL        = 6'd15,  // with a port index
    SEL_PORT_VLAN        = 6'd16,  // with a port index
    SEL_TBL_CMD          = 6'd17,
    SEL_TBL_INDEX        = 6'd18,
    SEL_TBL_WDATA        = 6'd19,  // with a word index
    SEL_TBL_RDATA        = 6'd20,  // with a word index
    SEL_TBL_STATUS       = 6'd21,
    SEL_TBL_RESULT_INDEX = 6'd22,
    SEL_SNAP_CTRL        = 6'd23,
    SEL_FREE_CELLS       = 6'd24,
    SEL_AGE_CTRL         = 6'd25,
    SEL_AGE_TIME         = 6'd26,
    SEL_AGE_STATUS       = 6'd27,
    SEL_LEARN_EVT        = 6'd28,  // with an event index
    SEL_PORT_LEARN_LIMIT = 6'd29,  // with a port index
    SEL_SCHED            = 6'd30,  // egress scheduler registers, with a word index
    SEL_L3               = 6'd31,  // routing registers, 0x0500 - 0x05FF (ita_ctrl_l3_regs)
    SEL_QM               = 6'd32,  // queue registers, 0x0D00 - 0x0DFF (ita_ctrl_qm_regs)
    SEL_MCAST            = 6'd33,  // multicast registers, 0x0700 - 0x07FF (ita_ctrl_mcast_regs)
    SEL_EDIT             = 6'd34,  // packet editor registers, 0x0A00 - 0x0AFF
    SEL_OBS              = 6'd35,  // observability registers, 0x0B00 - 0x0CFF, by word offset
    SEL_PARSE            = 6'd36,  // header parser registers, 0x0F00 - 0x0F7F
    SEL_FAST_CTRL        = 6'd37,
    SEL_FAST_INDEX       = 6'd38,
    SEL_FAST_STATUS      = 6'd39,
    SEL_FAST_RDATA       = 6'd40,  // with a word index
    SEL_SNAP_WIN         = 6'd41,  // snapshot window, by word address
    SEL_VLAN             = 6'd42,  // 802.1Q bridging registers, 0x0E00 - 0x0EFF
    SEL_ACL              = 6'd43,  // ternary ACL registers, 0x1100 - 0x11FF
    SEL_HASH             = 6'd44   // flow-hash registers, 0x1000 - 0x10FF
  } ita_reg_sel_e;

  // ------------------------------------------------------------------------------------------
  // Register access across the clock domains
  // ------------------------------------------------------------------------------------------

  // Sequence tag of an access, one sequence per direction. The control side accepts only the
  // response whose tag matches the access it is waiting for, so a response that arrives after
  // its access timed out is dropped. The tag must outnumber the accesses that can be in flight
  // at once (the AXI side's accesses in flight, and late responses still in the FIFOs).
  localparam int unsigned REG_TAG_W = 5;
  typedef logic [REG_TAG_W-1:0] ita_reg_tag_t;

  // Accesses in flight per direction on the AXI side (reads and writes each).
  localparam int unsigned AXIL_OUTSTANDING = 8;

  // Depth of the request and response FIFOs: with the crossing's round trip of about eight
  // control cycles, eight entries keep one access per control cycle flowing.
  localparam int unsigned REG_FIFO_DEPTH = 8;

  // Control clock to core clock.
  typedef struct packed {
    logic                   write;  // 1: write access, 0: read access
    ita_reg_tag_t           tag;
    ita_reg_word_t          addr;   // word address (byte address bits 15:2)
    logic [AXIL_DATA_W-1:0] wdata;
    logic [AXIL_STRB_W-1:0] wstrb;
  } ita_reg_req_t;

  // Core clock to control clock.
  typedef struct packed {
    logic                   write;   // answers a write access
    ita_reg_tag_t           tag;     // tag of the request it answers
    logic                   slverr;  // 1: SLVERR, 0: OKAY
    logic [AXIL_DATA_W-1:0] rdata;   // read data (zero for a write or an error)
  } ita_reg_rsp_t;

  // ------------------------------------------------------------------------------------------
  // Timeouts
  // ------------------------------------------------------------------------------------------

  // Core cycles the table-access engine waits for the owning unit's response.
  localparam int unsigned TBL_TIMEOUT_CYCLES = 4096;
  // Control cycles the AXI side waits for the core side's answer before it answers SLVERR
  // itself (core clock stopped or core in reset). It must exceed the longest core-side answer,
  // a table access that times out: TBL_TIMEOUT_CYCLES core cycles plus the two crossings. At
  // the nominal clocks that is about 1,330 control cycles; 8192 leaves room for a core clock
  // down to about 0.55 times the control clock.
  localparam int unsigned CTRL_TIMEOUT_CYCLES = 8192;

  // A 32-bit register written under byte strobes: the strobed bytes of wdata, the others kept.
  function automatic logic [31:0] ita_strobe_merge(logic [31:0] old_value, logic [31:0] wdata,
                                                   logic [3:0] wstrb);
    logic [31:0] merged;
    for (int unsigned lane = 0; lane < 4; lane++) begin
      merged[8*lane+:8] = wstrb[lane] ? wdata[8*lane+:8] : old_value[8*lane+:8];
    end
    return merged;
  endfunction

endpackage
