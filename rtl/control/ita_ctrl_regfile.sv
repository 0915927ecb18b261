// ita_ctrl_regfile: register file of the control unit, core clock.
// Serves one register access at a time from the request FIFO: decode (register select, port
// or word index), then execute (read data, byte-strobed write, start of a table access or a
// snapshot), then the response to the response FIFO. A fast-path or snapshot-window read that
// needs a row (ita_ctrl_fast_regs) waits between execute and response for the engine to be
// idle, starts the row read and takes its answer, so read responses keep their order. While
// i_ctl_flush is high (the control side in reset) the access in progress is abandoned and the
// response register emptied: the access it answers no longer exists. Holds the identification and
// configuration values, SCRATCH, MISS_POLICY, FREE_CELLS and the scheduler registers; the
// other registers sit in blocks that it decodes for: per-port, learning and aging
// (ita_ctrl_port_regs), table access (ita_ctrl_tbl_regs, which also answers the accesses the
// control unit resolves itself), interrupts and snapshot (ita_ctrl_irq_regs), admission,
// routing, queue, multicast, editor and observability registers. A TBL_CMD write with go gets
// no response here: the table-access engine answers it when the access completes, while this
// block goes on serving other accesses (a TBL_STATUS read shows busy).
// Every writable register honours the byte strobes: a byte lane whose strobe is low keeps its
// bits, and a W1C or go bit in that lane has no effect. Writes to read-only registers are
// ignored and answered OKAY; unmapped addresses (including ports past the CPU port) SLVERR.
// Latency: four cycles from the FIFO output to the response register.
// Handshakes: request and response valid/ready; interrupt and snapshot pulses.
module ita_ctrl_regfile
  import ita_pkg::*;
  import ita_ctrl_pkg::*;
