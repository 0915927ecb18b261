// ita_obs_watermark: queue, port and buffer watermarks of the observability unit, core clock.
// Every cycle the queue manager's registered occupancy (cells and bytes of every queue) is
// registered here and compared with each queue's highest value; the sums over each egress
// port's queues and over every queue come from pipelined adder trees (one add per stage) and
// are compared the same way, so every maximum is that of one real cycle, whatever the number
// of queues that change in it. While i_freeze is high no watermark rises.
// Table access (TBL_WATERMARK, READ and WRITE): index qid, 0x100 + port, or 0x200 for the
// buffer; rdata and wdata [31:0] cells, [63:32] bytes. A read returns the maximum including the
// cycle of the read and restarts that watermark from the occupancy of that cycle, so no peak is
// lost. A write sets the watermark to the larger of the written value and the occupancy of its
// cycle (cells and bytes apart) and answers that value; cycles after it raise it as before.
// Latency: occupancy to queue watermark two cycles, to a port one tree later, to the buffer
// one more tree later; table response four cycles after the request (ita_obs_tbl_port: take,
// decode, read, response). Handshakes: pulses.
module ita_obs_watermark #(
    parameter  ita_pkg::ita_cfg_t CFG     = ita_pkg::ITA_CFG_EDGE_SWITCH,
    localparam int unsigned       NQ      = ita_pkg::ita_num_queues(CFG),
    localparam int unsigned       BYTES_W = $clog2(CFG.buffer_bytes + 1)
) (
    input logic i_clk,  // core clock
    input logic i_rst_n,  // core reset, synchronous
    // queue occupancy (queue manager, registered)
    input logic [ita_obs_pkg::WM_CELLS_W-1:0] i_q_cells[NQ],
    input logic [BYTES_W-1:0] i_q_bytes[NQ],
    input logic i_freeze,  // counters frozen
    // table access (TBL_WATERMARK)
    input ita_pkg::ita_tbl_req_t i_tbl_req,
    output ita_pkg::ita_tbl_rsp_t o_tbl_rsp
);

  import ita_pkg::*;
  import ita_obs_pkg::*;

  localparam int unsigned NA = ita_num_all_ports(CFG);
  localparam int unsigned QPP = CFG.queues_per_port;
  localparam int unsigned NE = NQ + NA + 1;  // queues, ports, the buffer
  localparam int unsigned CW = WM_CELLS_W;
  localparam int unsigned BW = BYTES_W;
  localparam int unsigned E_W = $clog2(NE);
  localparam logic [TBL_INDEX_W-1:0] IDX_PORT = 24'h100;
  localparam logic [TBL_INDEX_W-1:0] IDX_BUFFER = 24'h200;

  // ------------------------------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------------------------------

  logic            [         NQ-1:0][CW-1:0] q_cells_r;
  logic            [         NQ-1:0][BW-1:0] q_bytes_r;
  logic            [         NA-1:0][CW-1:0] port_cells;
  logic            [         NA-1:0][BW-1:0] port_bytes;
  logic            [         CW-1:0]         buf_cells;
  logic            [         BW-1:0]         buf_bytes;
  // Occupancy and watermark of every entity: queues, then ports, then the buffer.
  logic            [         NE-1:0][CW-1:0] cur_cells;
  logic            [         NE-1:0][BW-1:0] cur_bytes;
  logic            [         NE-1:0][CW-1:0] wm_cells_r;
  logic            [         NE-1:0][BW-1:0] wm_bytes_r;
  logic            [         NE-1:0][CW-1:0] max_cells;  // watermark including this cycle
  logic            [         NE-1:0][BW-1:0] max_bytes;
  logic            [         NE-1:0]         rd_clear;  // the table read restarts this entity
  // Table read.
  logic                                      req_decode;
  ita_tbl_op_e                               req_op;
  logic            [TBL_INDEX_W-1:0]         req_index;
  logic                                      rd_req;
  ita_tbl_status_e                           dec_status;
  logic            [        E_W-1:0]         dec_entity;
  logic            [        E_W-1:0]         entity_r;
  logic                                      wr_set;  // the write of this cycle
  logic            [         CW-1:0]         wr_cells_r;  // written values
  logic            [         BW-1:0]         wr_bytes_r;
  logic            [         CW-1:0]         sel_cells;  // the entity's occupancy
  logic            [         BW-1:0]         sel_bytes;
  logic            [         CW-1:0]         new_cells;  // written value after this cycle
  logic            [         BW-1:0]         new_bytes;

  // ------------------------------------------------------------------------------------------
  // Occupancy: registered queue values, port and buffer sums
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_cells_r <= '0;
      q_bytes_r <= '0;
    end else begin
      for (int unsigned q = 0; q < NQ; q++) begin
        q_cells_r[q] <= i_q_cells[q];
        q_bytes_r[q] <= i_q_bytes[q];
      end
    end
  end

  for (genvar p = 0; p < NA; p++) begin : g_port_sum
    ita_obs_sum_tree #(
        .N(QPP),
        .W(CW)
    ) u_cells (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_val  (q_cells_r[p*QPP+:QPP]),
        .o_sum  (port_cells[p])
    );

    ita_obs_sum_tree #(
        .N(QPP),
        .W(BW)
    ) u_bytes (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_val  (q_bytes_r[p*QPP+:QPP]),
        .o_sum  (port_bytes[p])
    );
  end

  ita_obs_sum_tree #(
      .N(NA),
      .W(CW)
  ) u_buf_cells (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_val  (port_cells),
      .o_sum  (buf_cells)
  );

  ita_obs_sum_tree #(
      .N(NA),
      .W(BW)
  ) u_buf_bytes (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_val  (port_bytes),
      .o_sum  (buf_bytes)
  );

  always_comb begin
    cur_cells         = '0;
    cur_bytes         = '0;
    cur_cells[NQ-1:0] = q_cells_r;
    cur_bytes[NQ-1:0] = q_bytes_r;
    cur_cells[NQ+:NA] = port_cells;
    cur_bytes[NQ+:NA] = port_bytes;
    cur_cells[NE-1]   = buf_cells;
    cur_bytes[NE-1]   = buf_bytes;
  end

  // ------------------------------------------------------------------------------------------
  // Watermarks: one compare per entity and per cycle
  // ------------------------------------------------------------------------------------------

  always_comb begin
    for (int unsigned e = 0; e < NE; e++) begin
      max_cells[e] = (!i_freeze && (cur_cells[e] > wm_cells_r[e])) ? cur_cells[e] : wm_cells_r[e];
      max_bytes[e] = (!i_freeze && (cur_bytes[e] > wm_bytes_r[e])) ? cur_bytes[e] : wm_bytes_r[e];
    end
  end

  // A read restarts its entity from this cycle's occupancy; a write sets it to the written
  // value or this cycle's occupancy, whichever is higher (the write, then the cycle applied).
  assign wr_set    = rd_req && (req_op == TBL_OP_WRITE);
  assign sel_cells = cur_cells[entity_r];
  assign sel_bytes = cur_bytes[entity_r];
  assign new_cells = (sel_cells > wr_cells_r) ? sel_cells : wr_cells_r;
  assign new_bytes = (sel_bytes > wr_bytes_r) ? sel_bytes : wr_bytes_r;

  always_comb begin
    rd_clear = '0;
    if (rd_req) rd_clear[entity_r] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wm_cells_r <= '0;
      wm_bytes_r <= '0;
    end else begin
      for (int unsigned e = 0; e < NE; e++) begin
        if (rd_clear[e] && wr_set) begin
          wm_cells_r[e] <= new_cells;
          wm_bytes_r[e] <= new_bytes;
        end else begin
          wm_cells_r[e] <= rd_clear[e] ? cur_cells[e] : max_cells[e];
          wm_bytes_r[e] <= rd_clear[e] ? cur_bytes[e] : max_bytes[e];
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Table read: take, decode, read and restart, respond
  // ------------------------------------------------------------------------------------------


  always_comb begin
    dec_status = TBL_OK;
    dec_entity = '0;
    if (!(req_op inside {TBL_OP_READ, TBL_OP_WRITE})) begin
      dec_status = TBL_ERR_OP;
    end else if (req_index == IDX_BUFFER) begin
      dec_entity = E_W'(NE - 1);
    end else if ((req_index >= IDX_PORT) && (req_index < IDX_PORT + TBL_INDEX_W'(NA))) begin
      dec_entity = E_W'(NQ) + E_W'(req_index - IDX_PORT);
    end else if (req_index < TBL_INDEX_W'(NQ)) begin
      dec_entity = E_W'(req_index);
    end else begin
      dec_status = TBL_ERR_RANGE;
    end
  end

  // The access is granted at once: the maximum of the grant cycle is returned and restarted, or
  // the written value set. Written bits above the occupancy widths are ignored.
  always_ff @(posedge i_clk) begin
    if (req_decode) entity_r <= dec_entity;
  end

  always_ff @(posedge i_clk) begin
    if (i_tbl_req.valid && (i_tbl_req.table_id == TBL_WATERMARK)
        && (i_tbl_req.op != TBL_OP_ABORT)) begin
      wr_cells_r <= i_tbl_req.wdata[CW-1:0];
      wr_bytes_r <= i_tbl_req.wdata[32+:BW];
    end
  end

  ita_obs_tbl_port #(
      .TABLE(TBL_WATERMARK)
  ) u_tbl_port (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_tbl_req(i_tbl_req),
      .o_tbl_rsp(o_tbl_rsp),
      .o_decode(req_decode),
      .o_op(req_op),
      .o_index(req_index),
      .i_status(dec_status),
      .o_rd_req(rd_req),
      .i_rd_grant(rd_req),
      .i_rd_valid(rd_req),
      .i_rd_data (wr_set ? {64'd0, 32'(new_bytes), 32'(new_cells)}
                         : {64'd0, 32'(max_bytes[entity_r]), 32'(max_cells[entity_r])})
  );

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------

  if (NQ > 256 || NA > 256) begin : g_check_index
    $error("%m: %0d queues or %0d ports exceed the TBL_WATERMARK index layout", NQ, NA);
  end
  if (CW > 32 || BW > 32) begin : g_check_width
    $error("%m: occupancy wider than the 32-bit fields of TBL_WATERMARK");
  end



endmodule
