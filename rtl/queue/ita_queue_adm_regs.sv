// ita_queue_adm_regs: the admission registers (0x0208 - 0x02FC) of the register file.
// ADM_GLOBAL_LIMIT, ADM_TRAP_LIMIT, ADM_USED_CELLS (RO), ADM_TRAP_CELLS (RO),
// ADM_PORT_LIMIT[p] for the MAC ports, ADM_QUEUE[k] (alpha code, guaranteed cells) for the
// queue indices of a port, ADM_DESC_QUEUE[k] (alpha code, guaranteed copy descriptors) and
// ADM_DESC_PORT_LIMIT[p] for every port, the CPU port last; held in the core clock and sent as
// ita_adm_cfg_t to the queue manager. The register file decodes the range with o_mapped (combinational from i_addr) and
// reads o_rdata of the same address; a write (i_write) takes the byte strobes.
// Latency: a write shows on o_cfg the next cycle. No handshake.
module ita_queue_adm_regs #(
    parameter  ita_pkg::ita_cfg_t CFG   = ita_pkg::ITA_CFG_EDGE_SWITCH,
    localparam int unsigned       OCC_W = ita_pkg::CELL_PTR_W + 4
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // register access (byte address within the 0x0200 page)
    input  logic                  [      7:0] i_addr,
    output logic                              o_mapped,
    input  logic                              i_write,
    input  logic                  [     31:0] i_wdata,
    input  logic                  [      3:0] i_wstrb,
    output logic                  [     31:0] o_rdata,
    // read-only values
    input  logic                  [OCC_W-1:0] i_used,
    input  logic                  [OCC_W-1:0] i_cpu_used,
    // configuration to the queue manager
    output ita_pkg::ita_adm_cfg_t             o_cfg
);

  import ita_pkg::*;

  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned QPP = CFG.queues_per_port;
  localparam int unsigned NC = ita_num_cells(CFG);
  localparam int unsigned NCD = ita_num_copy_descs(CFG);
  localparam int unsigned LIM_W = CELL_PTR_W + 1;
  localparam logic [7:0] OFS_GLOBAL = 8'h08;
  localparam logic [7:0] OFS_TRAP = 8'h0C;
  localparam logic [7:0] OFS_USED = 8'h10;
  localparam logic [7:0] OFS_TRAP_USED = 8'h14;
  localparam logic [7:0] OFS_PORT = 8'h20;  // + 4 * port
  localparam logic [7:0] OFS_QUEUE = 8'h40;  // + 4 * queue index
  localparam logic [7:0] OFS_DESC_QUEUE = 8'h60;  // + 4 * queue index
  localparam logic [7:0] OFS_DESC_PORT = 8'h80;  // + 4 * port, the CPU port at NP
  localparam int unsigned MIN_LSB = 16;  // ADM_QUEUE: guaranteed cells
  localparam logic [ALPHA_W-1:0] ALPHA_RESET = '1;  // threshold off

  if (NP > MAX_PORTS || QPP > MAX_QUEUES_PER_PORT) begin : g_check_cfg
    $error("%m: configuration larger than the admission registers");
  end
  if (NCD >= (1 << ADM_DESC_W)) begin : g_check_descs
    $error("%m: %0d copy descriptors do not fit the %0d-bit limits", NCD, ADM_DESC_W);
  end

  ita_adm_cfg_t        cfg_r;
  logic         [ 3:0] port_idx;
  logic         [ 3:0] queue_idx;
  logic                is_port;
  logic                is_queue;
  logic         [ 3:0] dport_idx;
  logic                is_desc_queue;
  logic                is_desc_port;
  logic         [31:0] wmask;

  assign port_idx = {1'b0, i_addr[4:2]};
  assign queue_idx = {1'b0, i_addr[4:2]};
  assign is_port = (i_addr[7:5] == OFS_PORT[7:5]) && (32'(i_addr[4:2]) < NP);
  assign is_queue = (i_addr[7:5] == OFS_QUEUE[7:5]) && (32'(i_addr[4:2]) < QPP);
  assign dport_idx = i_addr[5:2];
  assign is_desc_queue = (i_addr[7:5] == OFS_DESC_QUEUE[7:5]) && (32'(i_addr[4:2]) < QPP);
  assign is_desc_port = (i_addr[7:6] == OFS_DESC_PORT[7:6]) && (32'(dport_idx) <= NP);
  assign o_mapped  = (i_addr == OFS_GLOBAL) || (i_addr == OFS_TRAP) || (i_addr == OFS_USED)
                  || (i_addr == OFS_TRAP_USED) || is_port || is_queue || is_desc_queue
                  || is_desc_port;

  for (genvar lane = 0; lane < 4; lane++) begin : g_wmask
    assign wmask[8*lane+:8] = {8{i_wstrb[lane]}};
  end

  function automatic logic [31:0] merged(logic [31:0] old_value, logic [31:0] wdata,
                                         logic [31:0] mask);
    return (old_value & ~mask) | (wdata & mask);
  endfunction

  always_comb begin
    o_rdata = '0;
    if (i_addr == OFS_GLOBAL) o_rdata = 32'(cfg_r.global_limit);
    if (i_addr == OFS_TRAP) o_rdata = 32'(cfg_r.trap_limit);
    if (i_addr == OFS_USED) o_rdata = 32'(i_used);
    if (i_addr == OFS_TRAP_USED) o_rdata = 32'(i_cpu_used);
    if (is_port) o_rdata = 32'(cfg_r.port_limit[port_idx[2:0]]);
    if (is_queue) begin
      o_rdata[ALPHA_W-1:0]    = cfg_r.alpha[queue_idx[2:0]];
      o_rdata[MIN_LSB+:LIM_W] = cfg_r.min_cells[queue_idx[2:0]];
    end
    if (is_desc_queue) begin
      o_rdata[ALPHA_W-1:0]         = cfg_r.desc_alpha[queue_idx[2:0]];
      o_rdata[MIN_LSB+:ADM_DESC_W] = cfg_r.desc_min[queue_idx[2:0]];
    end
    if (is_desc_port) o_rdata = 32'(cfg_r.desc_port_limit[dport_idx]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r.global_limit <= LIM_W'(NC);
      cfg_r.trap_limit   <= LIM_W'(NC);
      for (int p = 0; p < MAX_PORTS; p++) cfg_r.port_limit[p] <= LIM_W'(NC);
      for (int k = 0; k < MAX_QUEUES_PER_PORT; k++) begin
        cfg_r.alpha[k]      <= ALPHA_RESET;
        cfg_r.min_cells[k]  <= '0;
        cfg_r.desc_alpha[k] <= ALPHA_RESET;
        cfg_r.desc_min[k]   <= '0;
      end
      for (int p = 0; p <= MAX_PORTS; p++) cfg_r.desc_port_limit[p] <= ADM_DESC_W'(NCD);
    end else if (i_write) begin
      if (i_addr == OFS_GLOBAL) begin
        cfg_r.global_limit <= LIM_W'(merged(32'(cfg_r.global_limit), i_wdata, wmask));
      end
      if (i_addr == OFS_TRAP) begin
        cfg_r.trap_limit <= LIM_W'(merged(32'(cfg_r.trap_limit), i_wdata, wmask));
      end
      if (is_port) begin
        cfg_r.port_limit[port_idx[2:0]] <=
            LIM_W'(merged(32'(cfg_r.port_limit[port_idx[2:0]]), i_wdata, wmask));
      end
      if (is_queue) begin
        cfg_r.alpha[queue_idx[2:0]] <= ALPHA_W'(merged(
            32'(cfg_r.alpha[queue_idx[2:0]]), i_wdata, wmask
        ));
        cfg_r.min_cells[queue_idx[2:0]] <= LIM_W'(merged(
            32'(cfg_r.min_cells[queue_idx[2:0]]) << MIN_LSB, i_wdata, wmask
        ) >> MIN_LSB);
      end
      if (is_desc_queue) begin
        cfg_r.desc_alpha[queue_idx[2:0]] <= ALPHA_W'(merged(
            32'(cfg_r.desc_alpha[queue_idx[2:0]]), i_wdata, wmask
        ));
        cfg_r.desc_min[queue_idx[2:0]] <= ADM_DESC_W'(merged(
            32'(cfg_r.desc_min[queue_idx[2:0]]) << MIN_LSB, i_wdata, wmask
        ) >> MIN_LSB);
      end
      if (is_desc_port) begin
        cfg_r.desc_port_limit[dport_idx] <=
            ADM_DESC_W'(merged(32'(cfg_r.desc_port_limit[dport_idx]), i_wdata, wmask));
      end
    end
  end

  assign o_cfg = cfg_r;

  logic unused_addr;
  assign unused_addr = ^{port_idx[3], queue_idx[3]};

endmodule