#(
    parameter ita_pkg::ita_cfg_t CFG = ita_pkg::ITA_CFG_EDGE_SWITCH,
    parameter logic [31:0] TBL_OWNED = '1,  // tables whose owner is present
    localparam int unsigned NA = CFG.num_ports + 1
) (
    input logic i_clk,  // core clock
    input logic i_rst_n,  // core reset, synchronous, active low
    input logic i_ctl_flush,  // the control side is in reset: drop the access in progress
    // requests (request FIFO read side)
    input logic i_req_valid,
    output logic o_req_ready,
    input ita_reg_req_t i_req,
    // responses (response FIFO write side)
    output logic o_rsp_valid,
    input logic i_rsp_ready,
    output ita_reg_rsp_t o_rsp,
    // configuration
    output ita_port_cfg_t [NA-1:0] o_port_cfg,
    output ita_miss_policy_e o_miss_policy,
    // admission registers of the queue manager, and its cell counts
    output ita_adm_cfg_t o_adm_cfg,
    input logic [CELL_PTR_W+3:0] i_adm_used,
    input logic [CELL_PTR_W+3:0] i_adm_cpu_used,
    // learning and aging
    output ita_age_cfg_t o_age_cfg,
    input ita_learn_stats_t i_learn_stats,
    // egress scheduler
    output ita_sched_cfg_t o_sched_cfg,  // egress scheduler registers
    // routing
    output ita_mac_t [NA-1:0] o_router_mac,
    output ita_l3_cfg_t o_l3_cfg,
    input logic [2:0] i_l3_ready,  // route and next-hop tables swept: IPv4, IPv6, next hops
    // parse results (pulses): [0] depth_exceeded, [1] ipv4_cksum_bad
    input logic [1:0] i_parse_evt,
    // multicast, flooding and mirroring
    output ita_mcast_cfg_t o_mcast_cfg,
    input logic i_mcast_ready,  // group and list tables swept
    // packet editor
    output ita_edit_cfg_t o_edit_cfg,
    output ita_vlan_cfg_t o_vlan_cfg,
    // ternary ACL
    output ita_acl_pkg::ita_acl_cfg_t o_acl_cfg,
    // flow hash
    output ita_lb_pkg::ita_hash_cfg_t o_hash_cfg,
    input ita_acl_pkg::ita_acl_status_t i_acl_status,
    // buffer status
    input logic [CELL_PTR_W:0] i_free_cells,  // free cells of both banks
    // queue stop and flush (ita_ctrl_qm_regs)
    output logic [ita_num_queues(CFG)-1:0] o_q_stop,
    output logic o_flush_go,  // pulse
    output logic [QID_W-1:0] o_flush_qid,
    input logic i_flush_busy,
    input logic i_flush_done,  // pulse
    input logic i_flush_reject,
    input logic [15:0] i_flush_pkts,
    // interrupt sources and the aggregated interrupt (core clock, registered)
    input logic i_insert_fail,
    input logic i_learn_lost,
    input logic [OBS_IRQ_W-1:0] i_obs_irq,  // pulses: capture trigger, capture done, trace done
    input ita_stat_evt_t i_evt_idrop,
    input ita_stat_evt_t i_evt_drop,
    output logic o_irq,
    // counter snapshot
    output logic o_snap_go,  // pulse
    output logic o_snap_clear,  // level, sampled with o_snap_go
    input logic i_snap_done,  // pulse
    // observability registers (0x0B00 - 0x0CFF): word offset, write pulse, read data
    output logic [OBS_ADDR_W-1:0] o_obs_addr,
    output logic o_obs_wr,
    output logic [AXIL_DATA_W-1:0] o_obs_wdata,
    output logic [AXIL_STRB_W-1:0] o_obs_wstrb,
    input logic [AXIL_DATA_W-1:0] i_obs_rdata,  // of o_obs_addr, same cycle
    input logic i_obs_mapped,  // o_obs_addr is a register
    // table-access engine
    output logic o_eng_start,  // pulse
    output ita_reg_tag_t o_eng_tag,
    output ita_tbl_req_t o_eng_req,
    output logic o_eng_local,
    output logic o_eng_fast,  // with o_eng_start: a fast-path row read
    output ita_tbl_status_e o_eng_local_status,
    output logic [TBL_DATA_W-1:0] o_eng_local_rdata,
    input logic i_eng_busy,
    input logic i_eng_done,
    input ita_tbl_status_e i_eng_status,
    input logic [TBL_DATA_W-1:0] i_eng_rdata,
    input logic [TBL_INDEX_W-1:0] i_eng_result_index,
    input logic i_eng_timeout,  // pulse
    input logic i_eng_fast_done,  // pulse: the fast-path row read ended
    input ita_tbl_status_e i_eng_fin_status,  // with i_eng_fast_done
    input logic [TBL_DATA_W-1:0] i_eng_fin_rdata,  // with i_eng_fast_done
    input logic i_eng_rsp_valid,  // held write response of a TBL_CMD
    output logic o_eng_rsp_ready,
    input ita_reg_tag_t i_eng_rsp_tag,
    input logic i_eng_rsp_slverr
);

  localparam int unsigned DW = AXIL_DATA_W;
  localparam int unsigned PORT_IDX_W = 4;  // port field of a PORT_CTRL/PORT_VLAN address
  localparam int unsigned NUM_CELLS = ita_num_cells(CFG);
  localparam int unsigned LIMIT_W = CELL_PTR_W + 1;

  // Configuration registers (read only).
  localparam logic [DW-1:0] CFG_PORTS_VALUE = {
    16'(ita_core_bits(CFG)), 8'(CFG.queues_per_port), 8'(CFG.num_ports)
  };
  localparam logic [DW-1:0] CFG_BUFFER_VALUE = DW'(CFG.buffer_bytes);
  localparam logic [DW-1:0] CFG_MAC_VALUE = {8'(CFG.mac_cam_entries), 24'(CFG.mac_entries)};
  localparam logic [DW-1:0] CFG_ROUTES_VALUE = {16'(CFG.ipv6_prefixes), 16'(CFG.ipv4_prefixes)};
  localparam logic [DW-1:0] CFG_TABLES_VALUE = {16'(CFG.mcast_groups), 16'(CFG.next_hops)};
  localparam logic [DW-1:0] CFG_CAPTURE_VALUE = DW'(CFG.capture_entries);

  typedef enum logic [2:0] {
    PROC_IDLE   = 3'd0,
    PROC_DECODE = 3'd1,
    PROC_EXEC   = 3'd2,
    PROC_RESP   = 3'd3,
    PROC_ROW    = 3'd4
  } ita_proc_state_e;

  // ------------------------------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------------------------------

  // Access processing.
  ita_proc_state_e                   state_r;
  ita_proc_state_e                   state_nxt;
  ita_reg_req_t                      req_r;
  logic                              req_take;
  logic                              decode;
  // Decode stage results.
  ita_reg_sel_e                      sel_nxt;
  ita_reg_sel_e                      sel_r;
  logic            [ PORT_IDX_W-1:0] port_nxt;
  logic            [ PORT_IDX_W-1:0] port_r;
  logic            [            1:0] word_nxt;
  logic            [            1:0] word_r;
  // Execute stage.
  logic                              exec;
  logic                              exec_write;
  logic            [         DW-1:0] rd_value;
  logic                              refused;  // answered SLVERR
  ita_reg_rsp_t                      own_rsp_r;
  ita_reg_rsp_t                      own_rsp_nxt;
  // Response register.
  logic                              rsp_valid_r;
  ita_reg_rsp_t                      rsp_r;
  logic                              rsp_free;
  logic                              load_eng_rsp;
  logic                              load_own_rsp;

  // Registers held here, and the sub-blocks' read data and decode.
  logic            [         DW-1:0] scratch_r;
  logic            [            1:0] miss_policy_r;
  logic            [    LIMIT_W-1:0] free_cells_r;  // i_free_cells, registered
  ita_sched_cfg_t                    sched_cfg_r;  // egress scheduler registers
  logic            [         DW-1:0] port_rdata;  // per-port, learning and aging registers
  logic            [         DW-1:0] irq_rdata;  // interrupt and snapshot registers
  logic                              snap_refused;  // SNAP_CTRL go while busy
  logic            [         DW-1:0] tbl_rdata;  // table-access registers
  logic                              cmd_go;  // the access is a TBL_CMD go
  logic                              go_refused;  // a TBL_CMD go while the engine is busy
  logic                              port_cfg_tbl_write;  // TBL_PORT_CFG write
  logic            [TBL_INDEX_W-1:0] port_cfg_tbl_index;
  ita_port_cfg_t                     port_cfg_tbl_wdata;
  logic                              adm_mapped;
  logic            [         DW-1:0] adm_rdata;
  logic                              qm_mapped;  // queue register decode
  logic            [         DW-1:0] qm_rdata;
  logic                              l3_mapped;  // routing register decode
  logic            [         DW-1:0] l3_rdata;
  logic                              mcast_mapped;  // multicast register decode
  logic            [         DW-1:0] mcast_rdata;
  logic                              edit_mapped;  // editor register decode
  logic                              vlan_mapped;  // bridging register decode
  logic                              hash_mapped;  // flow-hash register decode
  logic            [         DW-1:0] hash_rdata;
  logic            [         DW-1:0] vlan_rdata;
  logic            [         DW-1:0] edit_rdata;
  logic                              parse_mapped;  // parser register decode
  logic            [         DW-1:0] parse_rdata;
  ita_l3_cfg_t                       l3_cfg;  // routing registers
  logic                              parse_depth_drop;  // PARSE_CTRL.depth_drop
  // Fast table reads and the snapshot window (ita_ctrl_fast_regs).
  logic            [         DW-1:0] fast_rdata;
  logic                              fast_need_row;  // the read waits for a row read
  ita_tbl_req_t                      fast_row_req;
  logic                              fast_row_local;  // ends at once with TBL_ERR_OP
  logic                              row_started_r;  // the row read has been started
  logic                              row_start;
  logic                              row_done;  // the row read ends
  ita_tbl_status_e                   row_status;
  logic            [         DW-1:0] row_word;
  logic                              row_error;
  logic                              tbl_eng_start;  // TBL_CMD start of ita_ctrl_tbl_regs
  ita_tbl_req_t                      tbl_eng_req;
  logic                              tbl_eng_local;
  logic                              acl_mapped;  // ACL register decode
  logic            [         DW-1:0] acl_rdata;

  // ------------------------------------------------------------------------------------------
  // Access processing: idle, decode, execute, respond
  // ------------------------------------------------------------------------------------------

  assign o_req_ready = (state_r == PROC_IDLE);
  assign req_take    = i_req_valid && (state_r == PROC_IDLE);
  assign decode      = (state_r == PROC_DECODE);
  assign exec        = (state_r == PROC_EXEC);
  assign exec_write  = exec && req_r.write;

  // Refused accesses: a go while busy, an observability offset without a register.
  assign refused     = go_refused || snap_refused || ((sel_r == SEL_OBS) && !i_obs_mapped);

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      // Waits for a request from the FIFO.
      PROC_IDLE: begin
        if (req_take) state_nxt = PROC_DECODE;
      end
      // Decodes the address (one cycle).
      PROC_DECODE: state_nxt = PROC_EXEC;
      // Reads or writes (one cycle); a started table access is answered by the engine, a read
      // that needs a row waits for it.
      PROC_EXEC: begin
        if (cmd_go && !go_refused) state_nxt = PROC_IDLE;
        else if (fast_need_row) state_nxt = PROC_ROW;
        else state_nxt = PROC_RESP;
      end
      // Starts the row read once the engine is idle, and waits for its end.
      PROC_ROW: begin
        if (row_done) state_nxt = PROC_RESP;
      end
      // Waits for the response register.
      PROC_RESP: begin
        if (load_own_rsp) state_nxt = PROC_IDLE;
      end
      default:     state_nxt = PROC_IDLE;
    endcase
    if (i_ctl_flush) state_nxt = PROC_IDLE;
  end

  // The row read: started from the held access when the engine is idle (a TBL_CMD access may
  // still run), or answered at once when its table has no owner on the bus.
  assign row_start = (state_r == PROC_ROW) && !row_started_r && !fast_row_local && !i_eng_busy;
  assign row_done  = (state_r == PROC_ROW)
                  && ((row_started_r && i_eng_fast_done) || (!row_started_r && fast_row_local));
  assign row_status = fast_row_local ? TBL_ERR_OP : i_eng_fin_status;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_started_r <= 1'b0;
    end else if (row_start) begin
      row_started_r <= 1'b1;
    end else if (row_done || (state_r != PROC_ROW)) begin
      row_started_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= PROC_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_take) req_r <= i_req;
  end

  // ------------------------------------------------------------------------------------------
  // Decode: register select and indices
  // ------------------------------------------------------------------------------------------

  always_comb begin
    logic [AXIL_ADDR_W-1:0] byte_addr;
    logic [AXIL_ADDR_W-1:0] word_base;
    byte_addr = {req_r.addr, 2'b00};
    word_base = {byte_addr[AXIL_ADDR_W-1:4], 4'h0};
    sel_nxt   = SEL_NONE;
    port_nxt  = byte_addr[$clog2(PORT_STRIDE)+:PORT_IDX_W];
    word_nxt  = byte_addr[3:2];
    if (byte_addr[AXIL_ADDR_W-1:8] == REG_PORT_BASE[AXIL_ADDR_W-1:8]) begin
      // Per-port blocks: ports 0..NP (the CPU port last); the rest of the range is unmapped.
      if (32'(port_nxt) < NA) begin
        if (byte_addr[3:0] == PORT_OFS_CTRL) sel_nxt = SEL_PORT_CTRL;
        if (byte_addr[3:0] == PORT_OFS_VLAN) sel_nxt = SEL_PORT_VLAN;
        if (byte_addr[3:0] == PORT_OFS_LEARN_LIMIT) sel_nxt = SEL_PORT_LEARN_LIMIT;
      end
    end else if ((byte_addr >= REG_LEARN_EVT_FIRST) && (byte_addr <= REG_LEARN_EVT_LAST)) begin
      // Event counters: index {byte_addr[5], byte_addr[3:2]} (0x0310 is 0, 0x032C is 7).
      sel_nxt = SEL_LEARN_EVT;
    end else if (adm_mapped && (byte_addr[AXIL_ADDR_W-1:8] == REG_MISS_POLICY[AXIL_ADDR_W-1:8]))
    begin
      sel_nxt = SEL_ADM;
    end else if (byte_addr[AXIL_ADDR_W-1:8] == REG_L3_BASE[AXIL_ADDR_W-1:8]) begin
      sel_nxt = SEL_L3;
    end else if (byte_addr[AXIL_ADDR_W-1:8] == REG_QM_BASE[AXIL_ADDR_W-1:8]) begin
      sel_nxt = SEL_QM;
    end else if (byte_addr[AXIL_ADDR_W-1:8] == REG_MCAST_BASE[AXIL_ADDR_W-1:8]) begin
      sel_nxt = SEL_MCAST;
    end else if (byte_addr[AXIL_ADDR_W-1:8] == REG_EDIT_BASE[AXIL_ADDR_W-1:8]) begin
      sel_nxt = SEL_EDIT;
    end else if (byte_addr[AXIL_ADDR_W-1:7] == REG_PARSE_BASE[AXIL_ADDR_W-1:7]) begin
      sel_nxt = SEL_PARSE;
    end else if (byte_addr[AXIL_ADDR_W-1:8] == REG_VLAN_BASE[AXIL_ADDR_W-1:8]) begin
      sel_nxt = SEL_VLAN;
    end else if (byte_addr[AXIL_ADDR_W-1:8] == REG_ACL_BASE[AXIL_ADDR_W-1:8]) begin
      sel_nxt = SEL_ACL;
    end else if (byte_addr[AXIL_ADDR_W-1:8] == REG_HASH_BASE[AXIL_ADDR_W-1:8]) begin
      sel_nxt = SEL_HASH;
    end else if ((byte_addr >= REG_OBS_BASE) && (byte_addr <= REG_OBS_LAST)) begin
      sel_nxt = SEL_OBS;
    end else if ((byte_addr >= REG_SNAP_WIN_BASE) && (byte_addr <= REG_SNAP_WIN_LAST)) begin
      sel_nxt = SEL_SNAP_WIN;
    end else if (word_base == REG_FAST_RDATA0) begin
      sel_nxt = SEL_FAST_RDATA;
    end else if (word_base == REG_TBL_WDATA0) begin
      sel_nxt = SEL_TBL_WDATA;
    end else if (word_base == REG_TBL_RDATA0) begin
      sel_nxt = SEL_TBL_RDATA;
    end else if ((word_base == REG_SCHED_BASE) && (32'(word_nxt) < SCHED_REG_WORDS)) begin
      sel_nxt = SEL_SCHED;
    end else begin
      unique case (byte_addr)
        REG_ID:               sel_nxt = SEL_ID;
        REG_VERSION:          sel_nxt = SEL_VERSION;
        REG_CFG_PORTS:        sel_nxt = SEL_CFG_PORTS;
        REG_CFG_BUFFER:       sel_nxt = SEL_CFG_BUFFER;
        REG_CFG_MAC:          sel_nxt = SEL_CFG_MAC;
        REG_CFG_ROUTES:       sel_nxt = SEL_CFG_ROUTES;
        REG_CFG_TABLES:       sel_nxt = SEL_CFG_TABLES;
        REG_CFG_CAPTURE:      sel_nxt = SEL_CFG_CAPTURE;
        REG_SCRATCH:          sel_nxt = SEL_SCRATCH;
        REG_IRQ_STATUS:       sel_nxt = SEL_IRQ_STATUS;
        REG_IRQ_ENABLE:       sel_nxt = SEL_IRQ_ENABLE;
        REG_IRQ_RAW:          sel_nxt = SEL_IRQ_RAW;
        REG_MISS_POLICY:      sel_nxt = SEL_MISS_POLICY;
        REG_FREE_CELLS:       sel_nxt = SEL_FREE_CELLS;
        REG_TBL_CMD:          sel_nxt = SEL_TBL_CMD;
        REG_TBL_INDEX:        sel_nxt = SEL_TBL_INDEX;
        REG_TBL_STATUS:       sel_nxt = SEL_TBL_STATUS;
        REG_TBL_RESULT_INDEX: sel_nxt = SEL_TBL_RESULT_INDEX;
        REG_SNAP_CTRL:        sel_nxt = SEL_SNAP_CTRL;
        REG_FAST_CTRL:        sel_nxt = SEL_FAST_CTRL;
        REG_FAST_INDEX:       sel_nxt = SEL_FAST_INDEX;
        REG_FAST_STATUS:      sel_nxt = SEL_FAST_STATUS;
        REG_AGE_CTRL:         sel_nxt = SEL_AGE_CTRL;
        REG_AGE_TIME:         sel_nxt = SEL_AGE_TIME;
        REG_AGE_STATUS:       sel_nxt = SEL_AGE_STATUS;
        default:              sel_nxt = SEL_NONE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (decode) begin
      sel_r  <= sel_nxt;
      port_r <= port_nxt;
      word_r <= word_nxt;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Execute: read data and response
  // ------------------------------------------------------------------------------------------

  always_comb begin
    rd_value = '0;
    unique case (sel_r)
      SEL_ID: rd_value = ITA_ID_VALUE;
      SEL_VERSION: rd_value = ITA_VERSION_VALUE;
      SEL_CFG_PORTS: rd_value = CFG_PORTS_VALUE;
      SEL_CFG_BUFFER: rd_value = CFG_BUFFER_VALUE;
      SEL_CFG_MAC: rd_value = CFG_MAC_VALUE;
      SEL_CFG_ROUTES: rd_value = CFG_ROUTES_VALUE;
      SEL_CFG_TABLES: rd_value = CFG_TABLES_VALUE;
      SEL_CFG_CAPTURE: rd_value = CFG_CAPTURE_VALUE;
      SEL_SCRATCH: rd_value = scratch_r;
      SEL_MISS_POLICY: rd_value = DW'(miss_policy_r);
      SEL_ADM: rd_value = adm_rdata;
      SEL_FREE_CELLS: rd_value = DW'(free_cells_r);
      SEL_IRQ_STATUS, SEL_IRQ_ENABLE, SEL_IRQ_RAW, SEL_SNAP_CTRL: rd_value = irq_rdata;
      SEL_PORT_CTRL, SEL_PORT_VLAN, SEL_PORT_LEARN_LIMIT, SEL_AGE_CTRL, SEL_AGE_TIME,
          SEL_AGE_STATUS, SEL_LEARN_EVT:
      rd_value = port_rdata;
      SEL_TBL_CMD, SEL_TBL_INDEX, SEL_TBL_WDATA, SEL_TBL_RDATA, SEL_TBL_STATUS,
          SEL_TBL_RESULT_INDEX:
      rd_value = tbl_rdata;
      SEL_SCHED: rd_value = sched_word(sched_cfg_r, word_r);
      SEL_L3: rd_value = l3_rdata;
      SEL_QM: rd_value = qm_rdata;
      SEL_MCAST: rd_value = mcast_rdata;
      SEL_EDIT: rd_value = edit_rdata;
      SEL_PARSE: rd_value = parse_rdata;
      SEL_VLAN: rd_value = vlan_rdata;
      SEL_ACL: rd_value = acl_rdata;
      SEL_HASH: rd_value = hash_rdata;
      SEL_OBS: rd_value = i_obs_rdata;
      SEL_FAST_CTRL, SEL_FAST_INDEX, SEL_FAST_STATUS, SEL_FAST_RDATA, SEL_SNAP_WIN:
      rd_value = fast_rdata;
      default: rd_value = '0;
    endcase
  end

  always_comb begin
    own_rsp_nxt.write = req_r.write;
    own_rsp_nxt.tag = req_r.tag;
    own_rsp_nxt.slverr = (sel_r == SEL_NONE) || ((sel_r == SEL_L3) && !l3_mapped)
                      || ((sel_r == SEL_QM) && !qm_mapped)
                      || ((sel_r == SEL_MCAST) && !mcast_mapped)
                      || ((sel_r == SEL_EDIT) && !edit_mapped)
                      || ((sel_r == SEL_PARSE) && !parse_mapped) || refused
                      || ((sel_r == SEL_VLAN) && !vlan_mapped)
                      || ((sel_r == SEL_ACL) && !acl_mapped)
                      || ((sel_r == SEL_HASH) && !hash_mapped)
                      || ((sel_r == SEL_SNAP_WIN) && req_r.write);
    own_rsp_nxt.rdata = (req_r.write || own_rsp_nxt.slverr) ? '0 : rd_value;
  end

  // A row read answers with its word, or SLVERR and zero.
  always_ff @(posedge i_clk) begin
    if (exec) own_rsp_r <= own_rsp_nxt;
    if (row_done) begin
      own_rsp_r.slverr <= row_error;
      own_rsp_r.rdata  <= row_error ? '0 : row_word;
    end
  end

  // Routing registers (0x0500 - 0x05FF), decoded and held in their own block.
  ita_ctrl_l3_regs #(
      .CFG(CFG)
  ) u_l3_regs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_addr      (8'({req_r.addr, 2'b00})),
      .i_write     (exec_write && (sel_r == SEL_L3)),
      .i_wdata     (req_r.wdata),
      .i_wstrb     (req_r.wstrb),
      .o_mapped    (l3_mapped),
      .o_rdata     (l3_rdata),
      .o_router_mac(o_router_mac),
      .o_l3_cfg    (l3_cfg),
      .i_ready     (i_l3_ready)
  );

  // Header parser registers (0x0F00 - 0x0F7F): the parse-depth policy joins the routing
  // configuration of the action resolver.
  ita_ctrl_parse_regs u_parse_regs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_addr      (8'({req_r.addr, 2'b00})),
      .i_write     (exec_write && (sel_r == SEL_PARSE)),
      .i_wdata     (req_r.wdata),
      .i_wstrb     (req_r.wstrb),
      .o_mapped    (parse_mapped),
      .o_rdata     (parse_rdata),
      .i_depth_evt (i_parse_evt[0]),
      .i_cksum_evt (i_parse_evt[1]),
      .o_depth_drop(parse_depth_drop)
  );

  always_comb begin
    o_l3_cfg                  = l3_cfg;
    o_l3_cfg.parse_depth_drop = parse_depth_drop;
  end

  // Multicast, flooding and mirroring registers (0x0700 - 0x07FF), in their own block.
  ita_ctrl_mcast_regs #(
      .CFG(CFG)
  ) u_mcast_regs (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_addr     (8'({req_r.addr, 2'b00})),
      .i_write    (exec_write && (sel_r == SEL_MCAST)),
      .i_wdata    (req_r.wdata),
      .i_wstrb    (req_r.wstrb),
      .o_mapped   (mcast_mapped),
      .o_rdata    (mcast_rdata),
      .o_mcast_cfg(o_mcast_cfg),
      .i_ready    (i_mcast_ready)
  );

  // Packet editor registers (0x0A00 - 0x0AFF), decoded and held in their own block.
  ita_ctrl_edit_regs #(
      .CFG(CFG)
  ) u_edit_regs (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_addr    (8'({req_r.addr, 2'b00})),
      .i_write   (exec_write && (sel_r == SEL_EDIT)),
      .i_wdata   (req_r.wdata),
      .i_wstrb   (req_r.wstrb),
      .o_mapped  (edit_mapped),
      .o_rdata   (edit_rdata),
      .o_edit_cfg(o_edit_cfg)
  );

  // 802.1Q bridging registers (0x0E00 - 0x0EFF), decoded and held in their own block.
  ita_ctrl_vlan_regs u_vlan_regs (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_addr    (8'({req_r.addr, 2'b00})),
      .i_write   (exec_write && (sel_r == SEL_VLAN)),
      .i_wdata   (req_r.wdata),
      .i_wstrb   (req_r.wstrb),
      .o_mapped  (vlan_mapped),
      .o_rdata   (vlan_rdata),
      .o_vlan_cfg(o_vlan_cfg)
  );

  // Flow-hash registers (0x1000 - 0x10FF), decoded and held in their own block.
  ita_ctrl_hash_regs #(
      .LAG_GROUPS (CFG.lag_groups),
      .LAG_MEMBERS(CFG.lag_members)
  ) u_hash_regs (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_addr    (8'({req_r.addr, 2'b00})),
      .i_write   (exec_write && (sel_r == SEL_HASH)),
      .i_wdata   (req_r.wdata),
      .i_wstrb   (req_r.wstrb),
      .o_mapped  (hash_mapped),
      .o_rdata   (hash_rdata),
      .o_hash_cfg(o_hash_cfg)
  );

  // Ternary ACL registers (0x1100 - 0x11FF), decoded and held in their own block.
  ita_ctrl_acl_regs u_acl_regs (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_addr   (8'({req_r.addr, 2'b00})),
      .i_write  (exec_write && (sel_r == SEL_ACL)),
      .i_wdata  (req_r.wdata),
      .i_wstrb  (req_r.wstrb),
      .o_mapped (acl_mapped),
      .o_rdata  (acl_rdata),
      .o_acl_cfg(o_acl_cfg),
      .i_status (i_acl_status)
  );

  // Observability registers (0x0B00 - 0x0CFF): served by the observability unit from the
  // registered word offset; its read data and decode return in the execute step.
  assign o_obs_addr      = OBS_ADDR_W'(req_r.addr - REG_OBS_BASE[AXIL_ADDR_W-1:2]);
  assign o_obs_wr        = exec_write && (sel_r == SEL_OBS);
  assign o_obs_wdata     = req_r.wdata;
  assign o_obs_wstrb     = req_r.wstrb;

  // ------------------------------------------------------------------------------------------
  // Response register: the engine's held TBL_CMD response first, then this block's
  // ------------------------------------------------------------------------------------------

  assign rsp_free        = !rsp_valid_r || i_rsp_ready;
  assign load_eng_rsp    = rsp_free && i_eng_rsp_valid && !i_ctl_flush;
  assign load_own_rsp    = rsp_free && !i_eng_rsp_valid && (state_r == PROC_RESP) && !i_ctl_flush;
  assign o_eng_rsp_ready = load_eng_rsp;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ctl_flush) begin
      rsp_valid_r <= 1'b0;
    end else if (rsp_free) begin
      rsp_valid_r <= load_eng_rsp || load_own_rsp;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_eng_rsp) begin
      rsp_r.write  <= 1'b1;
      rsp_r.tag    <= i_eng_rsp_tag;
      rsp_r.slverr <= i_eng_rsp_slverr;
      rsp_r.rdata  <= '0;
    end else if (load_own_rsp) begin
      rsp_r <= own_rsp_r;
    end
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp       = rsp_r;

  // ------------------------------------------------------------------------------------------
  // SCRATCH, MISS_POLICY
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scratch_r     <= '0;
      miss_policy_r <= 2'(MISS_TRAP);
    end else if (exec_write) begin
      if (sel_r == SEL_SCRATCH) scratch_r <= ita_strobe_merge(scratch_r, req_r.wdata, req_r.wstrb);
      if (sel_r == SEL_MISS_POLICY) begin
        miss_policy_r <= 2'(ita_strobe_merge(DW'(miss_policy_r), req_r.wdata, req_r.wstrb));
      end
    end
  end

  // FREE_CELLS: the buffer manager's count, registered so the read path starts at a flop; it
  // is in the core clock like the register file, so no crossing is needed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_cells_r <= LIMIT_W'(NUM_CELLS);
    end else begin
      free_cells_r <= i_free_cells;
    end
  end

  assign o_miss_policy = ita_miss_policy_e'(miss_policy_r);

  // Admission registers (0x0208 - 0x02FC), held by the queue manager's register block.
  ita_queue_adm_regs #(
      .CFG(CFG)
  ) u_adm_regs (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_addr    ({req_r.addr[5:0], 2'b00}),
      .o_mapped  (adm_mapped),
      .i_write   (exec_write && (sel_r == SEL_ADM)),
      .i_wdata   (req_r.wdata),
      .i_wstrb   (req_r.wstrb),
      .o_rdata   (adm_rdata),
      .i_used    (i_adm_used),
      .i_cpu_used(i_adm_cpu_used),
      .o_cfg     (o_adm_cfg)
  );

  // ------------------------------------------------------------------------------------------
  // Per-port configuration, learning and aging registers (ita_ctrl_port_regs)
  // ------------------------------------------------------------------------------------------

  ita_ctrl_port_regs #(
      .CFG       (CFG),
      .PORT_IDX_W(PORT_IDX_W)
  ) u_port_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_decode     (decode),
      .i_decode_port(port_nxt),
      .i_sel        (sel_r),
      .i_port       (port_r),
      .i_word       (word_r),
      .i_write      (exec_write),
      .i_wdata      (req_r.wdata),
      .i_wstrb      (req_r.wstrb),
      .o_rdata      (port_rdata),
      .i_tbl_write  (port_cfg_tbl_write),
      .i_tbl_index  (port_cfg_tbl_index),
      .i_tbl_wdata  (port_cfg_tbl_wdata),
      .o_port_cfg   (o_port_cfg),
      .o_age_cfg    (o_age_cfg),
      .i_learn_stats(i_learn_stats)
  );

  // ------------------------------------------------------------------------------------------
  // Egress scheduler registers: SCHED_TIMEBASE, SCHED_OVERHEAD, SCHED_QUANTUM
  // ------------------------------------------------------------------------------------------

  // Register image of one scheduler word.
  function automatic logic [DW-1:0] sched_word(ita_sched_cfg_t cfg, logic [1:0] word);
    logic [DW-1:0] image;
    image = '0;
    unique case (word)
      2'd0:    image = DW'(cfg.timebase);
      2'd1:    image = DW'({cfg.dwrr_overhead, cfg.shaper_overhead});
      2'd2:    image = DW'(cfg.quantum_shift);
      default: image = '0;
    endcase
    return image;
  endfunction

  logic [2*SCHED_OVERHEAD_W-1:0] merged;

  // Every field of the three words sits in bits 15:0.
  always_comb begin
    merged = (2 * SCHED_OVERHEAD_W)
        '(ita_strobe_merge(sched_word(sched_cfg_r, word_r), req_r.wdata, req_r.wstrb));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sched_cfg_r.timebase        <= SCHED_TIMEBASE_RESET;
      sched_cfg_r.shaper_overhead <= SCHED_SHAPER_OVERHEAD_RESET;
      sched_cfg_r.dwrr_overhead   <= SCHED_DWRR_OVERHEAD_RESET;
      sched_cfg_r.quantum_shift   <= SCHED_QUANTUM_SHIFT_RESET;
    end else if (exec_write && (sel_r == SEL_SCHED)) begin
      unique case (word_r)
        2'd0:    sched_cfg_r.timebase <= merged[SCHED_TIMEBASE_W-1:0];
        2'd1: begin
          sched_cfg_r.shaper_overhead <= merged[SCHED_OVERHEAD_W-1:0];
          sched_cfg_r.dwrr_overhead   <= merged[SCHED_OVERHEAD_W+:SCHED_OVERHEAD_W];
        end
        default: sched_cfg_r.quantum_shift <= merged[SCHED_QSHIFT_W-1:0];
      endcase
    end
  end

  assign o_sched_cfg = sched_cfg_r;

  // ------------------------------------------------------------------------------------------
  // Table-access registers and the engine start (ita_ctrl_tbl_regs)
  // ------------------------------------------------------------------------------------------

  ita_ctrl_tbl_regs #(
      .CFG      (CFG),
      .TBL_OWNED(TBL_OWNED)
  ) u_tbl_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_req_write       (req_r.write),
      .i_req_tag         (req_r.tag),
      .i_wdata           (req_r.wdata),
      .i_wstrb           (req_r.wstrb),
      .i_decode          (decode),
      .i_decode_cmd      (sel_nxt == SEL_TBL_CMD),
      .i_exec            (exec),
      .i_abandon         (i_ctl_flush),
      .i_sel             (sel_r),
      .i_word            (word_r),
      .o_rdata           (tbl_rdata),
      .o_cmd_go          (cmd_go),
      .o_go_refused      (go_refused),
      .i_port_cfg        (o_port_cfg),
      .o_port_cfg_write  (port_cfg_tbl_write),
      .o_port_cfg_index  (port_cfg_tbl_index),
      .o_port_cfg_wdata  (port_cfg_tbl_wdata),
      .o_eng_start       (tbl_eng_start),
      .o_eng_tag         (o_eng_tag),
      .o_eng_req         (tbl_eng_req),
      .o_eng_local       (tbl_eng_local),
      .o_eng_local_status(o_eng_local_status),
      .o_eng_local_rdata (o_eng_local_rdata),
      .i_eng_busy        (i_eng_busy),
      .i_eng_done        (i_eng_done),
      .i_eng_status      (i_eng_status),
      .i_eng_rdata       (i_eng_rdata),
      .i_eng_result_index(i_eng_result_index)
  );

  // Fast table reads and the snapshot window (0x1200 - 0x12FF, 0x8000 - 0xDFFF).
  ita_ctrl_fast_regs #(
      .TBL_OWNED(TBL_OWNED)
  ) u_fast_regs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_exec      (exec),
      .i_req_write (req_r.write),
      .i_addr      (req_r.addr),
      .i_wdata     (req_r.wdata),
      .i_wstrb     (req_r.wstrb),
      .i_sel       (sel_r),
      .i_word      (word_r),
      .o_rdata     (fast_rdata),
      .o_need_row  (fast_need_row),
      .o_row_req   (fast_row_req),
      .o_row_local (fast_row_local),
      .i_row_done  (row_done),
      .i_row_status(row_status),
      .i_row_rdata (i_eng_fin_rdata),
      .o_row_word  (row_word),
      .o_row_error (row_error),
      .i_snap_go   (o_snap_go)
  );

  // The engine starts TBL_CMD accesses in the execute step and row reads in PROC_ROW, never
  // both in one cycle.
  assign o_eng_start = tbl_eng_start || row_start;
  assign o_eng_req   = row_start ? fast_row_req : tbl_eng_req;
  assign o_eng_local = tbl_eng_local && !row_start;
  assign o_eng_fast  = row_start;

  // Queue stop and flush registers (0x0D00 - 0x0DFF), decoded and held in their own block.
  ita_ctrl_qm_regs #(
      .CFG(CFG)
  ) u_qm_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_addr        (8'({req_r.addr, 2'b00})),
      .i_write       (exec_write && (sel_r == SEL_QM)),
      .i_wdata       (req_r.wdata),
      .i_wstrb       (req_r.wstrb),
      .o_mapped      (qm_mapped),
      .o_rdata       (qm_rdata),
      .o_q_stop      (o_q_stop),
      .o_flush_go    (o_flush_go),
      .o_flush_qid   (o_flush_qid),
      .i_flush_busy  (i_flush_busy),
      .i_flush_done  (i_flush_done),
      .i_flush_reject(i_flush_reject),
      .i_flush_pkts  (i_flush_pkts)
  );

  // ------------------------------------------------------------------------------------------
  // Interrupts and counter snapshot control (ita_ctrl_irq_regs)
  // ------------------------------------------------------------------------------------------

  ita_ctrl_irq_regs u_irq_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_sel         (sel_r),
      .i_write       (exec_write),
      .i_wdata       (req_r.wdata),
      .i_wstrb       (req_r.wstrb),
      .o_rdata       (irq_rdata),
      .o_snap_refused(snap_refused),
      .i_tbl_timeout (i_eng_timeout),
      .i_insert_fail (i_insert_fail),
      .i_learn_lost  (i_learn_lost),
      .i_obs_irq     (i_obs_irq),
      .i_flush_done  (i_flush_done),
      .i_evt_idrop   (i_evt_idrop),
      .i_evt_drop    (i_evt_drop),
      .o_irq         (o_irq),
      .o_snap_go     (o_snap_go),
      .o_snap_clear  (o_snap_clear),
      .i_snap_done   (i_snap_done)
  );

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Held until the FIFO takes it, unless the control side's reset empties the FIFO and this
  // register together.
  property p_rsp_hold;
    @(posedge i_clk) disable iff (!i_rst_n || i_ctl_flush)
      o_rsp_valid && !i_rsp_ready |=> i_ctl_flush || (o_rsp_valid && $stable(
        o_rsp
    ));
  endproperty
  a_rsp_hold :
  assert property (p_rsp_hold)
  else $error("%m: response withdrawn or changed while stalled");

  property p_req_taken_idle;
    @(posedge i_clk) disable iff (!i_rst_n) req_take |-> (state_r == PROC_IDLE);
  endproperty
  a_req_taken_idle :
  assert property (p_req_taken_idle)
  else $error("%m: request taken while another is processed");

  property p_one_start;
    @(posedge i_clk) disable iff (!i_rst_n) !(tbl_eng_start && row_start);
  endproperty
  a_one_start :
  assert property (p_one_start)
  else $error("%m: TBL_CMD access and row read started together");

  // A table go is answered by the engine or refused, never both and never twice.
  property p_go_answered_once;
    @(posedge i_clk) disable iff (!i_rst_n) tbl_eng_start |-> !refused && (state_nxt == PROC_IDLE);
  endproperty
  a_go_answered_once :
  assert property (p_go_answered_once)
  else $error("%m: started table access also answered by the register file");
`endif

endmodule
