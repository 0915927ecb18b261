// ita_ctrl_regfile: register file of the control unit, core clock.
// Serves one register access at a time from the request FIFO: decode (register select, port
// or word index, merged TBL_CMD fields, the selected port's configuration), then execute (read
// data, byte-strobed write, start of a table access or a snapshot), then the response to the
// response FIFO. Holds SCRATCH, the interrupt raw status and enable, MISS_POLICY,
// PORT_CELL_LIMIT, FREE_CELLS, the per-port configuration, AGE_CTRL and AGE_TIME (and reads
// the exact-match engine's learn and age counters), the TBL_* registers and SNAP_CTRL,
// and resolves the table accesses it can answer itself (the per-port configuration table, and
// undefined tables or operations, which end with TBL_ERR_OP). A TBL_CMD write with go gets no
// response here: the table-access engine answers it when the access completes, while this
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
    input ita_stat_evt_t i_evt_idrop,
    input ita_stat_evt_t i_evt_drop,
    output logic o_irq,
    // counter snapshot
    output logic o_snap_go,  // pulse
    output logic o_snap_clear,  // level, sampled with o_snap_go
    input logic i_snap_done,  // pulse
    // table-access engine
    output logic o_eng_start,  // pulse
    output ita_reg_tag_t o_eng_tag,
    output ita_tbl_req_t o_eng_req,
    output logic o_eng_local,
    output ita_tbl_status_e o_eng_local_status,
    output logic [TBL_DATA_W-1:0] o_eng_local_rdata,
    input logic i_eng_busy,
    input logic i_eng_done,
    input ita_tbl_status_e i_eng_status,
    input logic [TBL_DATA_W-1:0] i_eng_rdata,
    input logic [TBL_INDEX_W-1:0] i_eng_result_index,
    input logic i_eng_timeout,  // pulse
    input logic i_eng_rsp_valid,  // held write response of a TBL_CMD
    output logic o_eng_rsp_ready,
    input ita_reg_tag_t i_eng_rsp_tag,
    input logic i_eng_rsp_slverr
);

  localparam int unsigned DW = AXIL_DATA_W;
  localparam int unsigned PORT_IDX_W = 4;  // port field of a PORT_CTRL/PORT_VLAN address
  localparam int unsigned NUM_CELLS = ita_num_cells(CFG);
  localparam int unsigned LIMIT_W = CELL_PTR_W + 1;
  localparam int unsigned TABLE_W = $bits(ita_table_e);
  localparam int unsigned OP_W = $bits(ita_tbl_op_e);
  localparam int unsigned PCFG_W = $bits(ita_port_cfg_t);

  // Configuration registers (read only).
  localparam logic [DW-1:0] CFG_PORTS_VALUE = {
    16'(ita_core_bits(CFG)), 8'(CFG.queues_per_port), 8'(CFG.num_ports)
  };
  localparam logic [DW-1:0] CFG_BUFFER_VALUE = DW'(CFG.buffer_bytes);
  localparam logic [DW-1:0] CFG_MAC_VALUE = {8'(CFG.mac_cam_entries), 24'(CFG.mac_entries)};
  localparam logic [DW-1:0] CFG_ROUTES_VALUE = {16'(CFG.ipv6_prefixes), 16'(CFG.ipv4_prefixes)};
  localparam logic [DW-1:0] CFG_TABLES_VALUE = {16'(CFG.mcast_groups), 16'(CFG.next_hops)};
  localparam logic [DW-1:0] CFG_CAPTURE_VALUE = DW'(CFG.capture_entries);

  typedef enum logic [1:0] {
    PROC_IDLE   = 2'd0,
    PROC_DECODE = 2'd1,
    PROC_EXEC   = 2'd2,
    PROC_RESP   = 2'd3
  } ita_proc_state_e;

  // Byte-strobed write of a 32-bit register image.
  function automatic logic [DW-1:0] strobe_merge(logic [DW-1:0] old_value, logic [DW-1:0] wdata,
                                                 logic [AXIL_STRB_W-1:0] wstrb);
    logic [DW-1:0] merged;
    for (int unsigned lane = 0; lane < AXIL_STRB_W; lane++) begin
      merged[8*lane+:8] = wstrb[lane] ? wdata[8*lane+:8] : old_value[8*lane+:8];
    end
    return merged;
  endfunction

  // Configuration of one port by a (possibly out-of-range) index; zero when out of range.
  function automatic ita_port_cfg_t port_cfg_at(ita_port_cfg_t [NA-1:0] cfgs,
                                                logic [PORT_IDX_W-1:0] index);
    ita_port_cfg_t value;
    value = '0;
    for (int unsigned port = 0; port < NA; port++) begin
      if (32'(index) == port) value = cfgs[port];
    end
    return value;
  endfunction

  // Learned entries of one port by a (possibly out-of-range) index; zero when out of range.
  function automatic ita_learn_count_t learned_at(ita_learn_count_t [MAX_PORTS:0] learned,
                                                  logic [PORT_IDX_W-1:0] index);
    ita_learn_count_t value;
    value = '0;
    for (int unsigned port = 0; port < NA; port++) begin
      if (32'(index) == port) value = learned[port];
    end
    return value;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------------------------------

  // Access processing.
  ita_proc_state_e                               state_r;
  ita_proc_state_e                               state_nxt;
  ita_reg_req_t                                  req_r;
  logic                                          req_take;
  // Decode stage results.
  ita_reg_sel_e                                  sel_nxt;
  ita_reg_sel_e                                  sel_r;
  logic             [    PORT_IDX_W-1:0]         port_nxt;
  logic             [    PORT_IDX_W-1:0]         port_r;
  logic             [               1:0]         word_nxt;
  logic             [               1:0]         word_r;
  logic             [            DW-1:0]         wmask;
  ita_port_cfg_t                                 port_sel_cfg_r;  // configuration of port_nxt
  ita_learn_count_t                              port_sel_learned_r;  // learned entries of it
  ita_age_cfg_t                                  age_cfg_r;
  logic             [            DW-1:0]         cmd_merged;
  ita_table_e                                    cmd_table_nxt;
  ita_tbl_op_e                                   cmd_op_nxt;
  logic                                          cmd_go_nxt;
  logic                                          tbl_local_nxt;
  ita_tbl_status_e                               tbl_local_status_nxt;
  logic                                          tbl_local_write_nxt;
  logic                                          tbl_index_in_range;
  ita_table_e                                    cmd_table_r;  // merged table of the access
  ita_tbl_op_e                                   cmd_op_r;  // merged op of the access
  logic                                          cmd_go_r;  // the access is a TBL_CMD go
  logic                                          tbl_local_r;
  ita_tbl_status_e                               tbl_local_status_r;
  logic                                          tbl_local_write_r;
  logic             [    TBL_DATA_W-1:0]         tbl_local_rdata_nxt;
  logic             [    TBL_DATA_W-1:0]         tbl_local_rdata_r;
  // Execute stage.
  logic                                          exec;
  logic                                          exec_write;
  logic             [            DW-1:0]         rd_value;
  logic                                          go_ignored;
  ita_reg_rsp_t                                  own_rsp_r;
  ita_reg_rsp_t                                  own_rsp_nxt;
  // Response register.
  logic                                          rsp_valid_r;
  ita_reg_rsp_t                                  rsp_r;
  logic                                          rsp_free;
  logic                                          load_eng_rsp;
  logic                                          load_own_rsp;

  // Registers.
  logic             [            DW-1:0]         scratch_r;
  logic             [         IRQ_W-1:0]         irq_enable_r;
  logic             [         IRQ_W-1:0]         irq_raw_r;
  logic             [         IRQ_W-1:0]         irq_raw_nxt;
  logic             [         IRQ_W-1:0]         irq_set;
  logic             [         IRQ_W-1:0]         irq_clear;
  logic                                          irq_r;
  logic             [               1:0]         miss_policy_r;
  logic                                          adm_mapped;
  logic             [            DW-1:0]         adm_rdata;
  logic             [       LIMIT_W-1:0]         free_cells_r;  // i_free_cells, registered
  ita_port_cfg_t    [            NA-1:0]         port_cfg_r;
  ita_port_cfg_t    [            NA-1:0]         port_cfg_nxt;
  ita_table_e                                    tbl_table_r;
  ita_tbl_op_e                                   tbl_op_r;
  logic             [   TBL_INDEX_W-1:0]         tbl_index_r;
  logic             [TBL_DATA_WORDS-1:0][DW-1:0] tbl_wdata_r;
  logic                                          snap_clear_r;
  logic                                          snap_busy_r;
  logic                                          snap_go_r;
  logic                                          snap_start;
  ita_sched_cfg_t                                sched_cfg_r;  // egress scheduler registers
  logic                                          qm_mapped;  // queue register decode
  logic             [            DW-1:0]         qm_rdata;
  logic                                          l3_mapped;  // routing register decode
  logic             [            DW-1:0]         l3_rdata;

  // ------------------------------------------------------------------------------------------
  // Access processing: idle, decode, execute, respond
  // ------------------------------------------------------------------------------------------

  assign o_req_ready = (state_r == PROC_IDLE);
  assign req_take = i_req_valid && (state_r == PROC_IDLE);
  assign exec = (state_r == PROC_EXEC);
  assign exec_write = exec && req_r.write;

  // A go that the engine takes is answered by the engine; everything else here.
  assign snap_start = exec_write && (sel_r == SEL_SNAP_CTRL) && req_r.wstrb[0]
                   && req_r.wdata[SNAP_GO_BIT] && !snap_busy_r;
  assign go_ignored = cmd_go_r && i_eng_busy;

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      // Waits for a request from the FIFO.
      PROC_IDLE: begin
        if (req_take) state_nxt = PROC_DECODE;
      end
      // Decodes the address (one cycle).
      PROC_DECODE: state_nxt = PROC_EXEC;
      // Reads or writes (one cycle); a started table access is answered by the engine.
      PROC_EXEC:   state_nxt = (cmd_go_r && !go_ignored) ? PROC_IDLE : PROC_RESP;
      // Waits for the response register.
      PROC_RESP: begin
        if (load_own_rsp) state_nxt = PROC_IDLE;
      end
      default:     state_nxt = PROC_IDLE;
    endcase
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
        REG_AGE_CTRL:         sel_nxt = SEL_AGE_CTRL;
        REG_AGE_TIME:         sel_nxt = SEL_AGE_TIME;
        REG_AGE_STATUS:       sel_nxt = SEL_AGE_STATUS;
        default:              sel_nxt = SEL_NONE;
      endcase
    end
  end

  // ------------------------------------------------------------------------------------------
  // Decode: table command of a TBL_CMD write, and where it is answered
  // ------------------------------------------------------------------------------------------

  always_comb begin
    logic [DW-1:0] cmd_image;
    cmd_image = '0;
    cmd_image[TBL_CMD_TABLE_LSB+:TABLE_W] = tbl_table_r;
    cmd_image[TBL_CMD_OP_LSB+:OP_W] = tbl_op_r;
    cmd_merged = strobe_merge(cmd_image, req_r.wdata, req_r.wstrb);
    cmd_table_nxt = ita_table_e'(cmd_merged[TBL_CMD_TABLE_LSB+:TABLE_W]);
    cmd_op_nxt = ita_tbl_op_e'(cmd_merged[TBL_CMD_OP_LSB+:OP_W]);
    cmd_go_nxt = req_r.write && (sel_nxt == SEL_TBL_CMD) && cmd_merged[TBL_CMD_GO_BIT]
              && req_r.wstrb[TBL_CMD_GO_BIT/8];
  end

  assign tbl_index_in_range = (tbl_index_r < TBL_INDEX_W'(NA));

  // The per-port configuration table belongs to this block; undefined table or operation codes
  // and tables whose owner is absent (TBL_OWNED) end at once with an operation error instead of
  // a timeout.
  always_comb begin
    tbl_local_nxt        = 1'b0;
    tbl_local_status_nxt = TBL_OK;
    tbl_local_write_nxt  = 1'b0;
    tbl_local_rdata_nxt  = '0;
    if (cmd_table_nxt > TBL_SCHED || cmd_op_nxt > TBL_OP_SEARCH || !TBL_OWNED[cmd_table_nxt]) begin
      tbl_local_nxt        = 1'b1;
      tbl_local_status_nxt = TBL_ERR_OP;
    end else if (cmd_table_nxt == TBL_PORT_CFG) begin
      tbl_local_nxt = 1'b1;
      if (!(cmd_op_nxt inside {TBL_OP_READ, TBL_OP_WRITE})) begin
        tbl_local_status_nxt = TBL_ERR_OP;
      end else if (!tbl_index_in_range) begin
        tbl_local_status_nxt = TBL_ERR_RANGE;
      end else begin
        tbl_local_write_nxt = (cmd_op_nxt == TBL_OP_WRITE);
        if (cmd_op_nxt == TBL_OP_READ) begin
          tbl_local_rdata_nxt = TBL_DATA_W'(port_cfg_at(port_cfg_r, tbl_index_r[PORT_IDX_W-1:0]));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == PROC_DECODE) begin
      sel_r              <= sel_nxt;
      port_r             <= port_nxt;
      word_r             <= word_nxt;
      port_sel_cfg_r     <= port_cfg_at(port_cfg_r, port_nxt);
      port_sel_learned_r <= learned_at(i_learn_stats.learned, port_nxt);
      cmd_table_r        <= cmd_table_nxt;
      cmd_op_r           <= cmd_op_nxt;
      tbl_local_r        <= tbl_local_nxt;
      tbl_local_status_r <= tbl_local_status_nxt;
      tbl_local_write_r  <= tbl_local_write_nxt;
      tbl_local_rdata_r  <= tbl_local_rdata_nxt;
    end
  end

  // The go flag is control state: it decides whether a response is sent here.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_go_r <= 1'b0;
    end else if (state_r == PROC_DECODE) begin
      cmd_go_r <= cmd_go_nxt;
    end else if (exec) begin
      cmd_go_r <= 1'b0;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Execute: read data and response
  // ------------------------------------------------------------------------------------------

  always_comb begin
    rd_value = '0;
    unique case (sel_r)
      SEL_ID:               rd_value = ITA_ID_VALUE;
      SEL_VERSION:          rd_value = ITA_VERSION_VALUE;
      SEL_CFG_PORTS:        rd_value = CFG_PORTS_VALUE;
      SEL_CFG_BUFFER:       rd_value = CFG_BUFFER_VALUE;
      SEL_CFG_MAC:          rd_value = CFG_MAC_VALUE;
      SEL_CFG_ROUTES:       rd_value = CFG_ROUTES_VALUE;
      SEL_CFG_TABLES:       rd_value = CFG_TABLES_VALUE;
      SEL_CFG_CAPTURE:      rd_value = CFG_CAPTURE_VALUE;
      SEL_SCRATCH:          rd_value = scratch_r;
      SEL_IRQ_STATUS:       rd_value = DW'(irq_raw_r & irq_enable_r);
      SEL_IRQ_ENABLE:       rd_value = DW'(irq_enable_r);
      SEL_IRQ_RAW:          rd_value = DW'(irq_raw_r);
      SEL_MISS_POLICY:      rd_value = DW'(miss_policy_r);
      SEL_ADM:              rd_value = adm_rdata;
      SEL_FREE_CELLS:       rd_value = DW'(free_cells_r);
      SEL_PORT_CTRL: begin
        rd_value[PORT_CTRL_ENABLE_BIT]    = port_sel_cfg_r.enable;
        rd_value[PORT_CTRL_LEARN_BIT]     = port_sel_cfg_r.learn_enable;
        rd_value[PORT_CTRL_MOVE_TRAP_BIT] = port_sel_cfg_r.move_trap;
      end
      SEL_PORT_VLAN:        rd_value = DW'(port_sel_cfg_r.default_vid);
      SEL_PORT_LEARN_LIMIT: begin
        rd_value[LEARN_COUNT_W-1:0]               = port_sel_cfg_r.learn_limit;
        rd_value[PORT_LEARNED_LSB+:LEARN_COUNT_W] = port_sel_learned_r;
      end
      SEL_AGE_CTRL:         rd_value[AGE_CTRL_ENABLE_BIT] = age_cfg_r.enable;
      SEL_AGE_TIME:         rd_value = DW'(age_cfg_r.time_units);
      SEL_AGE_STATUS:       rd_value[AGE_STATUS_BUSY_BIT] = i_learn_stats.age_busy;
      SEL_LEARN_EVT:        rd_value = DW'(i_learn_stats.events[{port_r[1], word_r}]);
      SEL_TBL_CMD: begin
        rd_value[TBL_CMD_TABLE_LSB+:TABLE_W] = tbl_table_r;
        rd_value[TBL_CMD_OP_LSB+:OP_W]       = tbl_op_r;
      end
      SEL_TBL_INDEX:        rd_value = DW'(tbl_index_r);
      SEL_TBL_WDATA:        rd_value = tbl_wdata_r[word_r];
      SEL_TBL_RDATA:        rd_value = i_eng_rdata[DW*word_r+:DW];
      SEL_TBL_STATUS: begin
        rd_value[TBL_STATUS_BUSY_BIT]                          = i_eng_busy;
        rd_value[TBL_STATUS_DONE_BIT]                          = i_eng_done;
        rd_value[TBL_STATUS_CODE_LSB+:$bits(ita_tbl_status_e)] = i_eng_status;
      end
      SEL_TBL_RESULT_INDEX: rd_value = DW'(i_eng_result_index);
      SEL_SCHED:            rd_value = sched_word(sched_cfg_r, word_r);
      SEL_L3:               rd_value = l3_rdata;
      SEL_QM:               rd_value = qm_rdata;
      SEL_SNAP_CTRL: begin
        rd_value[SNAP_CLEAR_BIT] = snap_clear_r;
        rd_value[SNAP_BUSY_BIT]  = snap_busy_r;
      end
      default:              rd_value = '0;
    endcase
  end

  always_comb begin
    own_rsp_nxt.write = req_r.write;
    own_rsp_nxt.tag = req_r.tag;
    own_rsp_nxt.slverr = (sel_r == SEL_NONE) || ((sel_r == SEL_L3) && !l3_mapped)
                      || ((sel_r == SEL_QM) && !qm_mapped) || go_ignored;
    own_rsp_nxt.rdata = (req_r.write || own_rsp_nxt.slverr) ? '0 : rd_value;
  end

  always_ff @(posedge i_clk) begin
    if (exec) own_rsp_r <= own_rsp_nxt;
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
      .o_l3_cfg    (o_l3_cfg),
      .i_ready     (i_l3_ready)
  );

  // ------------------------------------------------------------------------------------------
  // Response register: the engine's held TBL_CMD response first, then this block's
  // ------------------------------------------------------------------------------------------

  assign rsp_free        = !rsp_valid_r || i_rsp_ready;
  assign load_eng_rsp    = rsp_free && i_eng_rsp_valid;
  assign load_own_rsp    = rsp_free && !i_eng_rsp_valid && (state_r == PROC_RESP);
  assign o_eng_rsp_ready = load_eng_rsp;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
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
  // Write data mask of the access
  // ------------------------------------------------------------------------------------------

  always_comb begin
    for (int unsigned lane = 0; lane < AXIL_STRB_W; lane++) begin
      wmask[8*lane+:8] = {8{req_r.wstrb[lane]}};
    end
  end

  // ------------------------------------------------------------------------------------------
  // SCRATCH, MISS_POLICY
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scratch_r     <= '0;
      miss_policy_r <= 2'(MISS_TRAP);
    end else if (exec_write) begin
      if (sel_r == SEL_SCRATCH) scratch_r <= strobe_merge(scratch_r, req_r.wdata, req_r.wstrb);
      if (sel_r == SEL_MISS_POLICY) begin
        miss_policy_r <= 2'(strobe_merge(DW'(miss_policy_r), req_r.wdata, req_r.wstrb));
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
  // Per-port configuration: PORT_CTRL, PORT_VLAN and writes of the TBL_PORT_CFG table
  // ------------------------------------------------------------------------------------------

  always_comb begin
    logic             [   DW-1:0] ctrl_image;
    logic             [   DW-1:0] ctrl_merged;
    logic             [VID_W-1:0] vlan_merged;
    ita_learn_count_t             limit_merged;
    port_cfg_nxt = port_cfg_r;
    ctrl_image = '0;
    ctrl_image[PORT_CTRL_ENABLE_BIT] = port_sel_cfg_r.enable;
    ctrl_image[PORT_CTRL_LEARN_BIT] = port_sel_cfg_r.learn_enable;
    ctrl_image[PORT_CTRL_MOVE_TRAP_BIT] = port_sel_cfg_r.move_trap;
    ctrl_merged = strobe_merge(ctrl_image, req_r.wdata, req_r.wstrb);
    limit_merged =
        LEARN_COUNT_W'(strobe_merge(DW'(port_sel_cfg_r.learn_limit), req_r.wdata, req_r.wstrb));
    vlan_merged = VID_W'(strobe_merge(DW'(port_sel_cfg_r.default_vid), req_r.wdata, req_r.wstrb));
    for (int unsigned port = 0; port < NA; port++) begin
      if (exec_write && (32'(port_r) == port)) begin
        if (sel_r == SEL_PORT_CTRL) begin
          port_cfg_nxt[port].enable       = ctrl_merged[PORT_CTRL_ENABLE_BIT];
          port_cfg_nxt[port].learn_enable = ctrl_merged[PORT_CTRL_LEARN_BIT];
          port_cfg_nxt[port].move_trap    = ctrl_merged[PORT_CTRL_MOVE_TRAP_BIT];
        end
        if (sel_r == SEL_PORT_VLAN) begin
          port_cfg_nxt[port].default_vid = vlan_merged;
        end
        if (sel_r == SEL_PORT_LEARN_LIMIT) begin
          port_cfg_nxt[port].learn_limit = limit_merged;
        end
      end
      // A started TBL_PORT_CFG write (the index was range-checked at decode).
      if (cmd_go_r && exec && !go_ignored && tbl_local_write_r
          && (tbl_index_r == TBL_INDEX_W'(port))) begin
        port_cfg_nxt[port] = ita_port_cfg_t'(tbl_wdata_r[0][PCFG_W-1:0]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned port = 0; port < NA; port++) begin
        port_cfg_r[port].enable       <= PORT_ENABLE_RESET;
        port_cfg_r[port].learn_enable <= PORT_LEARN_RESET;
        port_cfg_r[port].default_vid  <= PORT_VID_RESET;
        port_cfg_r[port].move_trap    <= PORT_MOVE_TRAP_RESET;
        port_cfg_r[port].learn_limit  <= PORT_LEARN_LIMIT_RESET;
      end
    end else begin
      port_cfg_r <= port_cfg_nxt;
    end
  end

  assign o_port_cfg = port_cfg_r;

  // ------------------------------------------------------------------------------------------
  // Learning and aging: AGE_CTRL, AGE_TIME (the counters are the exact-match engine's)
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_cfg_r.enable     <= 1'b0;
      age_cfg_r.time_units <= AGE_TIME_RESET;
    end else if (exec_write) begin
      if ((sel_r == SEL_AGE_CTRL) && req_r.wstrb[AGE_CTRL_ENABLE_BIT/8]) begin
        age_cfg_r.enable <= req_r.wdata[AGE_CTRL_ENABLE_BIT];
      end
      if (sel_r == SEL_AGE_TIME) begin
        age_cfg_r.time_units <= strobe_merge(age_cfg_r.time_units, req_r.wdata, req_r.wstrb);
      end
    end
  end

  assign o_age_cfg = age_cfg_r;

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
        '(strobe_merge(sched_word(sched_cfg_r, word_r), req_r.wdata, req_r.wstrb));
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
  // Table-access registers and the engine start
  // ------------------------------------------------------------------------------------------

  // A TBL_CMD write with go while the engine is busy is ignored as a whole; a local read
  // returns the configuration, a local write or an error zero data.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tbl_table_r <= TBL_PORT_CFG;
      tbl_op_r    <= TBL_OP_READ;
      tbl_index_r <= '0;
      tbl_wdata_r <= '0;
    end else if (exec_write) begin
      if ((sel_r == SEL_TBL_CMD) && !(cmd_go_r && i_eng_busy)) begin
        tbl_table_r <= cmd_table_r;
        tbl_op_r    <= cmd_op_r;
      end
      if (sel_r == SEL_TBL_INDEX) begin
        tbl_index_r <= TBL_INDEX_W'(strobe_merge(DW'(tbl_index_r), req_r.wdata, req_r.wstrb));
      end
      if (sel_r == SEL_TBL_WDATA) begin
        tbl_wdata_r[word_r] <= strobe_merge(tbl_wdata_r[word_r], req_r.wdata, req_r.wstrb);
      end
    end
  end

  assign o_eng_start        = cmd_go_r && exec && !go_ignored;
  assign o_eng_tag          = req_r.tag;
  assign o_eng_local        = tbl_local_r;
  assign o_eng_local_status = tbl_local_status_r;
  assign o_eng_local_rdata  = tbl_local_rdata_r;

  always_comb begin
    o_eng_req          = '0;
    o_eng_req.table_id = cmd_table_r;
    o_eng_req.op       = cmd_op_r;
    o_eng_req.index    = tbl_index_r;
    o_eng_req.wdata    = tbl_wdata_r;
  end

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
  // Interrupts: raw status set by events, cleared by writing 1 to IRQ_STATUS
  // ------------------------------------------------------------------------------------------

  // Only the valid bit and the reason of a drop event select an interrupt source.
  logic unused_evt;
  assign unused_evt = ^{i_evt_idrop.port, i_evt_idrop.qid, i_evt_idrop.has_qid,
                        i_evt_idrop.bytes, i_evt_drop.port, i_evt_drop.qid,
                        i_evt_drop.has_qid, i_evt_drop.bytes};

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_TBL_TIMEOUT] = i_eng_timeout;
    irq_set[IRQ_INSERT_FAIL] = i_insert_fail;
    irq_set[IRQ_INGRESS_OVF] = i_evt_idrop.valid && (i_evt_idrop.reason == DROP_INGRESS_OVERFLOW);
    irq_set[IRQ_BUFFER_EXH] = i_evt_drop.valid
                           && (i_evt_drop.reason inside {DROP_BUFFER_FULL, DROP_ABORT_EXHAUSTED});
    irq_set[IRQ_SNAP_DONE] = i_snap_done;
    irq_set[IRQ_LEARN_LOST] = i_learn_lost;
    irq_set[IRQ_QUEUE_FLUSH] = i_flush_done;
  end

  // A clear and a new event of one bit in the same cycle leave the bit set.
  always_comb begin
    irq_clear = '0;
    if (exec_write && (sel_r == SEL_IRQ_STATUS)) irq_clear = IRQ_W'(req_r.wdata & wmask);
    irq_raw_nxt = (irq_raw_r & ~irq_clear) | irq_set;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_raw_r    <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_raw_r <= irq_raw_nxt;
      irq_r     <= |(irq_raw_r & irq_enable_r);
      if (exec_write && (sel_r == SEL_IRQ_ENABLE)) begin
        irq_enable_r <= IRQ_W'(strobe_merge(DW'(irq_enable_r), req_r.wdata, req_r.wstrb)) &
            IRQ_IMPL;
      end
    end
  end

  assign o_irq = irq_r;

  // ------------------------------------------------------------------------------------------
  // Counter snapshot: go while idle starts one; busy until the counter engine reports done
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_clear_r <= 1'b0;
      snap_busy_r  <= 1'b0;
      snap_go_r    <= 1'b0;
    end else begin
      snap_go_r <= snap_start;
      if (exec_write && (sel_r == SEL_SNAP_CTRL) && req_r.wstrb[SNAP_CLEAR_BIT/8]) begin
        snap_clear_r <= req_r.wdata[SNAP_CLEAR_BIT];
      end
      if (snap_start) begin
        snap_busy_r <= 1'b1;
      end else if (i_snap_done) begin
        snap_busy_r <= 1'b0;
      end
    end
  end

  assign o_snap_go    = snap_go_r;
  assign o_snap_clear = snap_clear_r;

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------

  if (NA > (1 << PORT_IDX_W)) begin : g_check_ports
    $error("%m: %0d ports do not fit the per-port register range", NA);
  end
  if (PCFG_W > DW) begin : g_check_port_cfg
    $error("%m: ita_port_cfg_t (%0d bits) does not fit TBL_WDATA0", PCFG_W);
  end

`ifndef SYNTHESIS
  property p_rsp_hold;
    @(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
        o_rsp
    );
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

  property p_snap_done_when_busy;
    @(posedge i_clk) disable iff (!i_rst_n) i_snap_done |-> snap_busy_r;
  endproperty
  a_snap_done_when_busy :
  assert property (p_snap_done_when_busy)
  else $error("%m: snapshot done without a snapshot in progress");

  property p_eng_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) o_eng_start |-> !i_eng_busy;
  endproperty
  a_eng_start_idle :
  assert property (p_eng_start_idle)
  else $error("%m: table access started while the engine is busy");
`endif

endmodule
