// ita_ctrl_tb: unit testbench of the control unit (ita_ctrl), written from the interfaces
// chapter ("Clocks and resets", "Table access", "Configuration", "Register and table-access
// layouts"), the register reference and the control unit chapter. Control clock 200 MHz, core
// clock 625 MHz with an unrelated phase (the core clock can be stopped and slowed). The
// classes of ita_ctrl_tb_pkg drive the DUT through ita_ctrl_if and ita_axil_if: an AXI4-Lite
// master that issues AW and W in any order or in one cycle, AR alongside a write, and holds
// BREADY or RREADY low at random, and a pipelined master; stand-ins of every table owner
// (ita_ctrl_tbl_resp); the register model and the fast-path model; one class per phase
// (ita_ctrl_test lists them). Expected values come from the models of this bench, the register
// table and the stand-ins, never from the design (TBL_OWNED, TBL_ABORTABLE: the bench's). This
// module holds the clocks, the DUT, the AXI4-Lite protocol assertions and the cycle watchdogs:
// the bus's (an outstanding access without a response for WATCHDOG_CYCLES), the whole test's
// (TEST_CYCLES control cycles) and a simulation time limit; the driver has the per-access one.
// Configuration: parameter CONFIG_SEL (0 Edge-switch, 1 Lab-min). Plusargs: +SEED=<n> (else
// +verilator+seed+<n>), +test_name=<name> (the verdict line: PASS <name> / FAIL <name>: ...).
module ita_ctrl_tb #(
    parameter int unsigned CONFIG_SEL = 0
);
  import ita_pkg::*;
  import ita_ub_pkg::*;
  import ita_reg_addr_pkg::*;
  import ita_ctrl_tb_pkg::*;

  localparam ita_cfg_t CFG = ita_cfg_get(ita_config_e'(CONFIG_SEL));
  localparam int unsigned NA = CFG.num_ports + 1;

  logic ctrl_clk;
  logic core_clk;

  ita_ctrl_if cif (
      .ctrl_clk(ctrl_clk),
      .core_clk(core_clk)
  );

  ita_axil_if axil (.clk(ctrl_clk));
  assign axil.rst_n = cif.ctrl_rst_n;

  initial begin
    ctrl_clk = 1'b0;
    forever #(CTRL_HALF_PS) ctrl_clk = !ctrl_clk;
  end

  // The core clock stops low when core_run is cleared; core_half_ps may change at run time.
  initial begin
    core_clk = 1'b0;
    #(CORE_PHASE_PS);
    forever begin
      #(cif.core_half_ps);
      if (cif.core_run || core_clk) core_clk = !core_clk;
    end
  end

  ita_ctrl #(
      .CFG          (CFG),
      .TBL_OWNED    (BENCH_OWNED),
      .TBL_ABORTABLE(BENCH_ABORTABLE)
  ) dut (
      .i_ctrl_clk    (ctrl_clk),
      .i_ctrl_rst_n  (cif.ctrl_rst_n),
      .i_axil_rst_n  (cif.ctrl_rst_n),
      .i_core_clk    (core_clk),
      .i_core_rst_n  (cif.core_rst_n),
      .i_axil_awaddr (axil.awaddr),
      .i_axil_awprot (axil.awprot),
      .i_axil_awvalid(axil.awvalid),
      .o_axil_awready(axil.awready),
      .i_axil_wdata  (axil.wdata),
      .i_axil_wstrb  (axil.wstrb),
      .i_axil_wvalid (axil.wvalid),
      .o_axil_wready (axil.wready),
      .o_axil_bresp  (axil.bresp),
      .o_axil_bvalid (axil.bvalid),
      .i_axil_bready (axil.bready),
      .i_axil_araddr (axil.araddr),
      .i_axil_arprot (axil.arprot),
      .i_axil_arvalid(axil.arvalid),
      .o_axil_arready(axil.arready),
      .o_axil_rdata  (axil.rdata),
      .o_axil_rresp  (axil.rresp),
      .o_axil_rvalid (axil.rvalid),
      .i_axil_rready (axil.rready),
      .o_irq         (axil.irq),
      .o_tbl_req     (cif.tbl_req),
      .i_tbl_rsp     (cif.tbl_rsp),
      .o_port_cfg    (cif.port_cfg[NA-1:0]),
      .o_miss_policy (cif.miss_policy),
      .o_adm_cfg     (cif.adm_cfg),
      .i_adm_used    (cif.adm_used),
      .i_adm_cpu_used(cif.adm_cpu_used),
      .i_free_cells  (cif.free_cells),
      .o_q_stop      (),
      .o_flush_go    (),
      .o_flush_qid   (),
      .i_flush_busy  (cif.flush_busy),
      .i_flush_done  (cif.flush_done),
      .i_flush_reject(cif.flush_reject),
      .i_flush_pkts  (cif.flush_pkts),
      .o_age_cfg     (cif.age_cfg),
      .i_learn_stats (cif.learn_stats),
      .i_learn_lost  (cif.learn_lost),
      .i_insert_fail (cif.insert_fail),
      .i_evt_idrop   (cif.evt_idrop),
      .i_evt_drop    (cif.evt_drop),
      .o_snap_go     (cif.snap_go),
      .o_snap_clear  (cif.snap_clear),
      .i_snap_done   (cif.snap_done),
      .o_router_mac  (),
      .o_l3_cfg      (),
      .i_l3_ready    (cif.l3_ready),
      .o_sched_cfg   (),
      .o_edit_cfg    (),
      .o_acl_cfg     (),
      .o_hash_cfg    (),
      .i_acl_status  (2'b01),
      .o_mcast_cfg   (),
      .i_mcast_ready (cif.mcast_ready),
      .i_obs_irq     (cif.obs_irq),
      .o_obs_addr    (obs_addr),
      .o_obs_wr      (obs_wr),
      .o_obs_wdata   (obs_wdata),
      .o_obs_wstrb   (obs_wstrb),
      .i_obs_rdata   (obs_rdata),
      .i_obs_mapped  (obs_mapped)
  );

  // The observability unit's register block on the control unit's observability port (its
  // capture and tracer status inputs and the capture trigger's freeze input driven by the
  // bench), so that the 0x0B00 - 0x0CFF registers answer as in the block.
  logic [ita_ctrl_pkg::OBS_ADDR_W-1:0] obs_addr;
  logic                                obs_wr;
  logic [                        31:0] obs_wdata;
  logic [                         3:0] obs_wstrb;
  logic [                        31:0] obs_rdata;
  logic                                obs_mapped;

  ita_obs_regs u_obs_regs (
      .i_clk          (core_clk),
      .i_rst_n        (cif.core_rst_n),
      .i_addr         (obs_addr),
      .i_wr           (obs_wr),
      .i_wdata        (obs_wdata),
      .i_wstrb        (obs_wstrb),
      .o_rdata        (obs_rdata),
      .o_mapped       (obs_mapped),
      .i_freeze_set   (cif.freeze_set),
      .o_frozen       (cif.frozen),
      .o_hist_cfg     (),
      .o_cap_arm      (),
      .o_cap_stop     (),
      .o_cap_cfg      (),
      .o_cap_match    (),
      .o_cap_mask     (),
      .i_cap_status   (cif.cap_status),
      .o_trace_enable (),
      .o_trace_clear  (),
      .o_trace_timeout(),
      .i_trace_status (cif.trace_status)
  );

  // ------------------------------------------------------------------------------------------
  // Watchdog, AXI4-Lite protocol assertions (slave side)
  // ------------------------------------------------------------------------------------------

  always @(posedge ctrl_clk) begin
    if (axil.idle_cycles > WATCHDOG_CYCLES)
      ita_ub::finish_fail(
          $sformatf("watchdog: no AXI response for %0d control cycles (deadlock)", axil.idle_cycles
          ));
    ita_ub::cycle_limit(axil.cyc, TEST_CYCLES, "control");
  end

  property p_hold_addr(logic valid, logic ready, logic [15:0] payload);
    @(posedge ctrl_clk) disable iff (!cif.ctrl_rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty
  a_aw_hold :
  assert property (p_hold_addr(axil.awvalid, axil.awready, axil.awaddr))
  else ita_ub::fail("AW: valid or address changed while stalled");
  a_ar_hold :
  assert property (p_hold_addr(axil.arvalid, axil.arready, axil.araddr))
  else ita_ub::fail("AR: valid or address changed while stalled");
  a_w_hold :
  assert property (@(posedge ctrl_clk) disable iff (!cif.ctrl_rst_n)
      axil.wvalid && !axil.wready |=> axil.wvalid && $stable(
      axil.wdata
  ) && $stable(
      axil.wstrb
  ))
  else ita_ub::fail("W: valid or data changed while stalled");
  a_b_hold :
  assert property (@(posedge ctrl_clk) disable iff (!cif.ctrl_rst_n)
      axil.bvalid && !axil.bready |=> axil.bvalid && $stable(
      axil.bresp
  ))
  else ita_ub::fail("B: valid or response changed while stalled");
  a_r_hold :
  assert property (@(posedge ctrl_clk) disable iff (!cif.ctrl_rst_n)
      axil.rvalid && !axil.rready |=> axil.rvalid && $stable(
      axil.rdata
  ) && $stable(
      axil.rresp
  ))
  else ita_ub::fail("R: valid, data or response changed while stalled");
  a_b_after_aw_w :
  assert property (@(posedge ctrl_clk) disable iff (!cif.ctrl_rst_n)
      axil.bvalid |-> (axil.n_aw > axil.n_b) && (axil.n_w > axil.n_b))
  else ita_ub::fail("B: write response without its address and data");
  a_r_after_ar :
  assert property (@(posedge ctrl_clk) disable iff (!cif.ctrl_rst_n)
      axil.rvalid |-> axil.n_ar > axil.n_r)
  else ita_ub::fail("R: read response without its address");
  a_bresp_code :
  assert property (@(posedge ctrl_clk) disable iff (!cif.ctrl_rst_n)
      axil.bvalid |-> axil.bresp inside {OKAY, SLVERR})
  else ita_ub::fail("B: response code neither OKAY nor SLVERR");
  a_rresp_code :
  assert property (@(posedge ctrl_clk) disable iff (!cif.ctrl_rst_n)
      axil.rvalid |-> axil.rresp inside {OKAY, SLVERR})
  else ita_ub::fail("R: response code neither OKAY nor SLVERR");
  a_slave_known :
  assert property (@(posedge ctrl_clk) disable iff (!cif.ctrl_rst_n) !$isunknown(
      {axil.awready, axil.wready, axil.arready, axil.bvalid, axil.rvalid, axil.irq}
  ))
  else ita_ub::fail("AXI ready/valid or o_irq unknown out of reset");
  a_rdata_known :
  assert property (@(posedge ctrl_clk) disable iff (!cif.ctrl_rst_n) axil.rvalid |-> !$isunknown(
      axil.rdata
  ))
  else ita_ub::fail("R: read data unknown");
  a_tbl_req_known :
  assert property (@(posedge core_clk) disable iff (!cif.core_rst_n) !$isunknown(cif.tbl_req.valid))
  else ita_ub::fail("table request valid unknown out of reset");

  // ------------------------------------------------------------------------------------------
  // Main
  // ------------------------------------------------------------------------------------------

  initial begin
    ita_ctrl_env  env;
    ita_ctrl_test test;
    ita_ub::max_print = 40;
    env               = new(cif, axil, CFG);
    test              = new(env);
    test.run();
  end
  initial ita_ub::time_limit(50ms);

endmodule
