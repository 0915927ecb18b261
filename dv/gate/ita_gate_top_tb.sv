`timescale 1ns / 10ps
// ita_gate_top_tb: top-level test of the synthesized netlist of ita_switch_top (NP MAC ports;
// Icarus, every register and memory at X at the start), through the block's ports only. Plays
// the cases file of +cases=<file> (dv/corpus/gen_gate_cases.py): AXI4-Lite writes, reads
// checked against value and mask, and polls, in file order (control clock); frames on every
// MAC port and the CPU inject port (port and CPU clocks, every port at once within a traffic
// record, IDLE_GAP cycles between two frames of a port); and the frames every egress port and
// the CPU trap port must send, compared byte for byte (but the bytes a record skips), in file
// order within a group, within the record's timeout in core cycles. A frame that matches no
// expected frame, an expected frame not seen, a wrong tkeep, an AXI4-Lite response other than
// OKAY, a read or poll mismatch, a handshake or poll timeout, an unknown BVALID or RVALID
// while a response is awaited (the records stop there) and an unknown control output (from
// the reset release on, at every core-clock fall) are errors. Sinks are always ready, no
// pause. Every clock runs at its stated frequency, each MAC port clock with its own phase;
// every reset is held low for RESET_CTRL_CYCLES control cycles and released together.
// Ends with "gate_top PASS: ..." or "gate_top FAIL: <errors> errors" ($fatal, non-zero exit;
// +max_errors=<n> ends the run at its n-th error).
module ita_gate_top_tb #(
    parameter int unsigned NP                 = 4,
    parameter int unsigned RESET_CTRL_CYCLES  = 4,
    parameter int unsigned IDLE_GAP           = 8,
    parameter int unsigned SETTLE_CORE_CYCLES = 500
);

  // Half periods in ns: core 625 MHz, MAC port and CPU 390.625 MHz, control 200 MHz.
  localparam real CoreHalf = 0.8;
  localparam real PortHalf = 1.28;
  localparam real CtrlHalf = 2.5;
  // Inputs change at a clock's fall; outputs are sampled this share of a half period later,
  // just before the rise that takes them.
  localparam real SampleAt = 0.8;
  localparam int unsigned NA = NP + 1;
  localparam int unsigned MaxFrames = 128;
  localparam int unsigned MaxBytes = 65536;
  localparam int unsigned MaxFrameBytes = 2048;
  localparam int unsigned AxiTimeout = 20000;
  localparam int unsigned MaxReports = 20;
  localparam int unsigned NameBits = 8 * 40;

  // ------------------------------------------------------------------------------------------
  // Clocks and resets
  // ------------------------------------------------------------------------------------------

  logic                 core_clk = 1'b0;
  logic                 ctrl_clk = 1'b0;
  logic                 cpu_clk = 1'b0;
  logic        [NP-1:0] port_clk = '0;
  logic                 rst_n = 1'b0;
  logic                 released = 1'b0;
  int unsigned          core_cycles = 0;

  always #(CoreHalf) core_clk = !core_clk;
  always #(CtrlHalf) ctrl_clk = !ctrl_clk;

  initial begin
    #0.05;
    forever #(PortHalf) cpu_clk = !cpu_clk;
  end

  for (genvar port = 0; port < NP; port++) begin : g_port_clk
    initial begin
      #(0.13 + 0.29 * port);
      forever #(PortHalf) port_clk[port] = !port_clk[port];
    end
  end

  always @(posedge core_clk) begin
    if (released) begin
      core_cycles <= core_cycles + 1;
    end
  end

  // A progress line every ProgressCycles core cycles (a gate-level run takes minutes).
  localparam int unsigned ProgressCycles = 2000;

  always @(negedge core_clk) begin
    if (released && core_cycles != 0 && core_cycles % ProgressCycles == 0) begin
      $display("gate_top: core cycle %0d", core_cycles);
      $fflush();
    end
  end

  // ------------------------------------------------------------------------------------------
  // Design under test
  // ------------------------------------------------------------------------------------------

  logic [     63:0] drv_tdata           [NA];
  logic [      7:0] drv_tkeep           [NA];
  logic [   NA-1:0] drv_tlast = '0;
  logic [   NA-1:0] drv_tvalid = '0;
  logic [NP*64-1:0] i_rx_tdata;
  logic [ NP*8-1:0] i_rx_tkeep;
  logic [   NP-1:0] o_rx_tready;
  logic [NP*64-1:0] o_tx_tdata;
  logic [ NP*8-1:0] o_tx_tkeep;
  logic [   NP-1:0] o_tx_tlast;
  logic [   NP-1:0] o_tx_tvalid;
  logic             o_cpu_rx_tready;
  logic [     63:0] o_cpu_tx_tdata;
  logic [      7:0] o_cpu_tx_tkeep;
  logic             o_cpu_tx_tlast;
  logic             o_cpu_tx_tvalid;
  logic [     15:0] axil_awaddr = '0;
  logic             axil_awvalid = 1'b0;
  logic             o_axil_awready;
  logic [     31:0] axil_wdata = '0;
  logic             axil_wvalid = 1'b0;
  logic             o_axil_wready;
  logic [      1:0] o_axil_bresp;
  logic             o_axil_bvalid;
  logic [     15:0] axil_araddr = '0;
  logic             axil_arvalid = 1'b0;
  logic             o_axil_arready;
  logic [     31:0] o_axil_rdata;
  logic [      1:0] o_axil_rresp;
  logic             o_axil_rvalid;
  logic             o_irq;

  for (genvar port = 0; port < NP; port++) begin : g_rx_pack
    assign i_rx_tdata[port*64+:64] = drv_tdata[port];
    assign i_rx_tkeep[port*8+:8]   = drv_tkeep[port];
  end

  // The netlist has no parameter; the RTL (ITA_GATE_RTL) is set to Lab-min below.
  ita_switch_top u_dut (
      .i_core_clk     (core_clk),
      .i_core_rst_n   (rst_n),
      .i_ctrl_clk     (ctrl_clk),
      .i_ctrl_rst_n   (rst_n),
      .i_port_clk     (port_clk),
      .i_port_rst_n   ({NP{rst_n}}),
      .i_cpu_clk      (cpu_clk),
      .i_cpu_rst_n    (rst_n),
      .i_rx_tdata     (i_rx_tdata),
      .i_rx_tkeep     (i_rx_tkeep),
      .i_rx_tlast     (drv_tlast[NP-1:0]),
      .i_rx_tuser     ({NP{1'b0}}),
      .i_rx_tvalid    (drv_tvalid[NP-1:0]),
      .o_rx_tready    (o_rx_tready),
      .o_tx_tdata     (o_tx_tdata),
      .o_tx_tkeep     (o_tx_tkeep),
      .o_tx_tlast     (o_tx_tlast),
      .o_tx_tvalid    (o_tx_tvalid),
      .i_tx_tready    ({NP{1'b1}}),
      .i_tx_pause     ({NP{1'b0}}),
      .i_cpu_rx_tdata (drv_tdata[NP]),
      .i_cpu_rx_tkeep (drv_tkeep[NP]),
      .i_cpu_rx_tlast (drv_tlast[NP]),
      .i_cpu_rx_tvalid(drv_tvalid[NP]),
      .o_cpu_rx_tready(o_cpu_rx_tready),
      .o_cpu_tx_tdata (o_cpu_tx_tdata),
      .o_cpu_tx_tkeep (o_cpu_tx_tkeep),
      .o_cpu_tx_tlast (o_cpu_tx_tlast),
      .o_cpu_tx_tvalid(o_cpu_tx_tvalid),
      .i_cpu_tx_tready(1'b1),
      .i_axil_awaddr  (axil_awaddr),
      .i_axil_awprot  (3'd0),
      .i_axil_awvalid (axil_awvalid),
      .o_axil_awready (o_axil_awready),
      .i_axil_wdata   (axil_wdata),
      .i_axil_wstrb   (4'hF),
      .i_axil_wvalid  (axil_wvalid),
      .o_axil_wready  (o_axil_wready),
      .o_axil_bresp   (o_axil_bresp),
      .o_axil_bvalid  (o_axil_bvalid),
      .i_axil_bready  (1'b1),
      .i_axil_araddr  (axil_araddr),
      .i_axil_arprot  (3'd0),
      .i_axil_arvalid (axil_arvalid),
      .o_axil_arready (o_axil_arready),
      .o_axil_rdata   (o_axil_rdata),
      .o_axil_rresp   (o_axil_rresp),
      .o_axil_rvalid  (o_axil_rvalid),
      .i_axil_rready  (1'b1),
      .o_irq          (o_irq)
  );

`ifdef ITA_GATE_RTL
  defparam u_dut.CONFIG = ita_pkg::ITA_CONFIG_LAB_MIN;
