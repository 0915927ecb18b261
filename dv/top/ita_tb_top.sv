// ita_tb_top: top-level testbench of ita_switch_top.
// Generates the clocks (core 625 MHz, every MAC port and the CPU stream 390.625 MHz with
// unrelated phases, control 200 MHz), instantiates the block (instance dut) in the
// configuration chosen at build time (ITA_TB_CONFIG: 0 Edge-switch, 1 Lab-min), connects one
// stream interface per link and the AXI4-Lite interface, and runs the test named by +TEST=
// with the seed of +SEED= (the random initial state comes from +verilator+rand+reset+2 and
// +verilator+seed). The core clock can be stopped by the test (ctl.core_run) to back up the
// ingress FIFOs; the MAC and CPU stream clocks stop with ctl.port_run (the environment's
// counter reads on an idle block, which need no port clock). core_cycle counts core-clock
// rising edges for latency figures and probes.
`timescale 1ps / 1ps
`ifndef ITA_TB_CONFIG
`define ITA_TB_CONFIG 0
`endif
module ita_tb_top;
  import ita_pkg::*;
  import ita_env_pkg::*;
  import ita_top_tests_pkg::*;

  localparam ita_config_e CONFIG = ita_config_e'(`ITA_TB_CONFIG);
  localparam ita_cfg_t CFG = ita_cfg_get(CONFIG);
  localparam int unsigned NP = CFG.num_ports;
  localparam realtime CORE_HALF = 800ps;
  localparam realtime PORT_HALF = 1280ps;
  localparam realtime CTRL_HALF = 2500ps;

  logic            core_clk;
  logic            ctrl_clk;
  logic            cpu_clk;
  logic   [NP-1:0] port_clk;
  longint          core_cycle;

  ita_tb_ctl_if ctl (
      .core_clk(core_clk),
      .ctrl_clk(ctrl_clk)
  );

  // Clocks.
  initial begin
    core_clk = 1'b0;
    forever begin
      #(CORE_HALF);
      if (ctl.core_run === 1'b1) core_clk = ~core_clk;
    end
  end
  initial begin
    core_cycle = 0;
    forever begin
      @(posedge core_clk);
      core_cycle++;
    end
  end
  assign ctl.core_cycle = core_cycle;

`ifdef ITA_WAVES
  // Waveforms of a build with tracing (make sim WAVES=1, make test WAVES=1): an FST file
  // (+WAVES=<file>) of the core-cycle window from +WAVE_FROM (default 0) for +WAVE_CYCLES
  // (default 20,000) cycles, so that a long run stays small. Verilator ignores $dumpoff, so
  // the window is opened and closed through the trace object of the simulation loop
  // (dv/top/ita_tb_main.cpp).
  import "DPI-C" function void ita_wave_open(input string file);
  import "DPI-C" function void ita_wave_close();
  initial begin
    string  wave_file;
    longint wave_from;
    longint wave_cycles;
    if (!$value$plusargs("WAVES=%s", wave_file)) wave_file = "waves.fst";
    if (!$value$plusargs("WAVE_FROM=%d", wave_from)) wave_from = 0;
    if (!$value$plusargs("WAVE_CYCLES=%d", wave_cycles)) wave_cycles = 20000;
    wait (core_cycle >= wave_from);
    ita_wave_open(wave_file);
    $display("waves: core cycles %0d to %0d into %s", wave_from, wave_from + wave_cycles,
             wave_file);
    wait (core_cycle >= wave_from + wave_cycles);
    ita_wave_close();
  end
`endif
  initial begin
    ctrl_clk = 1'b0;
    #(1111ps);
    forever #(CTRL_HALF) ctrl_clk = ~ctrl_clk;
  end
  // MAC port and CPU stream clocks (all 390.625 MHz), from one process. Each rises at its own
  // times, with unrelated phases: port p first at 173 * p + 37 ps plus half a period, the CPU
  // stream at 91 ps plus half a period, then every period. All of them fall together once per
  // period, half-way between the period's last rise and the next period's first: the block and
  // the testbench use their rising edges only, and one common falling edge is one time step per
  // period where a falling edge per clock took nine (every time step samples the assertions'
  // signals and evaluates the scheduler's triggers; integration chapter, "Continuous
  // integration"). While ctl.port_run is low (an idle block only) every stream clock holds its
  // level and takes no time step; when it rises again the clocks go on at the next of their edge
  // times, so that a stop moves no edge (a clock stopped high rises again after the next fall).
  localparam int unsigned NS = NP + 1;  // stream clocks: the MAC ports, then the CPU stream
  localparam longint PORT_PERIOD = 2 * longint'(PORT_HALF / 1ps);

  function automatic longint stream_first_rise(int unsigned i);
    return ((i < NP) ? longint'(173 * i + 37) : longint'(91)) + longint'(PORT_HALF / 1ps);
  endfunction

  logic [NS-1:0] stream_clk;
  assign port_clk = stream_clk[NP-1:0];
  assign cpu_clk  = stream_clk[NP];

  initial begin
    longint               ev_at  [$];  // edge times of the first period, in ps
    logic        [NS-1:0] ev_rise[$];  // clocks rising at each edge time (none: the common fall)
    longint               lo;
    longint               hi;
    longint               base;
    int unsigned          j;
    lo = stream_first_rise(0);
    hi = lo;
    for (int unsigned i = 0; i < NS; i++) begin
      longint      t;
      int unsigned at;
      t  = stream_first_rise(i);
      lo = (t < lo) ? t : lo;
      hi = (t > hi) ? t : hi;
      at = ev_at.size();
      foreach (ev_at[k]) begin
        if (ev_at[k] >= t) begin
          at = k;
          break;
        end
      end
      if (at < ev_at.size() && ev_at[at] == t) begin
        ev_rise[at] = ev_rise[at] | (NS'(1) << i);
      end else begin
        ev_at.insert(at, t);
        ev_rise.insert(at, NS'(1) << i);
      end
    end
    if (hi - lo >= PORT_PERIOD) $fatal(1, "stream clock phases span more than a period");
    ev_at.push_back((hi + lo + PORT_PERIOD) / 2);
    ev_rise.push_back('0);
    stream_clk = '0;
    base       = 0;
    j          = 0;
    forever begin
      if (longint'($time) < base + ev_at[j]) #(base + ev_at[j] - longint'($time));
      if (ctl.port_run === 1'b0) wait (ctl.port_run !== 1'b0);
      else stream_clk = (ev_rise[j] == '0) ? '0 : (stream_clk | ev_rise[j]);
      // On to the next edge time after now (after a stop, the first one after its end).
      do begin
        j++;
        if (j == ev_at.size()) begin
          j = 0;
          base += PORT_PERIOD;
        end
      end while (base + ev_at[j] <= longint'($time));
    end
  end

  // Stream and control interfaces.
  ita_axis_if inj_if (.clk(cpu_clk));
  ita_axis_if trap_if (.clk(cpu_clk));
  ita_axil_if axil_if (.clk(ctrl_clk));

  virtual ita_axis_if                rx_vifs    [NP];
  virtual ita_axis_if                tx_vifs    [NP];

  logic               [NP-1:0][63:0] rx_tdata;
  logic               [NP-1:0][ 7:0] rx_tkeep;
  logic               [NP-1:0]       rx_tlast;
  logic               [NP-1:0]       rx_tuser;
  logic               [NP-1:0]       rx_tvalid;
  logic               [NP-1:0]       rx_tready;
  logic               [NP-1:0][63:0] tx_tdata;
  logic               [NP-1:0][ 7:0] tx_tkeep;
  logic               [NP-1:0]       tx_tlast;
  logic               [NP-1:0]       tx_tvalid;
  logic               [NP-1:0]       tx_tready;
  logic               [NP-1:0]       tx_pause;
  logic               [NP-1:0]       port_rst_n;

  for (genvar p = 0; p < NP; p++) begin : g_port
    logic clk;
    assign clk = port_clk[p];
    ita_axis_if rx_if (.clk(clk));
    ita_axis_if tx_if (.clk(clk));
    assign rx_if.tdata   = rx_if.drv_tdata;
    assign rx_if.tkeep   = rx_if.drv_tkeep;
    assign rx_if.tlast   = rx_if.drv_tlast;
    assign rx_if.tuser   = rx_if.drv_tuser;
    assign rx_if.tvalid  = rx_if.drv_tvalid;
    assign rx_tdata[p]   = rx_if.tdata;
    assign rx_tkeep[p]   = rx_if.tkeep;
    assign rx_tlast[p]   = rx_if.tlast;
    assign rx_tuser[p]   = rx_if.tuser;
    assign rx_tvalid[p]  = rx_if.tvalid;
    assign rx_if.tready  = rx_tready[p];
    assign rx_if.pause   = 1'b0;
    assign rx_if.rst_n   = port_rst_n[p];
    assign tx_if.tdata   = tx_tdata[p];
    assign tx_if.tkeep   = tx_tkeep[p];
    assign tx_if.tlast   = tx_tlast[p];
    assign tx_if.tvalid  = tx_tvalid[p];
    assign tx_if.tuser   = 1'b0;
    assign tx_if.tready  = tx_if.drv_tready;
    assign tx_if.pause   = tx_if.drv_pause;
    assign tx_tready[p]  = tx_if.tready;
    assign tx_pause[p]   = tx_if.pause;
    assign tx_if.rst_n   = port_rst_n[p];
    assign port_rst_n[p] = ctl.port_rst_n && ctl.port_rst_one_n[p];
    initial begin
      rx_vifs[p] = rx_if;
      tx_vifs[p] = tx_if;
    end
  end

  assign inj_if.tdata   = inj_if.drv_tdata;
  assign inj_if.tkeep   = inj_if.drv_tkeep;
  assign inj_if.tlast   = inj_if.drv_tlast;
  assign inj_if.tuser   = 1'b0;
  assign inj_if.tvalid  = inj_if.drv_tvalid;
  assign trap_if.tready = trap_if.drv_tready;
  assign inj_if.rst_n   = ctl.cpu_rst_n;
  assign inj_if.pause   = 1'b0;
  assign trap_if.rst_n  = ctl.cpu_rst_n;
  assign trap_if.tuser  = 1'b0;
  assign trap_if.pause  = 1'b0;
  assign axil_if.rst_n  = ctl.ctrl_rst_n;

  ita_switch_top #(
      .CONFIG(CONFIG)
  ) dut (
      .i_core_clk     (core_clk),
      .i_core_rst_n   (ctl.core_rst_n),
      .i_ctrl_clk     (ctrl_clk),
      .i_ctrl_rst_n   (ctl.ctrl_rst_n),
      .i_port_clk     (port_clk),
      .i_port_rst_n   (port_rst_n),
      .i_cpu_clk      (cpu_clk),
      .i_cpu_rst_n    (ctl.cpu_rst_n),
      .i_rx_tdata     (rx_tdata),
      .i_rx_tkeep     (rx_tkeep),
      .i_rx_tlast     (rx_tlast),
      .i_rx_tuser     (rx_tuser),
      .i_rx_tvalid    (rx_tvalid),
      .o_rx_tready    (rx_tready),
      .o_tx_tdata     (tx_tdata),
      .o_tx_tkeep     (tx_tkeep),
      .o_tx_tlast     (tx_tlast),
      .o_tx_tvalid    (tx_tvalid),
      .i_tx_tready    (tx_tready),
      .i_tx_pause     (tx_pause),
      .i_cpu_rx_tdata (inj_if.tdata),
      .i_cpu_rx_tkeep (inj_if.tkeep),
      .i_cpu_rx_tlast (inj_if.tlast),
      .i_cpu_rx_tvalid(inj_if.tvalid),
      .o_cpu_rx_tready(inj_if.tready),
      .o_cpu_tx_tdata (trap_if.tdata),
      .o_cpu_tx_tkeep (trap_if.tkeep),
      .o_cpu_tx_tlast (trap_if.tlast),
      .o_cpu_tx_tvalid(trap_if.tvalid),
      .i_cpu_tx_tready(trap_if.tready),
      .i_axil_awaddr  (axil_if.awaddr),
      .i_axil_awprot  (axil_if.awprot),
      .i_axil_awvalid (axil_if.awvalid),
      .o_axil_awready (axil_if.awready),
      .i_axil_wdata   (axil_if.wdata),
      .i_axil_wstrb   (axil_if.wstrb),
      .i_axil_wvalid  (axil_if.wvalid),
      .o_axil_wready  (axil_if.wready),
      .o_axil_bresp   (axil_if.bresp),
      .o_axil_bvalid  (axil_if.bvalid),
      .i_axil_bready  (axil_if.bready),
      .i_axil_araddr  (axil_if.araddr),
      .i_axil_arprot  (axil_if.arprot),
      .i_axil_arvalid (axil_if.arvalid),
      .o_axil_arready (axil_if.arready),
      .o_axil_rdata   (axil_if.rdata),
      .o_axil_rresp   (axil_if.rresp),
      .o_axil_rvalid  (axil_if.rvalid),
      .i_axil_rready  (axil_if.rready),
      .o_irq          (axil_if.irq)
  );

  // Late table response of the test tbl_timeout (design unchanged).
  ita_tbl_late_rsp u_tbl_late_rsp (.ctl(ctl));
  // Silent table owner of the test tbl_owner_stall (design unchanged).
  ita_tbl_owner_stall u_tbl_owner_stall (.ctl(ctl));

  // The block's synchronized resets come out of two-flop synchronizers, so with a random initial
  // state they are unknown for the first two edges of each clock while the reset inputs are
  // already low: concurrent assertions are enabled once every synchronizer has passed the
  // asserted reset on (four control-clock periods, the slowest clock), still inside the first
  // reset.
  initial begin
    $assertoff;
    #(8 * 2 * CTRL_HALF);
    $asserton;
  end

  // Egress state for the collision cover point (ita_probe::egress_held).
  always @(posedge core_clk) begin
    ita_probe::egress_held = |(tx_tvalid & ~tx_tready) || |tx_pause;
  end

  // Test selection and start.
  initial begin
    string        test_name;
    int unsigned  seed;
    ita_env       env;
    ita_test_base test;
    ctl.core_run       = 1'b1;
    ctl.port_run       = 1'b1;
    ctl.core_rst_n     = 1'b0;
    ctl.ctrl_rst_n     = 1'b0;
    ctl.port_rst_n     = 1'b0;
    ctl.port_rst_one_n = '1;
    ctl.cpu_rst_n      = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random_unicast";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    #(10ps);
    env = new(CFG, ctl, inj_if, trap_if, axil_if);
    for (int p = 0; p < NP; p++) env.add_port(rx_vifs[p], tx_vifs[p]);
    test = ita_make_test(test_name, env, CONFIG);
    if (test == null) begin
      $display("FAIL %s: no such test in configuration %s", test_name, CONFIG.name());
      ita_tb_exit(1);
    end
    ita_log::info($sformatf("test %s, configuration %s, seed %0d", test_name, CONFIG.name(), seed));
    test.run();
  end
endmodule
