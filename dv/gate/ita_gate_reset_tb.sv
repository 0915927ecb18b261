`timescale 1ns / 10ps
// ita_gate_reset_tb: out of reset from X at gate level (Icarus). Instantiates ita_switch_top as
// the synthesized netlist of `make synth` (NP MAC ports), with every register and memory of
// the netlist at X, as Icarus starts them. Runs every clock at its stated frequency (each MAC
// port clock with its own phase), holds every reset input low for RESET_CTRL_CYCLES cycles of
// the control clock (the slowest clock; the integration chapter, "Clocks and resets": four
// cycles), releases them together and runs IDLE_CORE_CYCLES core cycles with every input idle
// (no frame, no register access, every sink ready, no pause).
// Check: from the release on, every control output (the AXI4-Stream valid, ready and last, the
// AXI4-Lite ready, valid and response, the interrupt) is 0 or 1 at every core clock fall; the
// first X or Z of each is printed. Data outputs (tdata, tkeep, rdata) are not checked; their
// unknown bits at the end are printed for information.
// Ends with "gate_reset PASS" or "gate_reset FAIL: <reason>" ($fatal, non-zero exit).
module ita_gate_reset_tb #(
    parameter int unsigned NP                = 4,
    parameter int unsigned RESET_CTRL_CYCLES = 4,
    parameter int unsigned IDLE_CORE_CYCLES  = 400
);

  // Half periods in ns: core 625 MHz, MAC port and CPU 390.625 MHz, control 200 MHz.
  localparam real CoreHalf = 0.8;
  localparam real PortHalf = 1.28;
  localparam real CtrlHalf = 2.5;
  // Reported failures per output before the report is cut short.
  localparam int unsigned MaxReports = 4;

  // ------------------------------------------------------------------------------------------
  // Clocks, resets and idle inputs
  // ------------------------------------------------------------------------------------------

  logic          core_clk = 1'b0;
  logic          ctrl_clk = 1'b0;
  logic          cpu_clk = 1'b0;
  logic [NP-1:0] port_clk = '0;
  logic          rst_n = 1'b0;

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

  // ------------------------------------------------------------------------------------------
  // Design under test: the netlist of ita_switch_top
  // ------------------------------------------------------------------------------------------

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
  logic             o_axil_awready;
  logic             o_axil_wready;
  logic [      1:0] o_axil_bresp;
  logic             o_axil_bvalid;
  logic             o_axil_arready;
  logic [     31:0] o_axil_rdata;
  logic [      1:0] o_axil_rresp;
  logic             o_axil_rvalid;
  logic             o_irq;

  ita_switch_top u_dut (
      .i_core_clk     (core_clk),
      .i_core_rst_n   (rst_n),
      .i_ctrl_clk     (ctrl_clk),
      .i_ctrl_rst_n   (rst_n),
      .i_port_clk     (port_clk),
      .i_port_rst_n   ({NP{rst_n}}),
      .i_cpu_clk      (cpu_clk),
      .i_cpu_rst_n    (rst_n),
      .i_rx_tdata     ({(NP * 64) {1'b0}}),
      .i_rx_tkeep     ({(NP * 8) {1'b0}}),
      .i_rx_tlast     ({NP{1'b0}}),
      .i_rx_tuser     ({NP{1'b0}}),
      .i_rx_tvalid    ({NP{1'b0}}),
      .o_rx_tready    (o_rx_tready),
      .o_tx_tdata     (o_tx_tdata),
      .o_tx_tkeep     (o_tx_tkeep),
      .o_tx_tlast     (o_tx_tlast),
      .o_tx_tvalid    (o_tx_tvalid),
      .i_tx_tready    ({NP{1'b1}}),
      .i_tx_pause     ({NP{1'b0}}),
      .i_cpu_rx_tdata (64'd0),
      .i_cpu_rx_tkeep (8'd0),
      .i_cpu_rx_tlast (1'b0),
      .i_cpu_rx_tvalid(1'b0),
      .o_cpu_rx_tready(o_cpu_rx_tready),
      .o_cpu_tx_tdata (o_cpu_tx_tdata),
      .o_cpu_tx_tkeep (o_cpu_tx_tkeep),
      .o_cpu_tx_tlast (o_cpu_tx_tlast),
      .o_cpu_tx_tvalid(o_cpu_tx_tvalid),
      .i_cpu_tx_tready(1'b1),
      .i_axil_awaddr  (16'd0),
      .i_axil_awprot  (3'd0),
      .i_axil_awvalid (1'b0),
      .o_axil_awready (o_axil_awready),
      .i_axil_wdata   (32'd0),
      .i_axil_wstrb   (4'd0),
      .i_axil_wvalid  (1'b0),
      .o_axil_wready  (o_axil_wready),
      .o_axil_bresp   (o_axil_bresp),
      .o_axil_bvalid  (o_axil_bvalid),
      .i_axil_bready  (1'b1),
      .i_axil_araddr  (16'd0),
      .i_axil_arprot  (3'd0),
      .i_axil_arvalid (1'b0),
      .o_axil_arready (o_axil_arready),
      .o_axil_rdata   (o_axil_rdata),
      .o_axil_rresp   (o_axil_rresp),
      .o_axil_rvalid  (o_axil_rvalid),
      .i_axil_rready  (1'b1),
      .o_irq          (o_irq)
  );

  // ------------------------------------------------------------------------------------------
  // Check of the control outputs
  // ------------------------------------------------------------------------------------------

  logic        checking = 1'b0;
  int unsigned samples = 0;
  int unsigned failures = 0;

  // One output (zero-extended to 64 bits, which keeps its X and Z bits): counts and prints a
  // sample with an unknown bit, at most MaxReports times per call site's name.
  task automatic check_known(input string name, input logic [63:0] value,
                             inout int unsigned reports);
    if ($isunknown(value)) begin
      failures++;
      if (reports < MaxReports) begin
        $display("gate_reset: %s = %0b at %0.2f ns, core cycle %0d after the release", name, value,
                 $realtime, samples);
      end
      reports++;
    end
  endtask

  logic [2:0] cpu_ctrl;
  logic [7:0] axil_ctrl;

  assign cpu_ctrl = {o_cpu_rx_tready, o_cpu_tx_tlast, o_cpu_tx_tvalid};
  assign axil_ctrl = {
    o_axil_awready,
    o_axil_wready,
    o_axil_bresp,
    o_axil_bvalid,
    o_axil_arready,
    o_axil_rresp,
    o_axil_rvalid
  };

  int unsigned reports_rx_tready = 0;
  int unsigned reports_tx_tlast = 0;
  int unsigned reports_tx_tvalid = 0;
  int unsigned reports_cpu = 0;
  int unsigned reports_axil = 0;
  int unsigned reports_irq = 0;

  always @(negedge core_clk) begin
    if (checking) begin
      samples++;
      check_known("o_rx_tready", 64'(o_rx_tready), reports_rx_tready);
      check_known("o_tx_tlast", 64'(o_tx_tlast), reports_tx_tlast);
      check_known("o_tx_tvalid", 64'(o_tx_tvalid), reports_tx_tvalid);
      check_known("{o_cpu_rx_tready, o_cpu_tx_tlast, o_cpu_tx_tvalid}", 64'(cpu_ctrl), reports_cpu);
      check_known("{awready, wready, bresp, bvalid, arready, rresp, rvalid} of o_axil",
                  64'(axil_ctrl), reports_axil);
      check_known("o_irq", 64'(o_irq), reports_irq);
    end
  end

  // Unknown bits of a data output, for information.
  function automatic int unsigned unknown_bits(input logic [NP*64-1:0] value);
    int unsigned count = 0;
    for (int unsigned bit_index = 0; bit_index < NP * 64; bit_index++) begin
      if ($isunknown(value[bit_index])) begin
        count++;
      end
    end
    return count;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Sequence
  // ------------------------------------------------------------------------------------------

  initial begin
    $display("gate_reset: %0d MAC ports, resets low for %0d control cycles, %0d idle core cycles",
             NP, RESET_CTRL_CYCLES, IDLE_CORE_CYCLES);
    repeat (RESET_CTRL_CYCLES) @(posedge ctrl_clk);
    #1.0;
    rst_n    = 1'b1;
    checking = 1'b1;
    $display("gate_reset: resets released at %0.2f ns", $realtime);
    repeat (IDLE_CORE_CYCLES) @(posedge core_clk);
    #0.1;
    checking = 1'b0;
    $display("gate_reset: unknown data bits at the end (not checked): o_tx_tdata %0d of %0d,",
             unknown_bits(o_tx_tdata), NP * 64);
    $display("gate_reset:   o_tx_tkeep %0d, o_cpu_tx_tdata %0d, o_cpu_tx_tkeep %0d, rdata %0d",
             unknown_bits(o_tx_tkeep), unknown_bits(o_cpu_tx_tdata), unknown_bits(o_cpu_tx_tkeep),
             unknown_bits(o_axil_rdata));
    $display("gate_reset: at the end rx_tready %b tx_tvalid %b tx_tlast %b cpu %b%b%b irq %b",
             o_rx_tready, o_tx_tvalid, o_tx_tlast, o_cpu_rx_tready, o_cpu_tx_tvalid,
             o_cpu_tx_tlast, o_irq);
    if (samples != IDLE_CORE_CYCLES) begin
      $display("gate_reset FAIL: %0d samples, %0d expected", samples, IDLE_CORE_CYCLES);
      $fatal(1);
    end else if (failures != 0) begin
      $display("gate_reset FAIL: %0d unknown control output samples in %0d core cycles", failures,
               samples);
      $fatal(1);
    end
    $display("gate_reset PASS: every control output known in %0d core cycles after the release",
             samples);
    $finish;
  end

endmodule
