// ita_ctrl_axil_pipe: pipelined AXI4-Lite master of the control testbench. A run posts a list
// of writes and a list of reads back to back, each channel in its own thread (AW, W, B, AR, R),
// with up to max_w writes and max_r reads outstanding (more than the slave holds, so that its
// readies limit them), VALID offered with k_valid_pct per cycle (the first burst of each
// direction at once, writes from w_delay cycles on) and BREADY / RREADY with k_bready_pct /
// k_rready_pct; each response is recorded with the access it answers in order
// (AXI4-Lite: write responses in the order of the writes, read data in the order of the reads).
// stop ends every thread at the next falling edge with every VALID low (the caller asserts the
// control reset in the same cycle). Signals are driven just after a falling edge of the control
// clock and readies looked at 1 ps later (as ita_ctrl_axil_drv). A run that takes more than
// limit control cycles ends the test with a FAIL line. Records the most accesses of each
// direction seen outstanding (address handshake done, response not yet).
class ita_ctrl_axil_pipe;
  typedef struct {
    logic [15:0]     addr;
    logic [31:0]     data;    // write data, or the read data received
    logic [3:0]      strb;
    logic [1:0]      resp;
    bit              done;
    longint unsigned t_addr;  // $time of the address handshake's cycle
    longint unsigned t_resp;  // $time of the response handshake's cycle
  } acc_t;

  virtual ita_axil_if vif;
  acc_t               wr          [$];
  acc_t               rd          [$];
  int unsigned        max_w            = 12;
  int unsigned        max_r            = 12;
  int unsigned        k_valid_pct      = 100;
  int unsigned        k_bready_pct     = 100;
  int unsigned        k_rready_pct     = 100;
  bit                 stop             = 1'b0;
  int unsigned        burst            = 0;  // the first addresses of each direction at once
  int unsigned        w_delay          = 0;  // control cycles before the first write
  int unsigned        n_aw;
  int unsigned        n_w;
  int unsigned        n_b;
  int unsigned        n_ar;
  int unsigned        n_r;
  int unsigned        max_out_w        = 0;
  int unsigned        max_out_r        = 0;
  longint unsigned    start_cyc;
  longint unsigned    limit            = 40_000;

  function new(virtual ita_axil_if vif);
    this.vif = vif;
  endfunction

  function automatic void clear();
    wr.delete();
    rd.delete();
    stop    = 1'b0;
    burst   = 0;
    w_delay = 0;
    n_aw    = 0;
    n_w     = 0;
    n_b     = 0;
    n_ar    = 0;
    n_r     = 0;
  endfunction

  function automatic void add_write(logic [15:0] a, logic [31:0] d, logic [3:0] s);
    acc_t x;
    x = '{addr: a, data: d, strb: s, resp: 2'bxx, done: 1'b0, t_addr: 0, t_resp: 0};
    wr.push_back(x);
  endfunction

  function automatic void add_read(logic [15:0] a);
    acc_t x;
    x = '{addr: a, data: 'x, strb: 4'h0, resp: 2'bxx, done: 1'b0, t_addr: 0, t_resp: 0};
    rd.push_back(x);
  endfunction

  function automatic void watch(string what);
    if (vif.cyc - start_cyc > limit)
      ita_ub::finish_fail($sformatf(
                          "pipelined master: %s not done within %0d control cycles", what, limit));
  endfunction

  // AW (w) or AR: the addresses of the list in order, each held until its ready.
  task automatic addr_thread(input bit w);
    if (w) repeat (w_delay) @(negedge vif.clk);
    while ((w ? n_aw < wr.size() : n_ar < rd.size()) && !stop) begin
      @(negedge vif.clk);
      if (w) vif.awvalid = 1'b0;
      else vif.arvalid = 1'b0;
      watch(w ? "writes" : "reads");
      if (stop) break;
      if ((w ? n_aw - n_b >= max_w : n_ar - n_r >= max_r) ||
          ((w ? n_aw : n_ar) >= burst && $urandom_range(
              99
          ) >= k_valid_pct))
        continue;
      if (w) begin
        vif.awaddr  = wr[n_aw].addr;
        vif.awprot  = 3'($urandom);
        vif.awvalid = 1'b1;
      end else begin
        vif.araddr  = rd[n_ar].addr;
        vif.arprot  = 3'($urandom);
        vif.arvalid = 1'b1;
      end
      #1;
      while (!(w ? vif.awready : vif.arready) && !stop) begin
        @(negedge vif.clk);
        watch(w ? "AWREADY" : "ARREADY");
        #1;
      end
      if (stop) break;
      if (w) begin
        wr[n_aw].t_addr = $time;
        n_aw++;
        if (n_aw - n_b > max_out_w) max_out_w = n_aw - n_b;
      end else begin
        rd[n_ar].t_addr = $time;
        n_ar++;
        if (n_ar - n_r > max_out_r) max_out_r = n_ar - n_r;
      end
    end
    @(negedge vif.clk);
    if (w) vif.awvalid = 1'b0;
    else vif.arvalid = 1'b0;
  endtask

  task automatic w_thread();
    repeat (w_delay) @(negedge vif.clk);
    while (n_w < wr.size() && !stop) begin
      @(negedge vif.clk);
      vif.wvalid = 1'b0;
      if (stop) break;
      if (n_w - n_b >= max_w || (n_w >= burst && $urandom_range(99) >= k_valid_pct)) continue;
      vif.wdata  = wr[n_w].data;
      vif.wstrb  = wr[n_w].strb;
      vif.wvalid = 1'b1;
      #1;
      while (!vif.wready && !stop) begin
        @(negedge vif.clk);
        #1;
      end
      if (stop) break;
      n_w++;
    end
    @(negedge vif.clk);
    vif.wvalid = 1'b0;
  endtask

  // B (w) or R: each response taken in order, READY offered per the knobs.
  task automatic resp_thread(input bit w);
    while ((w ? n_b < wr.size() : n_r < rd.size()) && !stop) begin
      @(negedge vif.clk);
      if (w) vif.bready = ($urandom_range(99) < k_bready_pct);
      else vif.rready = ($urandom_range(99) < k_rready_pct);
      #1;
      if (stop) break;
      if (w && vif.bvalid && vif.bready) begin
        wr[n_b].resp   = vif.bresp;
        wr[n_b].t_resp = $time;
        wr[n_b].done   = 1'b1;
        n_b++;
      end
      if (!w && vif.rvalid && vif.rready) begin
        rd[n_r].data   = vif.rdata;
        rd[n_r].resp   = vif.rresp;
        rd[n_r].t_resp = $time;
        rd[n_r].done   = 1'b1;
        n_r++;
      end
    end
    @(negedge vif.clk);
    if (w) vif.bready = 1'b0;
    else vif.rready = 1'b0;
  endtask

  // Posts every access of the lists; returns when all are answered or stop was set.
  task automatic run();
    start_cyc = vif.cyc;
    fork
      addr_thread(1'b1);
      w_thread();
      resp_thread(1'b1);
      addr_thread(1'b0);
      resp_thread(1'b0);
    join
  endtask
endclass
