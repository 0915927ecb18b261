// ita_axil_master: AXI4-Lite master of the control link, one access at a time.
// Every channel gets a random delay of 0..max_delay control cycles before its valid (the
// write address and write data channels independently, so either may come first), and B and R
// get a random ready. Checks the slave's side of the protocol: no write response before both
// the address and the data transferred, no read data before the address, valid held and
// payload stable until ready. An access not answered within timeout_cycles is an error, but
// the handshake stays legal: a valid is never withdrawn before its ready (only a control reset
// ends it) and the master keeps waiting for the response, so the watchdog of the test ends a
// run whose slave never answers.
class ita_axil_master;
  virtual ita_axil_if vif;
  int unsigned        max_delay      = 3;
  int unsigned        ready_pct      = 70;
  int unsigned        timeout_cycles = 20000;
  semaphore           lock;
  longint unsigned    n_writes       = 0;
  longint unsigned    n_reads        = 0;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  function new(virtual ita_axil_if vif);
    this.vif = vif;
    lock     = new(1);
  endfunction

  task automatic idle();
    vif.cb.awvalid <= 1'b0;
    vif.cb.wvalid  <= 1'b0;
    vif.cb.arvalid <= 1'b0;
    vif.cb.bready  <= 1'b0;
    vif.cb.rready  <= 1'b0;
    vif.cb.awaddr  <= 16'($urandom());
    vif.cb.araddr  <= 16'($urandom());
    vif.cb.wdata   <= $urandom();
    vif.cb.wstrb   <= 4'($urandom());
    vif.cb.awprot  <= 3'b000;
    vif.cb.arprot  <= 3'b000;
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic [1:0] resp);
    bit          aw_done;
    bit          w_done;
    bit          b_done;
    bit          ok;
    int unsigned waited;
    lock.get();
    // Start on a clocking event: a clocking-block drive issued between events takes effect at
    // the next event, where the handshake loops below already sample ready, and a second drive
    // issued at that event would replace it unseen.
    @(vif.cb);
    aw_done = 1'b0;
    w_done  = 1'b0;
    b_done  = 1'b0;
    ok      = 1'b1;
    resp    = RESP_SLVERR;
    fork
      begin : aw_channel
        repeat ($urandom_range(max_delay)) @(vif.cb);
        vif.cb.awaddr  <= addr;
        vif.cb.awprot  <= 3'b000;
        vif.cb.awvalid <= 1'b1;
        waited = 0;
        do begin
          @(vif.cb);
          waited++;
          if (waited == timeout_cycles) begin
            ita_log::error($sformatf(
                           "AXI write 0x%04x: no AWREADY in %0d cycles", addr, timeout_cycles));
          end
        end while (!vif.cb.awready && vif.cb.rst_n);
        vif.cb.awvalid <= 1'b0;
        aw_done = vif.cb.awready;
      end
      begin : w_channel
        int unsigned wt;
        repeat ($urandom_range(max_delay)) @(vif.cb);
        vif.cb.wdata  <= data;
        vif.cb.wstrb  <= strb;
        vif.cb.wvalid <= 1'b1;
        wt = 0;
        do begin
          @(vif.cb);
          wt++;
          if (wt == timeout_cycles) begin
            ita_log::error($sformatf(
                           "AXI write 0x%04x: no WREADY in %0d cycles", addr, timeout_cycles));
          end
        end while (!vif.cb.wready && vif.cb.rst_n);
        vif.cb.wvalid <= 1'b0;
        w_done = vif.cb.wready;
      end
      begin : b_early_check
        // The response must not come before both transfers.
        while (!(aw_done && w_done)) begin
          @(vif.cb);
          if (vif.cb.bvalid && !(aw_done && w_done)) begin
            ita_log::error($sformatf("AXI write 0x%04x: BVALID before AW and W completed", addr));
            ok = 1'b0;
            break;
          end
          if (!vif.cb.rst_n) break;
        end
      end
    join
    if (!(aw_done && w_done)) begin
      ita_log::error($sformatf("AXI write 0x%04x: AW/W handshake ended by a reset", addr));
      idle();
      lock.put();
      return;
    end
    wait_b(addr, resp);
    n_writes++;
    lock.put();
  endtask

  task automatic wait_b(input logic [15:0] addr, output logic [1:0] resp);
    bit                cur_ready;
    bit                seen;
    logic        [1:0] s_resp;
    int unsigned       waited;
    cur_ready = 1'b0;
    seen      = 1'b0;
    waited    = 0;
    resp      = RESP_SLVERR;
    forever begin
      cur_ready = ($urandom_range(99) < ready_pct);
      vif.cb.bready <= cur_ready;
      @(vif.cb);
      waited++;
      if (seen && !vif.cb.bvalid) begin
        ita_log::error($sformatf("AXI write 0x%04x: BVALID withdrawn", addr));
      end
      if (seen && vif.cb.bvalid && vif.cb.bresp != s_resp) begin
        ita_log::error($sformatf("AXI write 0x%04x: BRESP changed while stalled", addr));
      end
      if (vif.cb.bvalid) begin
        seen   = 1'b1;
        s_resp = vif.cb.bresp;
      end
      if (vif.cb.bvalid && cur_ready) begin
        resp = vif.cb.bresp;
        break;
      end
      if (waited == timeout_cycles) begin
        ita_log::error($sformatf(
                       "AXI write 0x%04x: no write response in %0d cycles", addr, timeout_cycles));
      end
      if (!vif.cb.rst_n) break;
    end
    vif.cb.bready <= 1'b0;
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
    bit                 ar_done;
    bit                 cur_ready;
    bit                 seen;
    logic        [31:0] s_data;
    logic        [ 1:0] s_resp;
    int unsigned        waited;
    lock.get();
    // Start on a clocking event: a clocking-block drive issued between events takes effect at
    // the next event, where the handshake loops below already sample ready, and a second drive
    // issued at that event would replace it unseen.
    @(vif.cb);
    data = '0;
    resp = RESP_SLVERR;
    repeat ($urandom_range(max_delay)) @(vif.cb);
    vif.cb.araddr  <= addr;
    vif.cb.arprot  <= 3'b000;
    vif.cb.arvalid <= 1'b1;
    waited = 0;
    do begin
      @(vif.cb);
      waited++;
      if (vif.cb.rvalid) begin
        ita_log::error($sformatf("AXI read 0x%04x: RVALID before the address", addr));
      end
      if (waited == timeout_cycles) begin
        ita_log::error($sformatf("AXI read 0x%04x: no ARREADY in %0d cycles", addr, timeout_cycles
                       ));
      end
    end while (!vif.cb.arready && vif.cb.rst_n);
    vif.cb.arvalid <= 1'b0;
    ar_done = vif.cb.arready;
    if (!ar_done) begin
      ita_log::error($sformatf("AXI read 0x%04x: AR handshake ended by a reset", addr));
      lock.put();
      return;
    end
    seen   = 1'b0;
    waited = 0;
    forever begin
      cur_ready = ($urandom_range(99) < ready_pct);
      vif.cb.rready <= cur_ready;
      @(vif.cb);
      waited++;
      if (seen && !vif.cb.rvalid)
        ita_log::error($sformatf("AXI read 0x%04x: RVALID withdrawn", addr));
      if (seen && vif.cb.rvalid && (vif.cb.rdata != s_data || vif.cb.rresp != s_resp)) begin
        ita_log::error($sformatf("AXI read 0x%04x: R payload changed while stalled", addr));
      end
      if (vif.cb.rvalid) begin
        seen   = 1'b1;
        s_data = vif.cb.rdata;
        s_resp = vif.cb.rresp;
      end
      if (vif.cb.rvalid && cur_ready) begin
        data = vif.cb.rdata;
        resp = vif.cb.rresp;
        break;
      end
      if (waited == timeout_cycles) begin
        ita_log::error($sformatf("AXI read 0x%04x: no read data in %0d cycles", addr, timeout_cycles
                       ));
      end
      if (!vif.cb.rst_n) break;
    end
    vif.cb.rready <= 1'b0;
    n_reads++;
    lock.put();
  endtask
endclass
