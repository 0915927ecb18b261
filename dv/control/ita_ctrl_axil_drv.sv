// ita_ctrl_axil_drv: AXI4-Lite master of the control testbench. One write and one read may
// run at once (write() and read() in a fork). Every signal is driven just after a falling edge
// of the control clock and ready/valid are looked at 1 ps later, so a handshake seen there
// happens at the next rising edge. Knobs of the next access: delays before AWVALID, WVALID and
// ARVALID, the chance of BREADY/RREADY high in a cycle, BREADY held low until the read data has
// arrived (RREADY until the write response), AR issued only once BVALID is up (AW and W only
// once RVALID is up). Records the cycles from the address to the response. Protocol checks of
// the slave's side are the assertions of the bench top. The access watchdog of this class ends
// the run with a FAIL line when a ready or a response takes more than k_resp_limit control
// cycles: ACCESS_CYCLES by default (longer than the table-access timeout, shorter than the
// control-side timeout), CTRL_TIMEOUT + 64 for an access that is to end in that timeout.
class ita_ctrl_axil_drv;
  virtual ita_axil_if vif;

  // Knobs of the next write and read (one write and one read may run at once).
  int unsigned k_aw_delay = 0;  // falling edges before AWVALID
  int unsigned k_w_delay = 0;  // falling edges before WVALID
  int unsigned k_ar_delay = 0;
  int unsigned k_bready_pct = 100;  // chance of BREADY high in a cycle
  int unsigned k_rready_pct = 100;
  bit k_b_wait_read = 1'b0;  // hold BREADY low until the read data has arrived
  bit k_r_wait_write = 1'b0;  // hold RREADY low until the write response has arrived
  bit k_ar_after_bvalid = 1'b0;  // issue AR only once BVALID is up
  bit k_wr_after_rvalid = 1'b0;  // issue AW and W only once RVALID is up
  int unsigned k_resp_limit = ACCESS_CYCLES;  // control cycles the access watchdog allows
  bit read_done_flag = 1'b0;
  bit write_done_flag = 1'b0;
  // Results of the last write and read.
  longint unsigned last_b_valid_time = 0;  // $time at which BVALID was first seen
  longint unsigned last_b_cycles = 0;  // control cycles from the later of AW/W to BVALID
  longint unsigned last_r_cycles = 0;  // control cycles from AR to RVALID
  longint unsigned last_r_valid_time = 0;  // $time at which RVALID was first seen

  task automatic send_aw(input logic [15:0] addr, output longint unsigned hs_cyc);
    longint unsigned since;
    repeat (k_aw_delay) @(negedge vif.clk);
    while (k_wr_after_rvalid && !vif.rvalid) @(negedge vif.clk);
    vif.awaddr  = addr;
    vif.awprot  = 3'($urandom);
    vif.awvalid = 1'b1;
    since       = vif.cyc;
    #1;
    while (!vif.awready) begin
      watch(since, $sformatf("write %04h: AWREADY", addr));
      @(negedge vif.clk);
      #1;
    end
    hs_cyc = vif.cyc;
    @(negedge vif.clk);
    vif.awvalid = 1'b0;
    vif.awaddr  = 16'($urandom);
  endtask

  task automatic send_w(input logic [31:0] data, input logic [3:0] strb,
                        output longint unsigned hs_cyc);
    longint unsigned since;
    repeat (k_w_delay) @(negedge vif.clk);
    while (k_wr_after_rvalid && !vif.rvalid) @(negedge vif.clk);
    vif.wdata  = data;
    vif.wstrb  = strb;
    vif.wvalid = 1'b1;
    since      = vif.cyc;
    #1;
    while (!vif.wready) begin
      watch(since, "write: WREADY");
      @(negedge vif.clk);
      #1;
    end
    hs_cyc = vif.cyc;
    @(negedge vif.clk);
    vif.wvalid = 1'b0;
    vif.wdata  = $urandom;
  endtask

  // One write; it ends just after a falling edge of the control clock.
  task automatic write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic [1:0] resp);
    longint unsigned aw_cyc;
    longint unsigned w_cyc;
    bit              seen;
    bit              hold_for_read;
    int unsigned     pct;
    // Every signal changes just after a falling edge (the caller may come at any time).
    @(negedge vif.clk);
    hold_for_read   = k_b_wait_read;
    pct             = k_bready_pct;
    write_done_flag = 1'b0;
    vif.bready      = (!hold_for_read && $urandom_range(99) < pct);
    fork
      send_aw(addr, aw_cyc);
      send_w(data, strb, w_cyc);
    join
    seen = 1'b0;
    // Now just after a falling edge: offer BREADY per the knobs until the handshake.
    forever begin
      #1;
      if (vif.bvalid && !seen) begin
        seen              = 1'b1;
        last_b_valid_time = $time;
        last_b_cycles     = vif.cyc - ((aw_cyc > w_cyc) ? aw_cyc : w_cyc);
      end
      if (vif.bvalid && vif.bready) break;
      if (!seen) watch((aw_cyc > w_cyc) ? aw_cyc : w_cyc, $sformatf("write %04h: BVALID", addr));
      @(negedge vif.clk);
      vif.bready = (!(hold_for_read && !read_done_flag) && $urandom_range(99) < pct);
    end
    resp            = vif.bresp;
    write_done_flag = 1'b1;
    @(negedge vif.clk);
    vif.bready = ($urandom_range(99) < 50);
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
    longint unsigned ar_cyc;
    bit              seen;
    bit              hold_for_write;
    int unsigned     pct;
    @(negedge vif.clk);
    hold_for_write = k_r_wait_write;
    pct            = k_rready_pct;
    read_done_flag = 1'b0;
    vif.rready     = (!hold_for_write && $urandom_range(99) < pct);
    repeat (k_ar_delay) @(negedge vif.clk);
    while (k_ar_after_bvalid && !vif.bvalid) @(negedge vif.clk);
    vif.araddr  = addr;
    vif.arprot  = 3'($urandom);
    vif.arvalid = 1'b1;
    ar_cyc      = vif.cyc;
    #1;
    while (!vif.arready) begin
      watch(ar_cyc, $sformatf("read %04h: ARREADY", addr));
      @(negedge vif.clk);
      #1;
    end
    ar_cyc = vif.cyc;
    @(negedge vif.clk);
    vif.arvalid = 1'b0;
    vif.araddr  = 16'($urandom);
    vif.rready  = (!(hold_for_write && !write_done_flag) && $urandom_range(99) < pct);
    seen        = 1'b0;
    forever begin
      #1;
      if (vif.rvalid && !seen) begin
        seen              = 1'b1;
        last_r_cycles     = vif.cyc - ar_cyc;
        last_r_valid_time = $time;
      end
      if (vif.rvalid && vif.rready) break;
      if (!seen) watch(ar_cyc, $sformatf("read %04h: RVALID", addr));
      @(negedge vif.clk);
      vif.rready = (!(hold_for_write && !write_done_flag) && $urandom_range(99) < pct);
    end
    data           = vif.rdata;
    resp           = vif.rresp;
    read_done_flag = 1'b1;
    @(negedge vif.clk);
    vif.rready = ($urandom_range(99) < 50);
  endtask

  // Random knobs for one access of each direction (no holds that wait for each other).
  function automatic void random_knobs();
    k_aw_delay        = ($urandom_range(3) == 0) ? $urandom_range(6) : 0;
    k_w_delay         = ($urandom_range(3) == 0) ? $urandom_range(6) : 0;
    k_ar_delay        = $urandom_range(2);
    k_bready_pct      = ($urandom_range(1) == 0) ? 100 : 10 + $urandom_range(80);
    k_rready_pct      = ($urandom_range(1) == 0) ? 100 : 10 + $urandom_range(80);
    k_b_wait_read     = 1'b0;
    k_r_wait_write    = 1'b0;
    k_ar_after_bvalid = 1'b0;
    k_wr_after_rvalid = 1'b0;
    k_resp_limit      = ACCESS_CYCLES;
  endfunction

  // The access watchdog: a ready or a response still missing k_resp_limit control cycles
  // after since (the cycle of VALID, or of the address handshake) ends the run.
  function automatic void watch(longint unsigned since, string what);
    if (vif.cyc - since > longint'(k_resp_limit))
      ita_ub::finish_fail($sformatf(
                          "access watchdog: %s not within %0d control cycles", what, k_resp_limit));
  endfunction

  function new(virtual ita_axil_if vif);
    this.vif = vif;
  endfunction
endclass