`endif

  // ------------------------------------------------------------------------------------------
  // Errors
  // ------------------------------------------------------------------------------------------

  int unsigned errors = 0;
  // +max_errors=<n>: the run ends at its n-th error (0, the default: at its end).
  int unsigned max_errors = 0;

  initial begin
    if (!$value$plusargs("max_errors=%d", max_errors)) begin
      max_errors = 0;
    end
  end

  task automatic error(input string text);
    errors++;
    if (errors <= MaxReports) begin
      $display("gate_top: ERROR at %0.2f ns (core cycle %0d): %0s", $realtime, core_cycles, text);
      $fflush();
    end
    if (max_errors != 0 && errors >= max_errors) begin
      $display("gate_top FAIL: %0d errors by core cycle %0d (+max_errors=%0d)", errors,
               core_cycles, max_errors);
      $fatal(1);
    end
  endtask

  // Control outputs (the AXI4-Stream valid, ready and last, the AXI4-Lite ready, valid and
  // response, the interrupt): known at every core-clock fall from the release on. Gathered in
  // one vector first: Icarus 13's $isunknown of a concatenation of variables is 1 even when
  // every bit is known.
  localparam int unsigned CtrlBits = 3 * NP + 13;
  int unsigned                unknown_samples = 0;
  logic        [CtrlBits-1:0] ctrl_outputs;

  assign ctrl_outputs = {
    o_rx_tready,
    o_tx_tvalid,
    o_tx_tlast,
    o_cpu_rx_tready,
    o_cpu_tx_tvalid,
    o_cpu_tx_tlast,
    o_axil_awready,
    o_axil_wready,
    o_axil_bresp,
    o_axil_bvalid,
    o_axil_arready,
    o_axil_rresp,
    o_axil_rvalid,
    o_irq
  };

  always @(negedge core_clk) begin
    if (released) begin
      if ($isunknown(ctrl_outputs)) begin
        unknown_samples++;
        if (unknown_samples <= 4) begin
          $display("gate_top: unknown control output at core cycle %0d: rx_tready %b tx_tvalid %b",
                   core_cycles, o_rx_tready, o_tx_tvalid);
          $display("gate_top:   tx_tlast %b cpu %b%b%b axil %b%b%b%b%b%b%b irq %b", o_tx_tlast,
                   o_cpu_rx_tready, o_cpu_tx_tvalid, o_cpu_tx_tlast, o_axil_awready, o_axil_wready,
                   o_axil_bresp, o_axil_bvalid, o_axil_arready, o_axil_rresp, o_axil_rvalid, o_irq);
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Frames of the cases file
  // ------------------------------------------------------------------------------------------

  logic        [          7:0] in_data           [ MaxBytes];
  int unsigned                 in_port           [MaxFrames];
  int unsigned                 in_len            [MaxFrames];
  int unsigned                 in_off            [MaxFrames];
  logic        [          7:0] ex_data           [ MaxBytes];
  int unsigned                 ex_port           [MaxFrames];
  int unsigned                 ex_len            [MaxFrames];
  int unsigned                 ex_group          [MaxFrames];
  int unsigned                 ex_skip_first     [MaxFrames];
  int unsigned                 ex_skip_count     [MaxFrames];
  int unsigned                 ex_off            [MaxFrames];
  logic        [ NameBits-1:0] ex_name           [MaxFrames];
  logic        [MaxFrames-1:0] ex_done = '0;
  int unsigned                 n_in = 0;
  int unsigned                 n_ex = 0;
  int unsigned                 in_bytes = 0;
  int unsigned                 ex_bytes = 0;
  // The frames of the traffic record being played: in_first to n_in - 1.
  int unsigned                 in_first = 0;
  logic                        traffic_go = 1'b0;
  logic        [       NA-1:0] sent_all = '0;
  int unsigned                 matched = 0;
  int unsigned                 received          [       NA];

  // ------------------------------------------------------------------------------------------
  // Ingress drivers: MAC ports 0 to NP - 1 on their port clocks, the CPU inject port (NP) on
  // the CPU clock; the frames of this port in file order.
  // ------------------------------------------------------------------------------------------

  for (genvar port = 0; port < NA; port++) begin : g_drv
    logic clk;
    logic ready;

    if (port < NP) begin : g_mac
      assign clk   = port_clk[port];
      assign ready = o_rx_tready[port];
    end else begin : g_cpu
      assign clk   = cpu_clk;
      assign ready = o_cpu_rx_tready;
    end

    initial begin : b_send
      int unsigned frame;
      int unsigned beat;
      int unsigned beats;
      int unsigned pos;
      drv_tdata[port] = '0;
      drv_tkeep[port] = '0;
      forever begin
        wait (traffic_go);
        for (frame = in_first; frame < n_in; frame++) begin
          if (in_port[frame] == port) begin
            beats = (in_len[frame] + 7) / 8;
            for (beat = 0; beat < beats; beat++) begin
              @(negedge clk);
              for (pos = 0; pos < 8; pos++) begin
                if (beat * 8 + pos < in_len[frame]) begin
                  drv_tdata[port][pos*8+:8] = in_data[in_off[frame]+beat*8+pos];
                  drv_tkeep[port][pos]      = 1'b1;
                end else begin
                  drv_tdata[port][pos*8+:8] = 8'h00;
                  drv_tkeep[port][pos]      = 1'b0;
                end
              end
              drv_tlast[port]  = (beat == beats - 1);
              drv_tvalid[port] = 1'b1;
              #(SampleAt * PortHalf);
              while (ready !== 1'b1) begin
                @(negedge clk);
                #(SampleAt * PortHalf);
              end
            end
            @(negedge clk);
            drv_tvalid[port] = 1'b0;
            drv_tlast[port]  = 1'b0;
            repeat (IDLE_GAP) @(negedge clk);
          end
        end
        sent_all[port] = 1'b1;
        wait (!traffic_go);
        sent_all[port] = 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Egress monitors: every MAC port and the CPU trap port. The sink is always ready, so the
  // beat on offer at a clock's fall is taken at the next rise.
  // ------------------------------------------------------------------------------------------

  for (genvar port = 0; port < NA; port++) begin : g_mon
    logic               clk;
    logic               valid;
    logic               last;
    logic        [63:0] data;
    logic        [ 7:0] keep;
    logic        [ 7:0] rx_buf        [MaxFrameBytes];
    int unsigned        rx_count = 0;
    logic               rx_bad = 1'b0;

    if (port < NP) begin : g_mac
      assign clk   = port_clk[port];
      assign valid = o_tx_tvalid[port];
      assign last  = o_tx_tlast[port];
      assign data  = o_tx_tdata[port*64+:64];
      assign keep  = o_tx_tkeep[port*8+:8];
    end else begin : g_cpu
      assign clk   = cpu_clk;
      assign valid = o_cpu_tx_tvalid;
      assign last  = o_cpu_tx_tlast;
      assign data  = o_cpu_tx_tdata;
      assign keep  = o_cpu_tx_tkeep;
    end

    initial received[port] = 0;

    always @(negedge clk) begin : b_take
      int unsigned pos;
      int unsigned cand;
      int unsigned found;
      int unsigned first_diff;
      int unsigned nearest;
      bit          same;
      bit          early;
      if (released && valid === 1'b1) begin
        // tkeep: all ones on every beat but the last, contiguous from byte 0 on the last.
        if (last !== 1'b1 && keep !== 8'hFF) begin
          rx_bad = 1'b1;
        end
        if (last === 1'b1 && (keep === 8'h00 || $isunknown(
                keep
            ) || ((keep + 8'd1) & keep) != 0)) begin
          rx_bad = 1'b1;
        end
        for (pos = 0; pos < 8; pos++) begin
          if (keep[pos] === 1'b1 && rx_count < MaxFrameBytes) begin
            rx_buf[rx_count] = data[pos*8+:8];
            rx_count++;
          end
        end
        if (last === 1'b1) begin
          received[port]++;
          found      = MaxFrames;
          nearest    = MaxFrames;
          first_diff = 0;
          for (cand = 0; cand < n_ex; cand++) begin
            if (found == MaxFrames && ex_port[cand] == port && !ex_done[cand] &&
                ex_len[cand] == rx_count) begin
              same = 1'b1;
              for (pos = 0; pos < rx_count; pos++) begin
                if ((pos < ex_skip_first[cand] || pos >= ex_skip_first[cand] + ex_skip_count[cand])
                    && rx_buf[pos] !== ex_data[ex_off[cand]+pos]) begin
                  if (same && nearest == MaxFrames) begin
                    nearest    = cand;
                    first_diff = pos;
                  end
                  same = 1'b0;
                end
              end
              if (same) begin
                found = cand;
              end
            end
          end
          if (rx_bad) begin
            error($sformatf("port %0d: a frame of %0d bytes with a wrong tkeep", port, rx_count));
          end
          if (found == MaxFrames) begin
            error($sformatf(
                  "port %0d: a frame of %0d bytes that matches no expected frame", port, rx_count));
            if (nearest != MaxFrames) begin
              $display("gate_top:   nearest %0s: byte %0d is %h, expected %h", ex_name[nearest],
                       first_diff, rx_buf[first_diff], ex_data[ex_off[nearest]+first_diff]);
            end
            $display("gate_top:   its first bytes: %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
                     rx_buf[0], rx_buf[1], rx_buf[2], rx_buf[3], rx_buf[4], rx_buf[5], rx_buf[6],
                     rx_buf[7], rx_buf[8], rx_buf[9], rx_buf[10], rx_buf[11], rx_buf[12],
                     rx_buf[13]);
          end else begin
            early = 1'b0;
            for (cand = 0; cand < found; cand++) begin
              if (ex_port[cand] == port && ex_group[cand] == ex_group[found] &&
                  !ex_done[cand]) begin
                early = 1'b1;
              end
            end
            if (early) begin
              error($sformatf(
                    "port %0d: %0s left before an earlier frame of its group", port, ex_name[found]
                    ));
            end
            ex_done[found] = 1'b1;
            matched++;
          end
          rx_count = 0;
          rx_bad   = 1'b0;
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // AXI4-Lite master (control clock): one access at a time, every response taken at once.
  // ------------------------------------------------------------------------------------------

  // An unknown response valid (BVALID, RVALID) ends the access at once with "unknown" set: no
  // known handshake can follow it, so the run ends there instead of at the time-out.
  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data,
                            output logic [1:0] resp, output bit timeout, output bit unknown);
    bit          aw_done;
    bit          w_done;
    bit          b_done;
    int unsigned waited;
    @(negedge ctrl_clk);
    axil_awaddr  = addr;
    axil_awvalid = 1'b1;
    axil_wdata   = data;
    axil_wvalid  = 1'b1;
    aw_done      = 1'b0;
    w_done       = 1'b0;
    b_done       = 1'b0;
    waited       = 0;
    timeout      = 1'b0;
    unknown      = 1'b0;
    resp         = 2'bxx;
    while (!b_done && !timeout && !unknown) begin
      #(SampleAt * CtrlHalf);
      unknown = $isunknown(o_axil_bvalid);
      if (aw_done && w_done && o_axil_bvalid === 1'b1) begin
        resp   = o_axil_bresp;
        b_done = 1'b1;
      end
      if (axil_awvalid && o_axil_awready === 1'b1) begin
        aw_done = 1'b1;
      end
      if (axil_wvalid && o_axil_wready === 1'b1) begin
        w_done = 1'b1;
      end
      @(negedge ctrl_clk);
      axil_awvalid = axil_awvalid && !aw_done;
      axil_wvalid  = axil_wvalid && !w_done;
      waited++;
      timeout = (waited >= AxiTimeout);
    end
    axil_awvalid = 1'b0;
    axil_wvalid  = 1'b0;
  endtask

  task automatic axil_read(input logic [15:0] addr, output logic [31:0] data,
                           output logic [1:0] resp, output bit timeout, output bit unknown);
    bit          ar_done;
    bit          r_done;
    int unsigned waited;
    @(negedge ctrl_clk);
    axil_araddr  = addr;
    axil_arvalid = 1'b1;
    ar_done      = 1'b0;
    r_done       = 1'b0;
    waited       = 0;
    timeout      = 1'b0;
    unknown      = 1'b0;
    resp         = 2'bxx;
    data         = 'x;
    while (!r_done && !timeout && !unknown) begin
      #(SampleAt * CtrlHalf);
      unknown = $isunknown(o_axil_rvalid);
      if (ar_done && o_axil_rvalid === 1'b1) begin
        resp   = o_axil_rresp;
        data   = o_axil_rdata;
        r_done = 1'b1;
      end
      if (axil_arvalid && o_axil_arready === 1'b1) begin
        ar_done = 1'b1;
      end
      @(negedge ctrl_clk);
      axil_arvalid = axil_arvalid && !ar_done;
      waited++;
      timeout = (waited >= AxiTimeout);
    end
    axil_arvalid = 1'b0;
  endtask

  // ------------------------------------------------------------------------------------------
  // Sequence: reset, then the records of the cases file in order
  // ------------------------------------------------------------------------------------------

  int unsigned reads_checked = 0;
  int unsigned writes_done = 0;

  initial begin : b_main
    int                         fd;
    int                         got;
    logic        [    8*16-1:0] token;
    logic        [   8*512-1:0] line;
    logic        [NameBits-1:0] name;
    logic        [        15:0] addr;
    logic        [        31:0] value;
    logic        [        31:0] mask;
    logic        [        31:0] rdata;
    logic        [         1:0] resp;
    bit                         timeout;
    bit                         unknown;
    bit                         stop;
    bit                         ok;
    int unsigned                index;
    int unsigned                port;
    int unsigned                len;
    int unsigned                group;
    int unsigned                skip_first;
    int unsigned                skip_count;
    int unsigned                limit;
    int unsigned                polls;
    int unsigned                frames;
    int unsigned                expected;
    int unsigned                records;
    int unsigned                start;
    int unsigned                pos;
    int                         byte_value;
    logic        [  8*1024-1:0] path;

    if (!$value$plusargs("cases=%s", path)) begin
      $display("gate_top FAIL: no cases file (+cases=<file>)");
      $fatal(1);
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("gate_top FAIL: cannot open the cases file %0s", path);
      $fatal(1);
    end
    $display("gate_top: %0d MAC ports, cases %0s", NP, path);
`ifdef ITA_GATE_RTL
    // The RTL's synchronized resets are unknown for the first two edges of each clock: its
    // concurrent assertions run from the release on.
    $assertoff;
