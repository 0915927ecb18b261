// ita_ctrl_tb: unit testbench of the control unit (ita_ctrl), written from the interfaces
// chapter ("Clocks and resets", "Table access", "Configuration", "Register and table-access
// layouts"), the register reference and the control unit chapter. Control clock 200 MHz, core
// clock 625 MHz with an unrelated phase. An AXI4-Lite master of its own issues AW and W in any
// order or in one cycle, AR alongside a write, and holds BREADY or RREADY low at random (BREADY
// also until the read data has arrived, RREADY until the write response has arrived). A table
// responder in the core clock answers TBL_MAC (a small MAC table model) and TBL_COUNTER with
// random latency and never answers SILENT_TABLE. Expected values come from the register model
// of this bench and from the responder, never from the design.
// Phases: reset values, access types and byte strobes of every register, unmapped addresses,
// FREE_CELLS, the configuration outputs, local and bus table accesses, the table timeout,
// a write and a read in flight at once, interrupts, the snapshot handshake, a core clock stopped
// during an access, a go while busy (slow core clock), a core reset during an access.
// A cycle watchdog fails the test when an outstanding access gets no response.
// Configuration: parameter CONFIG_SEL (0 Edge-switch, 1 Lab-min). Plusargs: +SEED=<n> (else
// +verilator+seed+<n>), +test_name=<name> (the verdict line: PASS <name> / FAIL <name>: ...).
module ita_ctrl_tb #(
    parameter int unsigned CONFIG_SEL = 0
);
  import ita_pkg::*;

  localparam ita_cfg_t CFG = ita_cfg_get(ita_config_e'(CONFIG_SEL));
  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned NA = NP + 1;
  localparam int unsigned NUM_CELLS = CFG.buffer_bytes / 64;
  localparam int unsigned MAC_PLACES = CFG.mac_entries + CFG.mac_cam_entries;
  localparam int unsigned TBL_TIMEOUT = 4096;  // core cycles, register reference
  localparam int unsigned CTRL_TIMEOUT = 8192;  // control cycles, control unit chapter
  localparam int unsigned CTRL_HALF_PS = 2500;  // 200 MHz
  localparam int unsigned CORE_HALF_PS = 800;  // 625 MHz
  localparam int unsigned CORE_PHASE_PS = 1237;
  localparam int unsigned WATCHDOG_CYCLES = CTRL_TIMEOUT + 2000;
  localparam int unsigned MODEL_MAC_CAP = 6;  // places the responder's INSERT may use
  localparam ita_table_e SILENT_TABLE = TBL_NEXTHOP;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // Register addresses (interfaces chapter, "Register and table-access layouts").
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_VERSION = 16'h0004;
  localparam logic [15:0] A_CFG_PORTS = 16'h0008;
  localparam logic [15:0] A_CFG_BUFFER = 16'h000C;
  localparam logic [15:0] A_CFG_MAC = 16'h0010;
  localparam logic [15:0] A_CFG_ROUTES = 16'h0014;
  localparam logic [15:0] A_CFG_TABLES = 16'h0018;
  localparam logic [15:0] A_CFG_CAPTURE = 16'h001C;
  localparam logic [15:0] A_SCRATCH = 16'h0020;
  localparam logic [15:0] A_IRQ_STATUS = 16'h0100;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0104;
  localparam logic [15:0] A_IRQ_RAW = 16'h0108;
  localparam logic [15:0] A_MISS_POLICY = 16'h0200;
  localparam logic [15:0] A_FREE_CELLS = 16'h0204;
  localparam logic [15:0] A_PORT_CELL_LIMIT = 16'h0208;
  localparam logic [15:0] A_AGE_CTRL = 16'h0300;
  localparam logic [15:0] A_AGE_TIME = 16'h0304;
  localparam logic [15:0] A_AGE_STATUS = 16'h0308;
  localparam logic [15:0] A_LEARN_NEW = 16'h0310;  // first of eight event counters
  localparam logic [15:0] A_AGE_SWEEPS = 16'h032C;  // last of them
  localparam logic [15:0] A_PORT_BASE = 16'h0400;
  localparam logic [15:0] A_TBL_CMD = 16'h0800;
  localparam logic [15:0] A_TBL_INDEX = 16'h0804;
  localparam logic [15:0] A_TBL_WDATA0 = 16'h0810;
  localparam logic [15:0] A_TBL_RDATA0 = 16'h0820;
  localparam logic [15:0] A_TBL_STATUS = 16'h0830;
  localparam logic [15:0] A_TBL_RESULT_INDEX = 16'h0834;
  localparam logic [15:0] A_SNAP_CTRL = 16'h0900;
  localparam logic [31:0] ID_VALUE = 32'h4954_4153;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam int unsigned IRQ_TIMEOUT = 0;
  localparam int unsigned IRQ_INSERT_FAIL = 1;
  localparam int unsigned IRQ_INGRESS_OVERFLOW = 2;
  localparam int unsigned IRQ_BUFFER_EXHAUSTED = 3;
  localparam int unsigned IRQ_SNAP_DONE = 4;
  localparam int unsigned IRQ_LEARN_LOST = 5;
  // The interrupt bits of the register reference (bits 6 to 9 are not defined).
  localparam logic [10:0] IRQ_BITS = 11'b100_0011_1111;

  import "DPI-C" function void ita_tb_exit(int code);

  string                           test_name = "ita_ctrl_tb";

  // ------------------------------------------------------------------------------------------
  // Clocks, resets, DUT
  // ------------------------------------------------------------------------------------------

  logic                            ctrl_clk;
  logic                            core_clk;
  logic                            ctrl_rst_n;
  logic                            core_rst_n;
  bit                              core_run;
  int unsigned                     core_half_ps;

  logic             [        15:0] awaddr;
  logic             [         2:0] awprot;
  logic                            awvalid;
  logic                            awready;
  logic             [        31:0] wdata;
  logic             [         3:0] wstrb;
  logic                            wvalid;
  logic                            wready;
  logic             [         1:0] bresp;
  logic                            bvalid;
  logic                            bready;
  logic             [        15:0] araddr;
  logic             [         2:0] arprot;
  logic                            arvalid;
  logic                            arready;
  logic             [        31:0] rdata;
  logic             [         1:0] rresp;
  logic                            rvalid;
  logic                            rready;
  logic                            irq;
  ita_tbl_req_t                    tbl_req;
  ita_tbl_rsp_t                    tbl_rsp;
  ita_port_cfg_t    [      NA-1:0] port_cfg;
  ita_miss_policy_e                miss_policy;
  ita_adm_cfg_t                    adm_cfg;
  logic             [CELL_PTR_W:0] port_cell_limit;  // ADM_GLOBAL_LIMIT at the former address
  logic             [CELL_PTR_W:0] free_cells;
  logic                            insert_fail;
  ita_stat_evt_t                   evt_idrop;
  ita_stat_evt_t                   evt_drop;
  logic                            snap_go;
  logic                            snap_clear;
  logic                            snap_done;
  ita_age_cfg_t                    age_cfg;
  ita_learn_stats_t                learn_stats;  // random constant values, read back
  logic                            learn_lost;

  initial begin
    ctrl_clk = 1'b0;
    forever #(CTRL_HALF_PS) ctrl_clk = !ctrl_clk;
  end

  // The core clock stops low when core_run is cleared; core_half_ps may change at run time.
  initial begin
    core_clk = 1'b0;
    #(CORE_PHASE_PS);
    forever begin
      #(core_half_ps);
      if (core_run || core_clk) core_clk = !core_clk;
    end
  end

  ita_ctrl #(
      .CFG(CFG)
  ) dut (
      .i_ctrl_clk    (ctrl_clk),
      .i_ctrl_rst_n  (ctrl_rst_n),
      .i_core_clk    (core_clk),
      .i_core_rst_n  (core_rst_n),
      .i_axil_awaddr (awaddr),
      .i_axil_awprot (awprot),
      .i_axil_awvalid(awvalid),
      .o_axil_awready(awready),
      .i_axil_wdata  (wdata),
      .i_axil_wstrb  (wstrb),
      .i_axil_wvalid (wvalid),
      .o_axil_wready (wready),
      .o_axil_bresp  (bresp),
      .o_axil_bvalid (bvalid),
      .i_axil_bready (bready),
      .i_axil_araddr (araddr),
      .i_axil_arprot (arprot),
      .i_axil_arvalid(arvalid),
      .o_axil_arready(arready),
      .o_axil_rdata  (rdata),
      .o_axil_rresp  (rresp),
      .o_axil_rvalid (rvalid),
      .i_axil_rready (rready),
      .o_irq         (irq),
      .o_tbl_req     (tbl_req),
      .i_tbl_rsp     (tbl_rsp),
      .o_port_cfg    (port_cfg),
      .o_miss_policy (miss_policy),
      .o_adm_cfg     (adm_cfg),
      .i_adm_used    ('0),
      .i_adm_cpu_used('0),
      .i_free_cells  (free_cells),
      .o_q_stop      (),
      .o_flush_go    (),
      .o_flush_qid   (),
      .i_flush_busy  (1'b0),
      .i_flush_done  (1'b0),
      .i_flush_reject(1'b0),
      .i_flush_pkts  (16'd0),
      .o_age_cfg     (age_cfg),
      .i_learn_stats (learn_stats),
      .i_learn_lost  (learn_lost),
      .i_insert_fail (insert_fail),
      .i_evt_idrop   (evt_idrop),
      .i_evt_drop    (evt_drop),
      .o_snap_go     (snap_go),
      .o_snap_clear  (snap_clear),
      .i_snap_done   (snap_done)
  );

  int errors = 0;
  function automatic void fail(string msg);
    errors++;
    if (errors <= 40) $display("ERROR %0t: %s", $time, msg);
  endfunction

  task automatic finish_fail(string msg);
    $display("ERROR %0t: %s", $time, msg);
    $display("FAIL %s: %s (%0d errors before)", test_name, msg, errors);
    ita_tb_exit(1);
  endtask

  longint unsigned ctrl_cyc = 0;
  longint unsigned core_cyc = 0;
  always @(posedge ctrl_clk) ctrl_cyc <= ctrl_cyc + 1;
  always @(posedge core_clk) core_cyc <= core_cyc + 1;

  // ------------------------------------------------------------------------------------------
  // AXI4-Lite handshake counters, protocol assertions and the cycle watchdog
  // ------------------------------------------------------------------------------------------

  int unsigned n_aw = 0;
  int unsigned n_w = 0;
  int unsigned n_b = 0;
  int unsigned n_ar = 0;
  int unsigned n_r = 0;
  int unsigned idle_cycles = 0;

  always @(posedge ctrl_clk) begin
    if (!ctrl_rst_n) begin
      n_aw        <= 0;
      n_w         <= 0;
      n_b         <= 0;
      n_ar        <= 0;
      n_r         <= 0;
      idle_cycles <= 0;
    end else begin
      if (awvalid && awready) n_aw <= n_aw + 1;
      if (wvalid && wready) n_w <= n_w + 1;
      if (bvalid && bready) n_b <= n_b + 1;
      if (arvalid && arready) n_ar <= n_ar + 1;
      if (rvalid && rready) n_r <= n_r + 1;
      if ((bvalid && bready) || (rvalid && rready) || (n_aw == n_b && n_w == n_b && n_ar == n_r))
        idle_cycles <= 0;
      else idle_cycles <= idle_cycles + 1;
    end
  end

  always @(posedge ctrl_clk) begin
    if (idle_cycles > WATCHDOG_CYCLES)
      finish_fail($sformatf(
                  "watchdog: no AXI response for %0d control cycles (deadlock)", idle_cycles));
  end

  property p_hold_addr(logic valid, logic ready, logic [15:0] payload);
    @(posedge ctrl_clk) disable iff (!ctrl_rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty
  a_aw_hold :
  assert property (p_hold_addr(awvalid, awready, awaddr))
  else fail("AW: valid or address changed while stalled");
  a_ar_hold :
  assert property (p_hold_addr(arvalid, arready, araddr))
  else fail("AR: valid or address changed while stalled");
  a_w_hold :
  assert property (@(posedge ctrl_clk) disable iff (!ctrl_rst_n)
      wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ))
  else fail("W: valid or data changed while stalled");
  a_b_hold :
  assert property (@(posedge ctrl_clk) disable iff (!ctrl_rst_n)
      bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else fail("B: valid or response changed while stalled");
  a_r_hold :
  assert property (@(posedge ctrl_clk) disable iff (!ctrl_rst_n)
      rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ))
  else fail("R: valid, data or response changed while stalled");
  a_b_after_aw_w :
  assert property (@(posedge ctrl_clk) disable iff (!ctrl_rst_n)
      bvalid |-> (n_aw > n_b) && (n_w > n_b))
  else fail("B: write response without its address and data");
  a_r_after_ar :
  assert property (@(posedge ctrl_clk) disable iff (!ctrl_rst_n) rvalid |-> n_ar > n_r)
  else fail("R: read response without its address");
  a_bresp_code :
  assert property (@(posedge ctrl_clk) disable iff (!ctrl_rst_n)
      bvalid |-> bresp inside {OKAY, SLVERR})
  else fail("B: response code neither OKAY nor SLVERR");
  a_rresp_code :
  assert property (@(posedge ctrl_clk) disable iff (!ctrl_rst_n)
      rvalid |-> rresp inside {OKAY, SLVERR})
  else fail("R: response code neither OKAY nor SLVERR");
  a_slave_known :
  assert property (@(posedge ctrl_clk) disable iff (!ctrl_rst_n) !$isunknown(
      {awready, wready, arready, bvalid, rvalid, irq}
  ))
  else fail("AXI ready/valid or o_irq unknown out of reset");
  a_rdata_known :
  assert property (@(posedge ctrl_clk) disable iff (!ctrl_rst_n) rvalid |-> !$isunknown(rdata))
  else fail("R: read data unknown");
  a_tbl_req_known :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !$isunknown(tbl_req.valid))
  else fail("table request valid unknown out of reset");

  // ------------------------------------------------------------------------------------------
  // AXI4-Lite master: every signal is driven after a falling edge of the control clock and
  // ready/valid are looked at 1 ps later, so a handshake seen there happens at the next rising
  // edge.
  // ------------------------------------------------------------------------------------------

  // Knobs of the next write and read (one write and one read may run at once).
  int unsigned     k_aw_delay = 0;  // falling edges before AWVALID
  int unsigned     k_w_delay = 0;  // falling edges before WVALID
  int unsigned     k_ar_delay = 0;
  int unsigned     k_bready_pct = 100;  // chance of BREADY high in a cycle
  int unsigned     k_rready_pct = 100;
  bit              k_b_wait_read = 1'b0;  // hold BREADY low until the read data has arrived
  bit              k_r_wait_write = 1'b0;  // hold RREADY low until the write response has arrived
  bit              k_ar_after_bvalid = 1'b0;  // issue AR only once BVALID is up
  bit              k_wr_after_rvalid = 1'b0;  // issue AW and W only once RVALID is up
  bit              read_done_flag = 1'b0;
  bit              write_done_flag = 1'b0;
  // Results of the last write and read.
  longint unsigned last_b_valid_time = 0;  // $time at which BVALID was first seen
  longint unsigned last_b_cycles = 0;  // control cycles from the later of AW/W to BVALID
  longint unsigned last_r_cycles = 0;  // control cycles from AR to RVALID

  task automatic send_aw(input logic [15:0] addr, output longint unsigned hs_cyc);
    repeat (k_aw_delay) @(negedge ctrl_clk);
    while (k_wr_after_rvalid && !rvalid) @(negedge ctrl_clk);
    awaddr  = addr;
    awprot  = 3'($urandom);
    awvalid = 1'b1;
    #1;
    while (!awready) begin
      @(negedge ctrl_clk);
      #1;
    end
    hs_cyc = ctrl_cyc;
    @(negedge ctrl_clk);
    awvalid = 1'b0;
    awaddr  = 16'($urandom);
  endtask

  task automatic send_w(input logic [31:0] data, input logic [3:0] strb,
                        output longint unsigned hs_cyc);
    repeat (k_w_delay) @(negedge ctrl_clk);
    while (k_wr_after_rvalid && !rvalid) @(negedge ctrl_clk);
    wdata  = data;
    wstrb  = strb;
    wvalid = 1'b1;
    #1;
    while (!wready) begin
      @(negedge ctrl_clk);
      #1;
    end
    hs_cyc = ctrl_cyc;
    @(negedge ctrl_clk);
    wvalid = 1'b0;
    wdata  = $urandom;
  endtask

  // One write; it ends just after a falling edge of the control clock.
  task automatic axi_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp);
    longint unsigned aw_cyc;
    longint unsigned w_cyc;
    longint unsigned start_cyc;
    bit              seen;
    bit              hold_for_read;
    int unsigned     pct;
    // Every signal changes just after a falling edge (the caller may come at any time).
    @(negedge ctrl_clk);
    hold_for_read   = k_b_wait_read;
    pct             = k_bready_pct;
    write_done_flag = 1'b0;
    start_cyc       = ctrl_cyc;
    bready          = (!hold_for_read && $urandom_range(99) < pct);
    fork
      send_aw(addr, aw_cyc);
      send_w(data, strb, w_cyc);
    join
    seen = 1'b0;
    // Now just after a falling edge: offer BREADY per the knobs until the handshake.
    forever begin
      #1;
      if (bvalid && !seen) begin
        seen              = 1'b1;
        last_b_valid_time = $time;
        last_b_cycles     = ctrl_cyc - ((aw_cyc > w_cyc) ? aw_cyc : w_cyc);
      end
      if (bvalid && bready) break;
      if (ctrl_cyc - start_cyc > 4 * WATCHDOG_CYCLES) finish_fail("write task hangs");
      @(negedge ctrl_clk);
      bready = (!(hold_for_read && !read_done_flag) && $urandom_range(99) < pct);
    end
    resp            = bresp;
    write_done_flag = 1'b1;
    @(negedge ctrl_clk);
    bready = ($urandom_range(99) < 50);
  endtask

  task automatic axi_read(input logic [15:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    longint unsigned ar_cyc;
    longint unsigned start_cyc;
    bit              seen;
    bit              hold_for_write;
    int unsigned     pct;
    @(negedge ctrl_clk);
    hold_for_write = k_r_wait_write;
    pct            = k_rready_pct;
    read_done_flag = 1'b0;
    start_cyc      = ctrl_cyc;
    rready         = (!hold_for_write && $urandom_range(99) < pct);
    repeat (k_ar_delay) @(negedge ctrl_clk);
    while (k_ar_after_bvalid && !bvalid) @(negedge ctrl_clk);
    araddr  = addr;
    arprot  = 3'($urandom);
    arvalid = 1'b1;
    #1;
    while (!arready) begin
      @(negedge ctrl_clk);
      #1;
    end
    ar_cyc = ctrl_cyc;
    @(negedge ctrl_clk);
    arvalid = 1'b0;
    araddr  = 16'($urandom);
    rready  = (!(hold_for_write && !write_done_flag) && $urandom_range(99) < pct);
    seen    = 1'b0;
    forever begin
      #1;
      if (rvalid && !seen) begin
        seen          = 1'b1;
        last_r_cycles = ctrl_cyc - ar_cyc;
      end
      if (rvalid && rready) break;
      if (ctrl_cyc - start_cyc > 4 * WATCHDOG_CYCLES) finish_fail("read task hangs");
      @(negedge ctrl_clk);
      rready = (!(hold_for_write && !write_done_flag) && $urandom_range(99) < pct);
    end
    data           = rdata;
    resp           = rresp;
    read_done_flag = 1'b1;
    @(negedge ctrl_clk);
    rready = ($urandom_range(99) < 50);
  endtask

  // Random knobs for one access of each direction (no holds that wait for each other).
  task automatic random_knobs();
    k_aw_delay        = ($urandom_range(3) == 0) ? $urandom_range(6) : 0;
    k_w_delay         = ($urandom_range(3) == 0) ? $urandom_range(6) : 0;
    k_ar_delay        = $urandom_range(2);
    k_bready_pct      = ($urandom_range(1) == 0) ? 100 : 10 + $urandom_range(80);
    k_rready_pct      = ($urandom_range(1) == 0) ? 100 : 10 + $urandom_range(80);
    k_b_wait_read     = 1'b0;
    k_r_wait_write    = 1'b0;
    k_ar_after_bvalid = 1'b0;
    k_wr_after_rvalid = 1'b0;
  endtask

  // ------------------------------------------------------------------------------------------
  // Register model (register reference)
  // ------------------------------------------------------------------------------------------

  logic [31:0] m_scratch;
  logic [10:0] m_irq_raw;
  logic [10:0] m_irq_en;
  logic        m_move                                                                          [NA];
  logic [15:0] m_limit                                                                         [NA];
  logic        m_age_en;
  logic [31:0] m_age_time;
  logic [ 1:0] m_miss;
  logic [14:0] m_free;
  logic [14:0] m_cell_limit;
  logic        m_en                                                                            [NA];
  logic        m_learn                                                                         [NA];
  logic [11:0] m_vid                                                                           [NA];
  logic [ 4:0] m_tbl;
  logic [ 2:0] m_op;
  logic [23:0] m_index;
  logic [31:0] m_wdata                                                                         [ 4];
  logic [31:0] m_rdata                                                                         [ 4];
  bit          m_rdata_known;
  logic [ 2:0] m_status;
  bit          m_done;
  bit          m_busy;
  logic [23:0] m_result;
  bit          m_result_known;
  bit          m_snap_clear;
  bit          m_snap_busy;
  bit          m_stale_scratch;  // a write answered by the control-side timeout may land later
  logic [31:0] m_scratch_alt;

  task automatic model_reset();
    m_scratch    = '0;
    m_irq_raw    = '0;
    m_irq_en     = '0;
    m_miss       = 2'd0;
    m_cell_limit = 15'(NUM_CELLS);
    for (int p = 0; p < NA; p++) begin
      m_en[p]    = 1'b1;
      m_learn[p] = 1'b0;
      m_vid[p]   = 12'd1;
      m_move[p]  = 1'b0;
      m_limit[p] = 16'hFFFF;
    end
    m_age_en   = 1'b0;
    m_age_time = 32'd183105;
    m_tbl      = '0;
    m_op       = '0;
    m_index    = '0;
    for (int i = 0; i < 4; i++) begin
      m_wdata[i] = '0;
      m_rdata[i] = '0;
    end
    m_rdata_known   = 1'b1;
    m_status        = '0;
    m_done          = 1'b0;
    m_busy          = 1'b0;
    m_result        = '0;
    m_result_known  = 1'b1;
    m_snap_clear    = 1'b0;
    m_snap_busy     = 1'b0;
    m_stale_scratch = 1'b0;
  endtask

  function automatic bit is_port_reg(logic [15:0] w, output int unsigned p);
    p = int'(w[11:4]) - int'(A_PORT_BASE[11:4]);
    return w >= A_PORT_BASE && w < A_PORT_BASE + 16'(16 * NA) && w[3:0] inside {4'h0, 4'h4, 4'h8};
  endfunction

  // The other admission registers (queue manager chapter "Admission"); their values are not
  // modelled here.
  function automatic bit is_adm_reg(logic [15:0] w);
    if (w inside {16'h020C, 16'h0210, 16'h0214}) return 1'b1;
    if (w >= 16'h0220 && w < 16'h0220 + 16'(4 * NP)) return 1'b1;
    return w >= 16'h0240 && w < 16'h0240 + 16'(4 * CFG.queues_per_port);
  endfunction

  // The routing (0x0500 - 0x05A0), egress scheduler (0x0600 - 0x0608) and queue (0x0D00 -
  // 0x0D14) registers of the register reference; their values are not modelled here (the top-level registers test checks
  // their reset values and access types).
  function automatic bit is_unit_reg(logic [15:0] w);
    if (w >= 16'h0500 && w < 16'h0500 + 16'(8 * NA)) return 1'b1;
    if (w inside {16'h0580, 16'h0584, 16'h0590, 16'h0594, 16'h0598, 16'h059C, 16'h05A0})
      return 1'b1;
    if (w inside {16'h0600, 16'h0604, 16'h0608}) return 1'b1;
    // Queue stop and flush registers (0x0D00 - 0x0D14).
    if (w inside {16'h0D00, 16'h0D04, 16'h0D08, 16'h0D10, 16'h0D14}) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit is_mapped(logic [15:0] a);
    logic        [15:0] w;
    int unsigned        p;
    w = {a[15:2], 2'b00};
    if (w <= A_SCRATCH) return 1'b1;
    if (w inside {A_IRQ_STATUS, A_IRQ_ENABLE, A_IRQ_RAW}) return 1'b1;
    if (w inside {A_MISS_POLICY, A_FREE_CELLS, A_PORT_CELL_LIMIT}) return 1'b1;
    if (is_adm_reg(w)) return 1'b1;
    if (is_unit_reg(w)) return 1'b1;
    if (w inside {A_AGE_CTRL, A_AGE_TIME, A_AGE_STATUS}) return 1'b1;
    if (w >= A_LEARN_NEW && w <= A_AGE_SWEEPS) return 1'b1;
    if (is_port_reg(w, p)) return 1'b1;
    if (w inside {A_TBL_CMD, A_TBL_INDEX, A_TBL_STATUS, A_TBL_RESULT_INDEX, A_SNAP_CTRL})
      return 1'b1;
    if (w >= A_TBL_WDATA0 && w <= A_TBL_RDATA0 + 16'hC) return 1'b1;
    return 1'b0;
  endfunction

  // Expected read value; known = 0 where the specification leaves the value open.
  function automatic logic [31:0] exp_value(logic [15:0] a, output bit known);
    logic        [15:0] w;
    int unsigned        p;
    w     = {a[15:2], 2'b00};
    known = 1'b1;
    if (is_port_reg(w, p)) begin
      if (w[3:0] == 4'h0) return {29'd0, m_move[p], m_learn[p], m_en[p]};
      if (w[3:0] == 4'h8) return {learn_stats.learned[p], m_limit[p]};
      return {20'd0, m_vid[p]};
    end
    if (w >= A_LEARN_NEW && w <= A_AGE_SWEEPS) return learn_stats.events[(w-A_LEARN_NEW)>>2];
    if (w >= A_TBL_WDATA0 && w < A_TBL_WDATA0 + 16'h10) return m_wdata[w[3:2]];
    if (w >= A_TBL_RDATA0 && w < A_TBL_RDATA0 + 16'h10) begin
      known = m_rdata_known;
      return m_rdata[w[3:2]];
    end
    case (w)
      A_ID: return ID_VALUE;
      A_VERSION: return VERSION_VALUE;
      A_CFG_PORTS: return {16'(CFG.core_bytes * 8), 8'(CFG.queues_per_port), 8'(CFG.num_ports)};
      A_CFG_BUFFER: return CFG.buffer_bytes;
      A_CFG_MAC: return {8'(CFG.mac_cam_entries), 24'(CFG.mac_entries)};
      A_CFG_ROUTES: return {16'(CFG.ipv6_prefixes), 16'(CFG.ipv4_prefixes)};
      A_CFG_TABLES: return {16'(CFG.mcast_groups), 16'(CFG.next_hops)};
      A_CFG_CAPTURE: return CFG.capture_entries;
      A_SCRATCH: begin
        known = !m_stale_scratch;
        return m_scratch;
      end
      A_IRQ_STATUS: return {21'd0, m_irq_raw & m_irq_en};
      A_IRQ_ENABLE: return {21'd0, m_irq_en};
      A_IRQ_RAW: return {21'd0, m_irq_raw};
      A_AGE_CTRL: return {31'd0, m_age_en};
      A_AGE_TIME: return m_age_time;
      A_AGE_STATUS: return {31'd0, learn_stats.age_busy};
      A_MISS_POLICY: return {30'd0, m_miss};
      A_FREE_CELLS: return {17'd0, m_free};
      A_PORT_CELL_LIMIT: return {17'd0, m_cell_limit};
      A_TBL_CMD: return {21'd0, m_op, 3'd0, m_tbl};
      A_TBL_INDEX: return {8'd0, m_index};
      A_TBL_STATUS: return {27'd0, m_status, m_done, m_busy};
      A_TBL_RESULT_INDEX: begin
        known = m_result_known;
        return {8'd0, m_result};
      end
      A_SNAP_CTRL: return {23'd0, m_snap_busy, 6'd0, m_snap_clear, 1'b0};
      default: begin
        known = !is_adm_reg(w) && !is_unit_reg(w);
        return '0;
      end
    endcase
  endfunction

  function automatic logic [31:0] strb_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    return (old & ~strb_mask(strb)) | (data & strb_mask(strb));
  endfunction

  // Model of a write that does not start a table access or a snapshot.
  function automatic void model_write(logic [15:0] a, logic [31:0] d, logic [3:0] s);
    logic        [15:0] w;
    int unsigned        p;
    logic        [31:0] v;
    w = {a[15:2], 2'b00};
    if (is_port_reg(w, p)) begin
      if (w[3:0] == 4'h0) begin
        v          = merge({29'd0, m_move[p], m_learn[p], m_en[p]}, d, s);
        m_en[p]    = v[0];
        m_learn[p] = v[1];
        m_move[p]  = v[2];
      end else if (w[3:0] == 4'h8) begin
        v          = merge({16'd0, m_limit[p]}, d, s);
        m_limit[p] = v[15:0];
      end else begin
        v        = merge({20'd0, m_vid[p]}, d, s);
        m_vid[p] = v[11:0];
      end
      return;
    end
    if (w >= A_TBL_WDATA0 && w < A_TBL_WDATA0 + 16'h10) begin
      m_wdata[w[3:2]] = merge(m_wdata[w[3:2]], d, s);
      return;
    end
    case (w)
      A_SCRATCH: begin
        m_scratch       = merge(m_scratch, d, s);
        m_stale_scratch = 1'b0;
      end
      A_IRQ_STATUS: begin
        v         = d & strb_mask(s);
        m_irq_raw = m_irq_raw & ~v[10:0];
      end
      A_IRQ_ENABLE: begin
        v        = merge({21'd0, m_irq_en}, d, s);
        m_irq_en = v[10:0] & IRQ_BITS;
      end
      A_AGE_CTRL: begin
        v        = merge({31'd0, m_age_en}, d, s);
        m_age_en = v[0];
      end
      A_AGE_TIME: m_age_time = merge(m_age_time, d, s);
      A_MISS_POLICY: begin
        v      = merge({30'd0, m_miss}, d, s);
        m_miss = v[1:0];
      end
      A_PORT_CELL_LIMIT: begin
        v            = merge({17'd0, m_cell_limit}, d, s);
        m_cell_limit = v[14:0];
      end
      A_TBL_CMD: begin
        v     = merge({21'd0, m_op, 3'd0, m_tbl}, d, s);
        m_tbl = v[4:0];
        m_op  = v[10:8];
      end
      A_TBL_INDEX: begin
        v       = merge({8'd0, m_index}, d, s);
        m_index = v[23:0];
      end
      A_SNAP_CTRL: begin
        v            = merge({30'd0, m_snap_clear, 1'b0}, d, s);
        m_snap_clear = v[1];
      end
      default:    ;
    endcase
  endfunction

  // Configuration outputs against the model (they are registers of the core clock, written
  // before the write response leaves the core side).
  function automatic void check_outputs(string where);
    for (int p = 0; p < NA; p++) begin
      if (port_cfg[p] !== {m_limit[p], m_move[p], m_en[p], m_vid[p], m_learn[p]})
        fail($sformatf(
             "%s: o_port_cfg[%0d] = %h, expected enable %0d vid %0d learn %0d",
             where,
             p,
             port_cfg[p],
             m_en[p],
             m_vid[p],
             m_learn[p]
             ));
    end
    if (age_cfg !== {m_age_en, m_age_time})
      fail($sformatf(
           "%s: o_age_cfg = %h, expected enable %0d time %0d", where, age_cfg, m_age_en, m_age_time
           ));
    if (2'(miss_policy) !== m_miss)
      fail($sformatf("%s: o_miss_policy = %0d, expected %0d", where, miss_policy, m_miss));
    port_cell_limit = adm_cfg.global_limit;
    if (port_cell_limit !== m_cell_limit)
      fail($sformatf(
           "%s: o_port_cell_limit = %0d, expected %0d", where, port_cell_limit, m_cell_limit));
  endfunction

  // ------------------------------------------------------------------------------------------
  // Register access helpers
  // ------------------------------------------------------------------------------------------

  task automatic wr(input logic [15:0] a, input logic [31:0] d, input logic [3:0] s,
                    input logic [1:0] exp_resp, input string what);
    logic [1:0] resp;
    random_knobs();
    axi_write(a, d, s, resp);
    if (resp !== exp_resp)
      fail(
          $sformatf(
          "%s: write %04h = %08h strb %b: response %0d, expected %0d", what, a, d, s, resp, exp_resp
          ));
  endtask

  task automatic rd(input logic [15:0] a, output logic [31:0] d, output logic [1:0] resp);
    random_knobs();
    axi_read(a, d, resp);
  endtask

  // Reads a register and compares it with the model.
  task automatic rd_check(input logic [15:0] a, input string what);
    logic [31:0] d;
    logic [ 1:0] resp;
    logic [31:0] exp;
    bit          known;
    rd(a, d, resp);
    if (!is_mapped(a)) begin
      if (resp !== SLVERR || d !== '0)
        fail($sformatf(
             "%s: unmapped read %04h: response %0d data %08h, expected SLVERR, 0", what, a, resp, d
             ));
      return;
    end
    exp = exp_value(a, known);
    if (resp !== OKAY) fail($sformatf("%s: read %04h: response %0d", what, a, resp));
    else if (known && d !== exp)
      fail($sformatf("%s: read %04h = %08h, expected %08h", what, a, d, exp));
    else if (a == A_SCRATCH && m_stale_scratch) begin
      if (d !== m_scratch && d !== m_scratch_alt)
        fail($sformatf(
             "%s: SCRATCH = %08h, expected %08h or %08h", what, d, m_scratch, m_scratch_alt));
      m_scratch       = d;
      m_stale_scratch = 1'b0;
    end
  endtask

  // A write that is modelled by model_write (no go bits).
  task automatic wr_model(input logic [15:0] a, input logic [31:0] d, input logic [3:0] s,
                          input string what);
    wr(a, d, s, is_mapped(a) ? OKAY : SLVERR, what);
    if (is_mapped(a)) model_write(a, d, s);
    check_outputs(what);
  endtask

  // Every mapped address of the configuration, for sweeps.
  logic [15:0] mapped_list[$];
  function automatic void build_mapped_list();
    mapped_list.delete();
    for (int unsigned a = 0; a < 16'h0A00; a += 4)
    if (is_mapped(16'(a))) mapped_list.push_back(16'(a));
  endfunction

  task automatic check_all(input string what);
    logic [15:0] order[$];
    order = mapped_list;
    order.shuffle();
    foreach (order[i]) rd_check(order[i], what);
  endtask

  // ------------------------------------------------------------------------------------------
  // Table responder (core clock): TBL_MAC and TBL_COUNTER answered with random latency,
  // SILENT_TABLE never. Looks at the request after each falling edge of the core clock and
  // drives a response for one cycle.
  // ------------------------------------------------------------------------------------------

  logic [65:0] mac_mem[int unsigned];
  longint unsigned cnt_base = 64'h0123_4567_89AB_CDEF;
  int unsigned k_lat_min = 0;
  int unsigned k_lat_max = 30;
  ita_tbl_req_t req_log[$];  // every request seen on the bus
  ita_tbl_rsp_t last_rsp;  // last response driven
  bit rsp_pending = 1'b0;
  bit rsp_sent = 1'b0;  // the response of the last request has been driven
  longint unsigned rsp_time = 0;  // $time at which it was driven
  longint unsigned req_core_cyc = 0;  // core cycle of the last request
  longint unsigned req_time = 0;  // $time of the last request
  int unsigned n_req = 0;
  int unsigned n_rsp = 0;
  bit prev_req_valid = 1'b0;

  function automatic bit mac_key_match(logic [65:0] e, logic [127:0] key);
    return e[65] && e[63:4] == key[63:4];
  endfunction

  function automatic ita_tbl_rsp_t mac_answer(ita_tbl_req_t q);
    ita_tbl_rsp_t r;
    int unsigned  idx;
    bit           found;
    r       = '0;
    r.valid = 1'b1;
    r.tag   = q.tag;
    r.index = q.index;
    found   = 1'b0;
    idx     = 0;
    if (q.op inside {TBL_OP_INSERT, TBL_OP_DELETE, TBL_OP_SEARCH}) begin
      foreach (mac_mem[i]) begin
        if (!found && mac_key_match(mac_mem[i], q.wdata)) begin
          found = 1'b1;
          idx   = i;
        end
      end
    end
    case (q.op)
      TBL_OP_READ, TBL_OP_WRITE: begin
        if (q.index >= MAC_PLACES) r.status = TBL_ERR_RANGE;
        else if (q.op == TBL_OP_WRITE) mac_mem[q.index] = q.wdata[65:0];
        else if (mac_mem.exists(q.index)) r.rdata = {62'd0, mac_mem[q.index]};
      end
      TBL_OP_INSERT: begin
        if (!found) begin
          for (int unsigned i = 0; i < MODEL_MAC_CAP; i++) begin
            if (!found && !(mac_mem.exists(i) && mac_mem[i][65])) begin
              found = 1'b1;
              idx   = i;
            end
          end
        end
        if (found) begin
          mac_mem[idx] = {1'b1, q.wdata[64:0]};
          r.index      = 24'(idx);
        end else begin
          r.status = TBL_ERR_FULL;
          r.index  = '0;
        end
      end
      TBL_OP_DELETE, TBL_OP_SEARCH: begin
        if (!found) begin
          r.status = TBL_ERR_MISS;
          r.index  = '0;
        end else begin
          r.index = 24'(idx);
          if (q.op == TBL_OP_SEARCH) r.rdata = {62'd0, mac_mem[idx]};
          else mac_mem[idx] = '0;
        end
      end
      default: r.status = TBL_ERR_OP;
    endcase
    return r;
  endfunction

  function automatic ita_tbl_rsp_t counter_answer(ita_tbl_req_t q);
    ita_tbl_rsp_t r;
    r       = '0;
    r.valid = 1'b1;
    r.tag   = q.tag;
    r.index = q.index;
    if (q.op != TBL_OP_READ) r.status = TBL_ERR_OP;
    else if (q.index >= 24'h000C00) r.status = TBL_ERR_RANGE;
    else begin
      cnt_base = cnt_base * 64'd6364136223846793005 + 64'd1442695040888963407;
      r.rdata  = {64'd0, cnt_base ^ {40'd0, q.index}};
    end
    return r;
  endfunction

  initial begin
    ita_tbl_rsp_t pend;
    int unsigned  wait_cycles;
    pend        = '0;
    wait_cycles = 0;
    tbl_rsp     = '0;
    last_rsp    = '0;
    forever begin
      @(negedge core_clk);
      tbl_rsp = '0;
      if (!core_rst_n) begin
        // The owners are reset with the core: a pending answer is lost.
        rsp_pending    = 1'b0;
        prev_req_valid = 1'b0;
        continue;
      end
      if (rsp_pending) begin
        if (wait_cycles == 0) begin
          tbl_rsp     = pend;
          last_rsp    = pend;
          rsp_pending = 1'b0;
          rsp_sent    = 1'b1;
          rsp_time    = $time;
          n_rsp++;
        end else wait_cycles--;
      end
      if (tbl_req.valid) begin
        if (prev_req_valid) fail("table request pulse longer than one core cycle");
        if (rsp_pending) fail("table request while the previous one is unanswered");
        req_log.push_back(tbl_req);
        req_core_cyc = core_cyc;
        req_time     = $time;
        rsp_sent     = 1'b0;
        n_req++;
        if (tbl_req.table_id == TBL_MAC) begin
          pend        = mac_answer(tbl_req);
          rsp_pending = 1'b1;
        end else if (tbl_req.table_id == TBL_COUNTER) begin
          pend        = counter_answer(tbl_req);
          rsp_pending = 1'b1;
        end else if (tbl_req.table_id != SILENT_TABLE) begin
          fail($sformatf(
               "table request for table %0d, which this bench never starts", tbl_req.table_id));
        end
        wait_cycles = k_lat_min + $urandom_range(k_lat_max - k_lat_min);
      end
      prev_req_valid = tbl_req.valid;
    end
  end

  // Snapshot go monitor (core clock).
  int unsigned n_snap_go = 0;
  bit          last_snap_clear = 1'b0;
  always @(negedge core_clk) begin
    if (core_rst_n && snap_go) begin
      n_snap_go++;
      last_snap_clear = snap_clear;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Event drivers (core clock)
  // ------------------------------------------------------------------------------------------

  task automatic pulse_insert_fail();
    @(negedge core_clk);
    insert_fail = 1'b1;
    @(negedge core_clk);
    insert_fail = 1'b0;
  endtask

  task automatic pulse_evt(input bit join_drop, input ita_drop_reason_e reason);
    ita_stat_evt_t e;
    e        = '0;
    e.valid  = 1'b1;
    e.port   = ita_port_t'($urandom_range(NP));
    e.reason = reason;
    e.bytes  = ita_len_t'(60 + $urandom_range(1000));
    @(negedge core_clk);
    if (join_drop) evt_drop = e;
    else evt_idrop = e;
    @(negedge core_clk);
    evt_drop  = '0;
    evt_idrop = '0;
  endtask

  task automatic pulse_snap_done();
    @(negedge core_clk);
    snap_done = 1'b1;
    @(negedge core_clk);
    snap_done = 1'b0;
  endtask

  // o_irq follows IRQ_STATUS four to six control cycles later; checked after ten.
  task automatic check_irq(input string what);
    repeat (10) @(negedge ctrl_clk);
    if (irq !== |(m_irq_raw & m_irq_en))
      fail($sformatf(
           "%s: o_irq = %b, expected %b (raw %b enable %b)",
           what,
           irq,
           |(m_irq_raw & m_irq_en),
           m_irq_raw,
           m_irq_en
           ));
  endtask

  // ------------------------------------------------------------------------------------------
  // Table access through the registers
  // ------------------------------------------------------------------------------------------

  function automatic logic [1:0] status_resp(logic [2:0] st);
    return (st inside {TBL_OK, TBL_ERR_MISS, TBL_ERR_FULL}) ? OKAY : SLVERR;
  endfunction

  function automatic logic [31:0] cmd_word(logic [4:0] t, logic [2:0] op, bit go);
    return {go, 20'd0, op, 3'd0, t};
  endfunction

  // Loads TBL_INDEX and TBL_WDATA0..3 (in random order) and starts the access with a go write.
  // Checks the bus request, the write response, TBL_STATUS, TBL_RDATA and TBL_RESULT_INDEX.
  // exp_status < 0: the status is the responder's; else the status the caller expects.
  task automatic tbl_access(input logic [4:0] t, input logic [2:0] op, input logic [23:0] index,
                            input logic [127:0] data, input int exp_status, input string what);
    int unsigned        order      [$];
    int unsigned        n_before;
    logic         [1:0] resp;
    logic         [1:0] exp_resp;
    ita_tbl_req_t       q;
    bit                 on_bus;
    bit                 local_port;
    for (int i = 0; i < 5; i++) order.push_back(i);
    order.shuffle();
    foreach (order[i]) begin
      if (order[i] == 4) wr_model(A_TBL_INDEX, {8'($urandom), index}, 4'hF, what);
      else wr_model(A_TBL_WDATA0 + 16'(4 * order[i]), data[32*order[i]+:32], 4'hF, what);
    end
    local_port = (t == 5'(TBL_PORT_CFG));
    on_bus     = (t >= 5'd1 && t <= 5'd16 && op <= 3'd4);
    n_before   = req_log.size();
    random_knobs();
    axi_write(A_TBL_CMD, cmd_word(t, op, 1'b1) | {1'b0, 20'($urandom), 3'd0, 3'($urandom), 5'd0},
              4'hF, resp);
    m_tbl          = t;
    m_op           = op;
    m_busy         = 1'b0;
    m_done         = 1'b1;
    m_rdata_known  = 1'b1;
    m_result_known = 1'b1;
    // Expected status and data.
    if (on_bus) begin
      if (req_log.size() != n_before + 1) begin
        fail($sformatf(
             "%s: %0d bus requests for one access, expected 1", what, req_log.size() - n_before));
        m_rdata_known  = 1'b0;
        m_result_known = 1'b0;
        m_status       = 3'(exp_status);
      end else begin
        q = req_log[$];
        if (q.table_id !== ita_table_e'(t) || q.op !== ita_tbl_op_e'(op) || q.index !== index
            || q.wdata !== data)
          fail($sformatf(
               "%s: bus request table %0d op %0d index %h wdata %h, expected %0d %0d %h %h",
               what,
               q.table_id,
               q.op,
               q.index,
               q.wdata,
               t,
               op,
               index,
               data
               ));
        if (t == 5'(SILENT_TABLE)) begin
          m_status               = TBL_ERR_TIMEOUT;
          m_rdata                = '{default: '0};
          m_result               = '0;
          m_irq_raw[IRQ_TIMEOUT] = 1'b1;
          if (last_b_valid_time < req_time + 64'(TBL_TIMEOUT * 2 * CORE_HALF_PS))
            fail($sformatf(
                 "%s: timeout answered %0d ps after the request, before %0d cycles",
                 what,
                 last_b_valid_time - req_time,
                 TBL_TIMEOUT
                 ));
          if (last_b_valid_time > req_time + 64'((TBL_TIMEOUT + 200) * 2 * CORE_HALF_PS))
            fail($sformatf(
                 "%s: timeout answered %0d ps after the request, expected %0d cycles",
                 what,
                 last_b_valid_time - req_time,
                 TBL_TIMEOUT
                 ));
        end else if (!rsp_sent) begin
          fail($sformatf("%s: write response before the table answered", what));
          m_status       = TBL_OK;
          m_rdata_known  = 1'b0;
          m_result_known = 1'b0;
        end else begin
          if (rsp_time >= last_b_valid_time)
            fail($sformatf(
                 "%s: BVALID at %0d, table response at %0d", what, last_b_valid_time, rsp_time));
          m_status = last_rsp.status;
          for (int i = 0; i < 4; i++) m_rdata[i] = last_rsp.rdata[32*i+:32];
          m_result = last_rsp.index;
        end
      end
      if (exp_status >= 0 && m_status !== 3'(exp_status))
        fail($sformatf("%s: status %0d, expected %0d", what, m_status, exp_status));
    end else begin
      if (req_log.size() != n_before)
        fail($sformatf("%s: a local or undefined access appeared on the table bus", what));
      m_result_known = 1'b0;
      m_rdata_known  = 1'b0;
      if (local_port && op inside {3'(TBL_OP_READ), 3'(TBL_OP_WRITE)}) begin
        if (index >= NA) m_status = TBL_ERR_RANGE;
        else begin
          m_status       = TBL_OK;
          m_result       = index;
          m_result_known = 1'b1;
          if (op == 3'(TBL_OP_READ)) begin
            m_rdata = '{default: '0};
            m_rdata[0][30:0] = {
              m_limit[index], m_move[index], m_en[index], m_vid[index], m_learn[index]
            };
            m_rdata_known = 1'b1;
          end else begin
            m_limit[index] = data[30:15];
            m_move[index]  = data[14];
            m_en[index]    = data[13];
            m_vid[index]   = data[12:1];
            m_learn[index] = data[0];
          end
        end
      end else m_status = TBL_ERR_OP;
      if (exp_status >= 0 && m_status !== 3'(exp_status))
        fail($sformatf("%s: model status %0d, expected %0d", what, m_status, exp_status));
    end
    exp_resp = status_resp(m_status);
    if (resp !== exp_resp)
      fail($sformatf(
           "%s: go write (table %0d op %0d index %h) response %0d, expected %0d"
           , what,
           t,
           op,
           index,
           resp,
           exp_resp
           ));
    check_outputs(what);
    rd_check(A_TBL_STATUS, what);
    rd_check(A_TBL_RESULT_INDEX, what);
    for (int i = 0; i < 4; i++) rd_check(A_TBL_RDATA0 + 16'(4 * i), what);
    rd_check(A_TBL_CMD, what);
  endtask

  // ------------------------------------------------------------------------------------------
  // Resets
  // ------------------------------------------------------------------------------------------

  task automatic core_reset(input int unsigned cycles);
    @(negedge core_clk);
    core_rst_n = 1'b0;
    repeat (cycles) @(negedge core_clk);
    core_rst_n = 1'b1;
  endtask

  // ------------------------------------------------------------------------------------------
  // Phases
  // ------------------------------------------------------------------------------------------

  task automatic phase_reset_values();
    // Register reset values and the configuration outputs right after reset.
    check_outputs("reset");
    check_all("reset value");
    // Address bits 1:0 are ignored.
    for (int i = 1; i < 4; i++) rd_check(A_ID + 16'(i), "address bits 1:0");
    rd_check(A_CFG_PORTS + 16'd3, "address bits 1:0");
  endtask

  task automatic phase_access_types(input int unsigned rounds);
    logic [15:0] order[$];
    logic [31:0] d;
    logic [ 3:0] s;
    for (int unsigned r = 0; r < rounds; r++) begin
      order = mapped_list;
      order.shuffle();
      foreach (order[i]) begin
        d = $urandom;
        s = ($urandom_range(2) == 0) ? 4'($urandom) : 4'hF;
        // A go bit only where its lane is not strobed (it has no effect there).
        if (order[i] == A_TBL_CMD && s[3]) d[31] = 1'b0;
        if (order[i] == A_SNAP_CTRL && s[0]) d[0] = 1'b0;
        wr_model(order[i], d, s, $sformatf("access type %04h", order[i]));
        rd_check(order[i], $sformatf("access type %04h", order[i]));
      end
    end
    // SCRATCH byte strobes, lane by lane.
    for (int i = 0; i < 16; i++) begin
      wr_model(A_SCRATCH, $urandom, 4'(i), "SCRATCH strobes");
      rd_check(A_SCRATCH, "SCRATCH strobes");
    end
    // Every port, CPU port included: PORT_CTRL/PORT_VLAN and o_port_cfg.
    for (int p = 0; p < NA; p++) begin
      wr_model(A_PORT_BASE + 16'(16 * p), $urandom, 4'hF, "PORT_CTRL");
      wr_model(A_PORT_BASE + 16'(16 * p + 4), $urandom, 4'($urandom), "PORT_VLAN");
      rd_check(A_PORT_BASE + 16'(16 * p), "PORT_CTRL");
      rd_check(A_PORT_BASE + 16'(16 * p + 4), "PORT_VLAN");
      wr_model(A_PORT_BASE + 16'(16 * p + 8), $urandom, 4'($urandom), "PORT_LEARN_LIMIT");
      rd_check(A_PORT_BASE + 16'(16 * p + 8), "PORT_LEARN_LIMIT");
    end
    // Learning and aging: AGE_CTRL, AGE_TIME with strobes, AGE_STATUS and the event counters
    // (the engine's values, driven here).
    for (int i = 0; i < 4; i++) begin
      wr_model(A_AGE_CTRL, $urandom, 4'($urandom), "AGE_CTRL");
      rd_check(A_AGE_CTRL, "AGE_CTRL");
      wr_model(A_AGE_TIME, $urandom, 4'($urandom), "AGE_TIME");
      rd_check(A_AGE_TIME, "AGE_TIME");
    end
    rd_check(A_AGE_STATUS, "AGE_STATUS");
    for (logic [15:0] a = A_LEARN_NEW; a <= A_AGE_SWEEPS; a += 4) rd_check(a, "learn counter");
    // MISS_POLICY: every code, including the reserved one, reaches the output unchanged.
    for (int i = 0; i < 4; i++) begin
      wr_model(A_MISS_POLICY, ($urandom & ~32'h3) | 32'(i), 4'h1, "MISS_POLICY");
      rd_check(A_MISS_POLICY, "MISS_POLICY");
    end
    wr_model(A_PORT_CELL_LIMIT, $urandom, 4'hF, "PORT_CELL_LIMIT");
    rd_check(A_PORT_CELL_LIMIT, "PORT_CELL_LIMIT");
    // No write above started a table access or a snapshot.
    if (req_log.size() != 0) fail("a write without a strobed go bit started a table access");
    if (n_snap_go != 0) fail("a write without a strobed go bit started a snapshot");
  endtask

  task automatic phase_unmapped(input int unsigned samples);
    logic        [15:0] a;
    int unsigned        n;
    n = 0;
    // Random sample of the whole 16-bit space.
    while (n < samples) begin
      a = 16'($urandom);
      if ($urandom_range(3) == 0) a = 16'($urandom_range(16'h0A00));
      if (is_mapped(a)) continue;
      n++;
      rd_check(a, "unmapped");
      if ($urandom_range(1) == 0) wr_model(a, $urandom, 4'hF, "unmapped write");
    end
    // Holes of every port block and the blocks past the CPU port.
    for (int p = 0; p < 16; p++) begin
      for (int o = 0; o < 16; o += 4) begin
        a = A_PORT_BASE + 16'(16 * p + o);
        if (is_mapped(a)) continue;
        rd_check(a, "port block");
        wr_model(a, $urandom, 4'hF, "port block write");
      end
    end
    check_all("after unmapped writes");
  endtask

  task automatic phase_free_cells();
    for (int i = 0; i < 8; i++) begin
      m_free = (i == 0) ? 15'(NUM_CELLS) : (i == 1) ? 15'd0 : 15'($urandom_range(NUM_CELLS));
      @(negedge core_clk);
      free_cells = m_free;
      repeat (4) @(negedge core_clk);
      rd_check(A_FREE_CELLS, "FREE_CELLS");
      wr_model(A_FREE_CELLS, $urandom, 4'hF, "FREE_CELLS write");
      rd_check(A_FREE_CELLS, "FREE_CELLS after write");
    end
  endtask

  function automatic logic [127:0] rand128();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic logic [127:0] mac_entry(bit stat, logic [11:0] vid, logic [47:0] mac,
                                             logic [3:0] port);
    return {62'($urandom), 1'b1, stat, vid, mac, port};
  endfunction

  task automatic phase_tables();
    logic [127:0] keys[MODEL_MAC_CAP+1];
    logic [127:0] e;
    logic [ 23:0] idx;
    // Local table TBL_PORT_CFG: read and write every port, range and op errors.
    for (int p = 0; p < NA; p++) begin
      tbl_access(TBL_PORT_CFG, TBL_OP_READ, 24'(p), rand128(), TBL_OK, "PORT_CFG read");
      tbl_access(TBL_PORT_CFG, TBL_OP_WRITE, 24'(p), rand128(), TBL_OK, "PORT_CFG write");
      rd_check(A_PORT_BASE + 16'(16 * p), "PORT_CTRL after PORT_CFG write");
      rd_check(A_PORT_BASE + 16'(16 * p + 4), "PORT_VLAN after PORT_CFG write");
      tbl_access(TBL_PORT_CFG, TBL_OP_READ, 24'(p), rand128(), TBL_OK, "PORT_CFG read back");
    end
    tbl_access(TBL_PORT_CFG, TBL_OP_READ, 24'(NA), rand128(), TBL_ERR_RANGE, "PORT_CFG range");
    tbl_access(TBL_PORT_CFG, TBL_OP_WRITE, 24'($urandom_range(NA, 24'hFFFFFF)), rand128(),
               TBL_ERR_RANGE, "PORT_CFG range");
    tbl_access(TBL_PORT_CFG, TBL_OP_INSERT, 24'd0, rand128(), TBL_ERR_OP, "PORT_CFG op");
    // Undefined table and operation codes.
    for (int i = 0; i < 4; i++)
      tbl_access(5'($urandom_range(17, 31)), 3'($urandom_range(4)), 24'($urandom), rand128(),
                 TBL_ERR_OP, "undefined table");
    for (int op = 5; op < 8; op++)
      tbl_access(TBL_MAC, 3'(op), 24'($urandom), rand128(), TBL_ERR_OP, "undefined op");
    // TBL_MAC through the responder.
    for (int i = 0; i <= MODEL_MAC_CAP; i++)
      keys[i] = mac_entry($urandom_range(1), 12'($urandom), {$urandom, 16'($urandom)},
                          4'($urandom_range(NP)));
    for (int i = 0; i < MODEL_MAC_CAP; i++)
      tbl_access(TBL_MAC, TBL_OP_INSERT, 24'($urandom), keys[i], TBL_OK, "MAC insert");
    tbl_access(TBL_MAC, TBL_OP_INSERT, 24'($urandom), keys[MODEL_MAC_CAP], TBL_ERR_FULL,
               "MAC insert full");
    tbl_access(TBL_MAC, TBL_OP_SEARCH, 24'($urandom), keys[2], TBL_OK, "MAC search");
    idx = m_result;
    tbl_access(TBL_MAC, TBL_OP_READ, idx, rand128(), TBL_OK, "MAC read by index");
    if ({m_rdata[2][1:0], m_rdata[1], m_rdata[0]} !== {1'b1, keys[2][64:0]})
      fail("MAC read by index: entry differs from the inserted key");
    tbl_access(TBL_MAC, TBL_OP_DELETE, 24'($urandom), keys[2], TBL_OK, "MAC delete");
    tbl_access(TBL_MAC, TBL_OP_DELETE, 24'($urandom), keys[2], TBL_ERR_MISS, "MAC delete miss");
    tbl_access(TBL_MAC, TBL_OP_SEARCH, 24'($urandom), keys[2], TBL_ERR_MISS, "MAC search miss");
    tbl_access(TBL_MAC, TBL_OP_INSERT, 24'($urandom), keys[MODEL_MAC_CAP], TBL_OK,
               "MAC insert after delete");
    for (int i = 0; i < 6; i++) begin
      idx       = 24'($urandom_range(MAC_PLACES - 1));
      e         = rand128();
      k_lat_max = (i % 2 == 0) ? 2 : 200;
      tbl_access(TBL_MAC, TBL_OP_WRITE, idx, e, TBL_OK, "MAC write by index");
      tbl_access(TBL_MAC, TBL_OP_READ, idx, rand128(), TBL_OK, "MAC read by index");
      if ({m_rdata[2][1:0], m_rdata[1], m_rdata[0]} !== e[65:0])
        fail("MAC write/read by index: entry differs");
    end
    k_lat_max = 30;
    tbl_access(TBL_MAC, TBL_OP_READ, 24'(MAC_PLACES), rand128(), TBL_ERR_RANGE, "MAC range");
    // TBL_COUNTER: reads with random latency, op error.
    for (int i = 0; i < 8; i++) begin
      k_lat_max = (i % 3 == 0) ? 0 : 100;
      tbl_access(TBL_COUNTER, TBL_OP_READ, 24'($urandom_range(24'hBFF)), rand128(), TBL_OK,
                 "counter read");
    end
    k_lat_max = 30;
    tbl_access(TBL_COUNTER, TBL_OP_WRITE, 24'd3, rand128(), TBL_ERR_OP, "counter write");
    // The silent table: TBL_ERR_TIMEOUT, SLVERR, zero data, interrupt source 0.
    wr_model(A_IRQ_ENABLE, 32'h1, 4'h1, "IRQ_ENABLE");
    check_irq("before timeout");
    tbl_access(SILENT_TABLE, TBL_OP_READ, 24'($urandom), rand128(), TBL_ERR_TIMEOUT, "timeout");
    rd_check(A_IRQ_RAW, "IRQ_RAW after timeout");
    rd_check(A_IRQ_STATUS, "IRQ_STATUS after timeout");
    check_irq("after timeout");
    wr_model(A_IRQ_STATUS, 32'h1, 4'h1, "IRQ_STATUS clear");
    rd_check(A_IRQ_RAW, "IRQ_RAW after clear");
    check_irq("after timeout clear");
    // The next access works.
    tbl_access(TBL_COUNTER, TBL_OP_READ, 24'h10, rand128(), TBL_OK, "counter after timeout");
  endtask

  // A table access with a long answer, and TBL_STATUS read while it runs (busy, not done).
  task automatic phase_busy_status();
    logic        [31:0] d;
    logic        [ 1:0] resp;
    logic        [ 1:0] wresp;
    int unsigned        n_before;
    k_lat_min = 400;
    k_lat_max = 600;
    wr_model(A_TBL_INDEX, 24'h21, 4'hF, "busy status");
    n_before = req_log.size();
    random_knobs();
    fork
      axi_write(A_TBL_CMD, cmd_word(TBL_COUNTER, TBL_OP_READ, 1'b1), 4'hF, wresp);
      begin
        // Wait for the bus request, then read TBL_STATUS and SCRATCH while the go write waits.
        while (req_log.size() == n_before) @(negedge ctrl_clk);
        axi_read(A_TBL_STATUS, d, resp);
        if (resp !== OKAY || d[1:0] !== 2'b01)
          fail($sformatf("TBL_STATUS during an access = %08h (response %0d), expected busy", d, resp
               ));
        if (rsp_sent) fail("busy status: the table answered before the status read (latency)");
        axi_read(A_SCRATCH, d, resp);
        if (resp !== OKAY || (d !== m_scratch && !m_stale_scratch))
          fail($sformatf("SCRATCH during an access = %08h, expected %08h", d, m_scratch));
      end
    join
    if (wresp !== OKAY) fail($sformatf("busy status: go response %0d", wresp));
    if (!rsp_sent || rsp_time >= last_b_valid_time)
      fail("busy status: write response before the table answered");
    m_tbl    = TBL_COUNTER;
    m_op     = TBL_OP_READ;
    m_done   = 1'b1;
    m_status = last_rsp.status;
    for (int i = 0; i < 4; i++) m_rdata[i] = last_rsp.rdata[32*i+:32];
    m_rdata_known  = 1'b1;
    m_result       = last_rsp.index;
    m_result_known = 1'b1;
    rd_check(A_TBL_STATUS, "busy status after");
    rd_check(A_TBL_RDATA0, "busy status after");
    rd_check(A_TBL_RDATA0 + 16'd4, "busy status after");
    k_lat_min = 0;
    k_lat_max = 30;
  endtask

  // One write and one read in flight at once, every order of AW, W and AR, random B and R
  // back-pressure, BREADY held until the read data, RREADY held until the write response.
  logic        [15:0] rw_regs      [$];
  int unsigned        n_b_held = 0;
  int unsigned        n_r_held = 0;
  task automatic phase_concurrent(input int unsigned pairs);
    logic        [15:0] wa;
    logic        [15:0] ra;
    logic        [31:0] wd;
    logic        [ 3:0] ws;
    logic        [31:0] rdv;
    logic        [ 1:0] wresp;
    logic        [ 1:0] rresp_v;
    logic        [31:0] old_exp;
    logic        [31:0] new_exp;
    bit                 known;
    int unsigned        mode;
    int unsigned        hold_mode;
    rw_regs = '{
        A_SCRATCH,
        A_IRQ_ENABLE,
        A_MISS_POLICY,
        A_PORT_CELL_LIMIT,
        A_TBL_INDEX,
        A_TBL_WDATA0,
        A_TBL_WDATA0 + 16'hC,
        A_PORT_BASE,
        A_PORT_BASE + 16'(16 * NP + 4)
    };
    for (int unsigned i = 0; i < pairs; i++) begin
      wa = rw_regs[$urandom_range(rw_regs.size()-1)];
      if ($urandom_range(4) == 0) wa = 16'h0300 + 16'(4 * $urandom_range(63));  // unmapped
      mode = $urandom_range(3);
      case (mode)
        0:       ra = wa;
        1:       ra = mapped_list[$urandom_range(mapped_list.size()-1)];
        2:       ra = 16'h0A00 + 16'(4 * $urandom_range(255));  // unmapped
        default: ra = A_ID;
      endcase
      wd      = $urandom;
      ws      = ($urandom_range(1) == 0) ? 4'hF : 4'($urandom);
      old_exp = exp_value(ra, known);
      random_knobs();
      // Handshake order: the first 135 pairs go through every combination of AW, W and AR
      // issued 0, 1 or 2 falling edges late (every order, ties included) with each of the
      // five B/R modes (none held; BREADY held until the read data; RREADY held until the
      // write response; BREADY held and AR issued only once BVALID is up; RREADY held and
      // AW/W issued only once RVALID is up); the rest are random.
      if (i < 135) begin
        k_aw_delay = i % 3;
        k_w_delay  = (i / 3) % 3;
        k_ar_delay = (i / 9) % 3;
        hold_mode  = (i / 27) % 5;
      end else begin
        k_aw_delay = $urandom_range(3);
        k_w_delay  = $urandom_range(3);
        k_ar_delay = $urandom_range(3);
        hold_mode  = $urandom_range(5);
      end
      k_b_wait_read     = (hold_mode == 1) || (hold_mode == 3);
      k_r_wait_write    = (hold_mode == 2) || (hold_mode == 4);
      k_ar_after_bvalid = (hold_mode == 3);
      k_wr_after_rvalid = (hold_mode == 4);
      if (k_b_wait_read) n_b_held++;
      if (k_r_wait_write) n_r_held++;
      fork
        axi_write(wa, wd, ws, wresp);
        axi_read(ra, rdv, rresp_v);
      join
      if (wresp !== (is_mapped(wa) ? OKAY : SLVERR))
        fail($sformatf("concurrent: write %04h response %0d", wa, wresp));
      if (is_mapped(wa)) model_write(wa, wd, ws);
      check_outputs("concurrent");
      new_exp = exp_value(ra, known);
      if (!is_mapped(ra)) begin
        if (rresp_v !== SLVERR || rdv !== '0)
          fail($sformatf("concurrent: unmapped read %04h response %0d data %08h", ra, rresp_v, rdv
               ));
      end else if (rresp_v !== OKAY) begin
        fail($sformatf("concurrent: read %04h response %0d", ra, rresp_v));
      end else if (known && rdv !== old_exp && rdv !== new_exp) begin
        fail($sformatf(
             "concurrent: read %04h = %08h, expected %08h or %08h (write %04h)",
             ra,
             rdv,
             old_exp,
             new_exp,
             wa
             ));
      end
    end
    check_all("after concurrent accesses");
  endtask

  // Interrupt sources, enables, W1C with strobes and o_irq.
  task automatic phase_irq();
    ita_drop_reason_e other;
    for (int round = 0; round < 6; round++) begin
      wr_model(A_IRQ_ENABLE, 32'($urandom_range(63)), 4'hF, "irq enable");
      check_irq("enable");
      case ($urandom_range(
          4
      ))
        4: begin
          @(negedge core_clk);
          learn_lost = 1'b1;
          @(negedge core_clk);
          learn_lost                = 1'b0;
          m_irq_raw[IRQ_LEARN_LOST] = 1'b1;
        end
        0: begin
          pulse_insert_fail();
          m_irq_raw[IRQ_INSERT_FAIL] = 1'b1;
        end
        1: begin
          pulse_evt(1'b0, DROP_INGRESS_OVERFLOW);
          m_irq_raw[IRQ_INGRESS_OVERFLOW] = 1'b1;
        end
        2: begin
          pulse_evt(1'b1, ($urandom_range(1) == 0) ? DROP_BUFFER_FULL : DROP_ABORT_EXHAUSTED);
          m_irq_raw[IRQ_BUFFER_EXHAUSTED] = 1'b1;
        end
        default: begin
          // Drop reasons that are not interrupt sources, on both event inputs.
          other = ita_drop_reason_e'($urandom_range(2, 10));
          pulse_evt(1'b0, other);
          pulse_evt(1'b1, DROP_ADMISSION);
          pulse_evt(1'b1, DROP_INGRESS_OVERFLOW);
          pulse_evt(1'b0, DROP_BUFFER_FULL);
        end
      endcase
      check_irq("event");
      rd_check(A_IRQ_RAW, "IRQ_RAW");
      rd_check(A_IRQ_STATUS, "IRQ_STATUS");
      // A clear with the lane not strobed has no effect; then a strobed random clear.
      wr_model(A_IRQ_STATUS, 32'h3F, 4'hE, "IRQ_STATUS clear unstrobed");
      rd_check(A_IRQ_RAW, "IRQ_RAW after unstrobed clear");
      wr_model(A_IRQ_STATUS, 32'($urandom_range(63)), 4'hF, "IRQ_STATUS clear");
      rd_check(A_IRQ_RAW, "IRQ_RAW after clear");
      rd_check(A_IRQ_STATUS, "IRQ_STATUS after clear");
      check_irq("clear");
      // Writes to IRQ_RAW are ignored.
      wr_model(A_IRQ_RAW, 32'h3F, 4'hF, "IRQ_RAW write");
      rd_check(A_IRQ_RAW, "IRQ_RAW after write");
    end
    // Both events pending and enabled, cleared one by one.
    wr_model(A_IRQ_ENABLE, 32'h1F, 4'hF, "irq enable all");
    pulse_insert_fail();
    pulse_evt(1'b1, DROP_BUFFER_FULL);
    m_irq_raw[IRQ_INSERT_FAIL]      = 1'b1;
    m_irq_raw[IRQ_BUFFER_EXHAUSTED] = 1'b1;
    check_irq("two sources");
    wr_model(A_IRQ_STATUS, 32'h2, 4'hF, "clear insert_fail");
    check_irq("one source left");
    wr_model(A_IRQ_STATUS, 32'h8, 4'hF, "clear buffer_exhausted");
    check_irq("none left");
    rd_check(A_IRQ_RAW, "IRQ_RAW end");
  endtask

  // SNAP_CTRL go: one o_snap_go pulse with o_snap_clear, busy until i_snap_done, source 4.
  task automatic phase_snapshot();
    int unsigned n0;
    bit          clr;
    for (int i = 0; i < 3; i++) begin
      clr = $urandom_range(1);
      n0  = n_snap_go;
      wr(A_SNAP_CTRL, {30'd0, clr, 1'b1}, 4'h1, OKAY, "snapshot go");
      m_snap_clear = clr;
      m_snap_busy  = 1'b1;
      repeat (4) @(negedge ctrl_clk);
      if (n_snap_go != n0 + 1) fail($sformatf("snapshot go: %0d o_snap_go pulses", n_snap_go - n0));
      else if (last_snap_clear !== clr)
        fail($sformatf("snapshot go: o_snap_clear %b, expected %b", last_snap_clear, clr));
      rd_check(A_SNAP_CTRL, "SNAP_CTRL busy");
      // A go while busy is ignored.
      wr(A_SNAP_CTRL, {30'd0, clr, 1'b1}, 4'h1, OKAY, "snapshot go while busy");
      repeat (4) @(negedge ctrl_clk);
      if (n_snap_go != n0 + 1) fail("snapshot go while busy sent a pulse");
      repeat ($urandom_range(20)) @(negedge core_clk);
      pulse_snap_done();
      m_snap_busy              = 1'b0;
      m_irq_raw[IRQ_SNAP_DONE] = 1'b1;
      rd_check(A_SNAP_CTRL, "SNAP_CTRL done");
      rd_check(A_IRQ_RAW, "IRQ_RAW snapshot");
      check_irq("snapshot");
      wr_model(A_IRQ_STATUS, 32'h10, 4'hF, "clear snap_done");
    end
  endtask

  // The core clock stops during a read and a write in flight: both end with SLVERR from the
  // control side after its timeout; then a table access stopped after its request; then the
  // clock runs again and the next accesses work.
  task automatic phase_clock_stop();
    logic        [31:0] d;
    logic        [ 1:0] rresp_v;
    logic        [ 1:0] wresp;
    logic        [31:0] old_scratch;
    logic        [31:0] new_scratch;
    int unsigned        n_before;
    old_scratch = m_scratch;
    new_scratch = $urandom;
    random_knobs();
    fork
      axi_write(A_SCRATCH, new_scratch, 4'hF, wresp);
      axi_read(A_ID, d, rresp_v);
      begin
        // Stop the clock while both requests are on their way.
        repeat ($urandom_range(1, 4)) @(negedge ctrl_clk);
        core_run = 1'b0;
      end
    join
    if (wresp !== SLVERR) fail($sformatf("clock stop: write response %0d, expected SLVERR", wresp));
    if (rresp_v !== SLVERR || d !== '0)
      fail($sformatf("clock stop: read response %0d data %08h, expected SLVERR, 0", rresp_v, d));
    if (last_r_cycles + 8 < CTRL_TIMEOUT || last_r_cycles > CTRL_TIMEOUT + 64)
      fail($sformatf(
           "clock stop: read answered after %0d control cycles, timeout %0d",
           last_r_cycles,
           CTRL_TIMEOUT
           ));
    // The write may still take effect when the clock runs again.
    m_scratch_alt   = new_scratch;
    m_stale_scratch = 1'b1;
    repeat (20) @(negedge ctrl_clk);
    core_run = 1'b1;
    // A read and a write issued as the clock runs again: the late responses of the stopped
    // accesses (OKAY, ID) come back first and must not be taken for theirs.
    random_knobs();
    fork
      axi_read(A_CFG_BUFFER, d, rresp_v);
      axi_write(A_PORT_BASE + 16'(16 * NA), $urandom, 4'hF, wresp);
    join
    if (rresp_v !== OKAY || d !== CFG.buffer_bytes)
      fail($sformatf("after clock stop: CFG_BUFFER read %08h response %0d", d, rresp_v));
    if (wresp !== SLVERR)
      fail($sformatf("after clock stop: unmapped write response %0d, expected SLVERR", wresp));
    repeat (50) @(negedge ctrl_clk);
    rd_check(A_ID, "after clock stop");
    rd_check(A_SCRATCH, "after clock stop");
    wr_model(A_SCRATCH, $urandom, 4'hF, "after clock stop");
    rd_check(A_SCRATCH, "after clock stop");
    // A table access whose clock stops after its request went out.
    k_lat_min = 20;
    k_lat_max = 40;
    wr_model(A_TBL_INDEX, 24'h42, 4'hF, "clock stop table");
    n_before = req_log.size();
    random_knobs();
    fork
      axi_write(A_TBL_CMD, cmd_word(TBL_COUNTER, TBL_OP_READ, 1'b1), 4'hF, wresp);
      begin
        while (req_log.size() == n_before) @(negedge core_clk);
        core_run = 1'b0;
      end
    join
    if (wresp !== SLVERR)
      fail($sformatf("clock stop in a table access: response %0d, expected SLVERR", wresp));
    core_run = 1'b1;
    // The engine completes with the owner's answer once the clock runs; that response is late.
    while (!rsp_sent) @(negedge ctrl_clk);
    repeat (50) @(negedge ctrl_clk);
    m_tbl    = TBL_COUNTER;
    m_op     = TBL_OP_READ;
    m_busy   = 1'b0;
    m_done   = 1'b1;
    m_status = last_rsp.status;
    for (int i = 0; i < 4; i++) m_rdata[i] = last_rsp.rdata[32*i+:32];
    m_rdata_known  = 1'b1;
    m_result       = last_rsp.index;
    m_result_known = 1'b1;
    rd_check(A_TBL_STATUS, "after clock stop in a table access");
    rd_check(A_TBL_RDATA0, "after clock stop in a table access");
    k_lat_min = 0;
    k_lat_max = 30;
    tbl_access(TBL_MAC, TBL_OP_SEARCH, 24'd0, rand128(), -1, "table access after clock stop");
    check_all("after clock stop");
  endtask

  // An owner that answers after the table timeout: the access ends with TBL_ERR_TIMEOUT and
  // SLVERR, and the late response that follows changes nothing.
  task automatic phase_late_response();
    logic [1:0] wresp;
    k_lat_min = TBL_TIMEOUT + 400;
    k_lat_max = TBL_TIMEOUT + 400;
    wr_model(A_TBL_INDEX, 32'h5, 4'hF, "late response");
    random_knobs();
    axi_write(A_TBL_CMD, cmd_word(TBL_MAC, TBL_OP_READ, 1'b1), 4'hF, wresp);
    if (wresp !== SLVERR) fail($sformatf("late response: go response %0d, expected SLVERR", wresp));
    if (rsp_sent) fail("late response: the owner answered before the timeout (bench latency)");
    m_tbl                  = TBL_MAC;
    m_op                   = TBL_OP_READ;
    m_busy                 = 1'b0;
    m_done                 = 1'b1;
    m_status               = TBL_ERR_TIMEOUT;
    m_rdata                = '{default: '0};
    m_rdata_known          = 1'b1;
    m_result               = '0;
    m_result_known         = 1'b1;
    m_irq_raw[IRQ_TIMEOUT] = 1'b1;
    while (!rsp_sent) @(negedge ctrl_clk);
    repeat (50) @(negedge ctrl_clk);
    rd_check(A_TBL_STATUS, "after a late response");
    rd_check(A_TBL_RESULT_INDEX, "after a late response");
    for (int i = 0; i < 4; i++) rd_check(A_TBL_RDATA0 + 16'(4 * i), "after a late response");
    rd_check(A_IRQ_RAW, "after a late response");
    wr_model(A_IRQ_STATUS, 32'h1, 4'h1, "late response: clear");
    k_lat_min = 0;
    k_lat_max = 30;
    tbl_access(TBL_MAC, TBL_OP_READ, 24'h5, rand128(), TBL_OK, "after a late response");
  endtask

  // TBL_STATUS while an access runs: busy, not done (the status field is left open).
  task automatic check_busy(input string what);
    logic [31:0] d;
    logic [ 1:0] resp;
    rd(A_TBL_STATUS, d, resp);
    if (resp !== OKAY || d[1:0] !== 2'b01)
      fail($sformatf(
           "%s: TBL_STATUS = %08h (response %0d), expected busy and not done", what, d, resp));
  endtask

  // Go while busy: with a core clock ten times slower, a silent-table access outlives the
  // control-side timeout; a second go is then answered SLVERR and ignored as a whole.
  task automatic phase_go_while_busy();
    logic        [ 1:0] wresp;
    logic        [31:0] d;
    logic        [ 1:0] rresp_v;
    int unsigned        n_before;
    int unsigned        polls;
    core_half_ps = CORE_HALF_PS * 10;
    repeat (20) @(negedge ctrl_clk);
    wr_model(A_TBL_INDEX, 24'h7, 4'hF, "go while busy");
    n_before = req_log.size();
    random_knobs();
    axi_write(A_TBL_CMD, cmd_word(SILENT_TABLE, TBL_OP_READ, 1'b1), 4'hF, wresp);
    if (wresp !== SLVERR) fail($sformatf("slow core: go response %0d, expected SLVERR", wresp));
    if (last_b_cycles + 8 < CTRL_TIMEOUT || last_b_cycles > CTRL_TIMEOUT + 64)
      fail($sformatf(
           "slow core: go answered after %0d control cycles, control timeout %0d",
           last_b_cycles,
           CTRL_TIMEOUT
           ));
    if (req_log.size() != n_before + 1) fail("slow core: no table request");
    m_tbl          = SILENT_TABLE;
    m_op           = TBL_OP_READ;
    m_busy         = 1'b1;
    m_done         = 1'b0;
    m_rdata_known  = 1'b0;
    m_result_known = 1'b0;
    check_busy("go while busy: status");
    rd_check(A_TBL_CMD, "go while busy: command");
    // The second go (other table and op) is answered SLVERR and changes nothing.
    n_before = req_log.size();
    wr(A_TBL_CMD, cmd_word(TBL_MAC, TBL_OP_WRITE, 1'b1), 4'hF, SLVERR, "go while busy");
    rd_check(A_TBL_CMD, "go while busy: command kept");
    check_busy("go while busy: still busy");
    if (req_log.size() != n_before) fail("go while busy reached the table bus");
    // Wait for the engine's own timeout.
    polls = 0;
    do begin
      repeat (200) @(negedge ctrl_clk);
      rd(A_TBL_STATUS, d, rresp_v);
      polls++;
    end while (d[0] && polls < 200);
    m_busy                 = 1'b0;
    m_done                 = 1'b1;
    m_status               = TBL_ERR_TIMEOUT;
    m_rdata                = '{default: '0};
    m_rdata_known          = 1'b1;
    m_result               = '0;
    m_result_known         = 1'b1;
    m_irq_raw[IRQ_TIMEOUT] = 1'b1;
    rd_check(A_TBL_STATUS, "go while busy: timed out");
    rd_check(A_TBL_RDATA0, "go while busy: timed out");
    rd_check(A_TBL_RESULT_INDEX, "go while busy: timed out");
    rd_check(A_IRQ_RAW, "go while busy: timed out");
    wr_model(A_IRQ_STATUS, 32'h1, 4'h1, "go while busy: clear");
    core_half_ps = CORE_HALF_PS;
    repeat (20) @(negedge ctrl_clk);
    tbl_access(TBL_COUNTER, TBL_OP_READ, 24'h8, rand128(), TBL_OK, "after go while busy");
  endtask

  // A core reset during a register read, a register write and a table access: SLVERR, the
  // registers back to their reset values, and the next accesses work.
  task automatic phase_core_reset();
    logic        [ 1:0] wresp;
    logic        [31:0] d;
    logic        [ 1:0] rresp_v;
    int unsigned        n_before;
    // Non-reset values first, so that the reset is visible.
    wr_model(A_SCRATCH, $urandom, 4'hF, "before core reset");
    wr_model(A_PORT_BASE, 32'h2, 4'hF, "before core reset");
    wr_model(A_MISS_POLICY, 32'h1, 4'hF, "before core reset");
    k_lat_min = 300;
    k_lat_max = 400;
    n_before  = req_log.size();
    random_knobs();
    fork
      axi_write(A_TBL_CMD, cmd_word(TBL_MAC, TBL_OP_READ, 1'b1), 4'hF, wresp);
      begin
        while (req_log.size() == n_before) @(negedge core_clk);
        repeat ($urandom_range(1, 100)) @(negedge core_clk);
        core_reset(20 + $urandom_range(40));
      end
    join
    if (wresp !== SLVERR)
      fail($sformatf("core reset in a table access: response %0d, expected SLVERR", wresp));
    model_reset();
    m_free    = free_cells[14:0];
    k_lat_min = 0;
    k_lat_max = 30;
    check_outputs("after core reset");
    // A read and a write while the core is held in reset.
    fork
      core_reset(200);
      begin
        repeat (4) @(negedge ctrl_clk);
        fork
          axi_read(A_ID, d, rresp_v);
          axi_write(A_SCRATCH, 32'h5A5A_A5A5, 4'hF, wresp);
        join
      end
    join
    if (rresp_v !== SLVERR || d !== '0)
      fail($sformatf("read in core reset: response %0d data %08h, expected SLVERR, 0", rresp_v, d));
    if (wresp !== SLVERR)
      fail($sformatf("write in core reset: response %0d, expected SLVERR", wresp));
    repeat (50) @(negedge ctrl_clk);
    check_all("after core reset");
    tbl_access(TBL_COUNTER, TBL_OP_READ, 24'h3, rand128(), TBL_OK, "after core reset");
    tbl_access(TBL_PORT_CFG, TBL_OP_READ, 24'(NP), rand128(), TBL_OK, "after core reset");
  endtask

  // ------------------------------------------------------------------------------------------
  // Main
  // ------------------------------------------------------------------------------------------

  int unsigned seed;
  initial begin
    // Every bench-driven signal gets a value before the resets are released.
    ctrl_rst_n = 1'b0;
    core_rst_n = 1'b0;
    core_run = 1'b1;
    core_half_ps = CORE_HALF_PS;
    awaddr = '0;
    awprot = '0;
    awvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    wvalid = 1'b0;
    bready = 1'b0;
    araddr = '0;
    arprot = '0;
    arvalid = 1'b0;
    rready = 1'b0;
    free_cells = (CELL_PTR_W + 1)'(NUM_CELLS);
    insert_fail = 1'b0;
    learn_lost = 1'b0;
    learn_stats = ita_learn_stats_t'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    });
    evt_idrop = '0;
    evt_drop = '0;
    snap_done = 1'b0;
    void'($value$plusargs("test_name=%s", test_name));
    if (!$value$plusargs("SEED=%d", seed) && !$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("%s: seed %0d, %0d ports + CPU port, %0d cells", test_name, seed, NP, NUM_CELLS);
    model_reset();
    m_free = 15'(NUM_CELLS);
    build_mapped_list();
    repeat (20) @(negedge ctrl_clk);
    // Release the resets in a random order.
    if ($urandom_range(1) == 0) begin
      @(negedge core_clk);
      core_rst_n = 1'b1;
      repeat ($urandom_range(5)) @(negedge ctrl_clk);
      ctrl_rst_n = 1'b1;
    end else begin
      @(negedge ctrl_clk);
      ctrl_rst_n = 1'b1;
      repeat ($urandom_range(15)) @(negedge core_clk);
      core_rst_n = 1'b1;
    end
    repeat (20) @(negedge ctrl_clk);
    $display("phase: reset values");
    phase_reset_values();
    $display("phase: access types");
    phase_access_types(2);
    $display("phase: unmapped addresses");
    phase_unmapped(200);
    $display("phase: FREE_CELLS");
    phase_free_cells();
    $display("phase: table access");
    phase_tables();
    phase_busy_status();
    phase_late_response();
    $display("phase: write and read in flight");
    phase_concurrent(160);
    $display("phase: interrupts");
    phase_irq();
    phase_snapshot();
    $display("phase: core clock stopped");
    phase_clock_stop();
    $display("phase: go while busy");
    phase_go_while_busy();
    $display("phase: core reset");
    phase_core_reset();
    $display("table requests %0d, responses %0d, AXI writes %0d, reads %0d", n_req, n_rsp, n_b,
             n_r);
    $display("pairs with BREADY held until the read data %0d, RREADY held until B %0d", n_b_held,
             n_r_held);
    if (n_b_held == 0 || n_r_held == 0) fail("a held-ready mode was not reached");
    if (n_snap_go == 0 || n_rsp == 0) fail("no snapshot or no table response in the run");
    if (errors != 0) begin
      $display("FAIL %s: %0d errors", test_name, errors);
      ita_tb_exit(1);
    end
    $display("PASS %s", test_name);
    ita_tb_exit(0);
  end

  initial begin
    #50ms;
    $display("FAIL %s: simulation time limit", test_name);
    ita_tb_exit(1);
  end

endmodule