`endif
    repeat (RESET_CTRL_CYCLES) @(posedge ctrl_clk);
    #1.0;
    rst_n    = 1'b1;
    released = 1'b1;
`ifdef ITA_GATE_RTL
    $asserton;
`endif
    $display("gate_top: resets released at %0.2f ns", $realtime);

    records = 0;
    stop    = 1'b0;
    while (!stop) begin
      got = $fscanf(fd, "%s", token);
      if (got != 1) begin
        error("the cases file ends without its end record");
        stop = 1'b1;
      end else if (token == "#") begin
        got = $fgets(line, fd);
      end else if (token == "write") begin
        got = $fscanf(fd, "%h %h", addr, value);
        axil_write(addr, value, resp, timeout, unknown);
        records++;
        writes_done++;
        if (unknown) begin
          error($sformatf("write %h %h: BVALID unknown", addr, value));
          stop = 1'b1;
        end else if (timeout) begin
          error($sformatf("write %h %h: no response", addr, value));
          stop = 1'b1;
        end else if (resp !== 2'b00) begin
          error($sformatf("write %h %h: response %b, OKAY expected", addr, value, resp));
        end
      end else if (token == "read" || token == "poll") begin
        got   = $fscanf(fd, "%h %h %h", addr, value, mask);
        limit = 1;
        if (token == "poll") begin
          got = $fscanf(fd, "%d", limit);
        end
        records++;
        ok    = 1'b0;
        polls = 0;
        while (!ok && polls < limit && !stop) begin
          axil_read(addr, rdata, resp, timeout, unknown);
          polls++;
          if (unknown) begin
            error($sformatf("read %h: RVALID unknown", addr));
            stop = 1'b1;
          end else if (timeout) begin
            error($sformatf("read %h: no response", addr));
            stop = 1'b1;
          end else if (resp === 2'b00 && (rdata & mask) === (value & mask)) begin
            ok = 1'b1;
          end
        end
        reads_checked++;
        if (token == "poll") begin
          $display("gate_top: poll %h: %0d reads, done at core cycle %0d", addr, polls,
                   core_cycles);
          $fflush();
        end
        if (!ok && !stop) begin
          error($sformatf(
                "%0s %h: %h (response %b) after %0d reads, %h under mask %h expected",
                token,
                addr,
                rdata,
                resp,
                polls,
                value,
                mask
                ));
        end
      end else if (token == "frame") begin
        got = $fscanf(fd, "%d %d %d %s", index, port, len, name);
        records++;
        if (index != n_in || port >= NA || n_in >= MaxFrames || in_bytes + len > MaxBytes) begin
          error($sformatf("frame record %0d does not fit", index));
          stop = 1'b1;
        end else begin
          in_port[n_in] = port;
          in_len[n_in]  = len;
          in_off[n_in]  = in_bytes;
          for (pos = 0; pos < len; pos++) begin
            got                   = $fscanf(fd, "%h", byte_value);
            in_data[in_bytes+pos] = byte_value[7:0];
          end
          in_bytes += len;
          n_in++;
        end
      end else if (token == "expect") begin
        got = $fscanf(fd, "%d %d %d %d %d %d %s", index, port, len, group, skip_first, skip_count,
                      name);
        records++;
        if (index != n_ex || port >= NA || n_ex >= MaxFrames || len > MaxFrameBytes ||
            ex_bytes + len > MaxBytes) begin
          error($sformatf("expect record %0d does not fit", index));
          stop = 1'b1;
        end else begin
          ex_port[n_ex]       = port;
          ex_len[n_ex]        = len;
          ex_group[n_ex]      = group;
          ex_skip_first[n_ex] = skip_first;
          ex_skip_count[n_ex] = skip_count;
          ex_off[n_ex]        = ex_bytes;
          ex_name[n_ex]       = name;
          for (pos = 0; pos < len; pos++) begin
            got                   = $fscanf(fd, "%h", byte_value);
            ex_data[ex_bytes+pos] = byte_value[7:0];
          end
          ex_bytes += len;
          n_ex++;
        end
      end else if (token == "traffic") begin
        got = $fscanf(fd, "%d %d %d", frames, expected, limit);
        records++;
        $display("gate_top: traffic of %0d frames at core cycle %0d, %0d frames expected", frames,
                 core_cycles, expected);
        start = core_cycles;
        @(negedge core_clk);
        traffic_go = 1'b1;
        while ((sent_all != {NA{1'b1}} || matched != n_ex) && core_cycles - start < limit) begin
          @(negedge core_clk);
        end
        if (matched != n_ex) begin
          error(
              $sformatf(
              "%0d of %0d expected frames not seen in %0d core cycles", n_ex - matched, n_ex, limit
              ));
          for (index = 0; index < n_ex; index++) begin
            if (!ex_done[index]) begin
              $display("gate_top:   missing on port %0d: %0s", ex_port[index], ex_name[index]);
            end
          end
        end else begin
          $display("gate_top: every expected frame seen by core cycle %0d", core_cycles);
        end
        // Frames that come later match nothing and are errors.
        repeat (SETTLE_CORE_CYCLES) @(negedge core_clk);
        traffic_go = 1'b0;
        wait (sent_all == '0);
        in_first = n_in;
      end else if (token == "end") begin
        got = $fscanf(fd, "%d", index);
        if (index != records) begin
          error($sformatf("%0d records read, the end record says %0d", records, index));
        end
        stop = 1'b1;
      end else begin
        error($sformatf("unknown record %0s", token));
        stop = 1'b1;
      end
    end
    $fclose(fd);

    for (port = 0; port < NA; port++) begin
      $display("gate_top: port %0d sent %0d frames", port, received[port]);
    end
    if (unknown_samples != 0) begin
      error($sformatf("%0d core cycles with an unknown control output", unknown_samples));
    end
    if (errors != 0) begin
      $display("gate_top FAIL: %0d errors (%0d records, %0d of %0d expected frames matched)",
               errors, records, matched, n_ex);
      $fatal(1);
    end
    $display("gate_top PASS: %0d records, %0d frames in, %0d frames out matched, %0d writes,",
             records, n_in, matched, writes_done);
    $display("gate_top PASS:   %0d reads checked, %0d core cycles", reads_checked, core_cycles);
    $finish;
  end

endmodule
