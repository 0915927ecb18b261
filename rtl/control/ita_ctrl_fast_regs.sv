// ita_ctrl_fast_regs: fast table reads of the control unit, core clock: FAST_CTRL (table,
// index step, last word), FAST_INDEX, FAST_STATUS, FAST_RDATA0..3 and the read-only snapshot
// window (0x8000 - 0xDFFF), with the row buffer that serves them.
// A read of FAST_RDATA0 reads the row (table FAST_CTRL.table at FAST_INDEX) through the
// table-access engine and answers its word 0; FAST_RDATA1..3 answer the other words of the
// buffered row without an access. The read of word FAST_CTRL.last_word adds FAST_CTRL.step to
// FAST_INDEX. A window read answers a word of the TBL_SNAPSHOT row that holds its counter,
// from the buffer when the buffer holds that row, else after a row read; a snapshot go empties
// the buffer. A table that is undefined, whose owner is absent, or TBL_PORT_CFG ends at once
// with TBL_ERR_OP (no access).
// In the register file's execute step (i_exec) o_need_row says that the read waits for a row:
// the file then starts the engine with o_row_req (when it is idle) and waits for i_row_done,
// whose status and data load the buffer and FAST_STATUS (i_row_local: an error decided here).
// Latency: register reads in the execute step; a row read the engine's.
// Handshakes: none (pulses and levels).
module ita_ctrl_fast_regs
  import ita_pkg::*;
  import ita_ctrl_pkg::*;
#(
    parameter logic [31:0] TBL_OWNED = '1  // tables whose owner is present
) (
    input  logic                              i_clk,         // core clock
    input  logic                              i_rst_n,       // core reset, synchronous
    // the access being processed by the register file (held from its decode step)
    input  logic                              i_exec,        // execute step
    input  logic                              i_req_write,
    input  ita_reg_word_t                     i_addr,        // word address
    input  logic            [AXIL_DATA_W-1:0] i_wdata,
    input  logic            [AXIL_STRB_W-1:0] i_wstrb,
    input  ita_reg_sel_e                      i_sel,         // registered select
    input  logic            [            1:0] i_word,        // registered word field
    output logic            [AXIL_DATA_W-1:0] o_rdata,       // read data without a row read
    output logic                              o_need_row,    // the read waits for a row read
    // row read through the table-access engine
    output ita_tbl_req_t                      o_row_req,     // table, op, index (valid unused)
    output logic                              o_row_local,   // answered here: TBL_ERR_OP
    input  logic                              i_row_done,    // pulse: the row read ended
    input  ita_tbl_status_e                   i_row_status,  // with i_row_done
    input  logic            [ TBL_DATA_W-1:0] i_row_rdata,   // with i_row_done
    output logic            [AXIL_DATA_W-1:0] o_row_word,    // answer of the ended row read
    output logic                              o_row_error,   // it answers SLVERR
    // snapshot go: the window's rows change
    input  logic                              i_snap_go
);

  localparam int unsigned DW = AXIL_DATA_W;
  localparam int unsigned TABLE_W = $bits(ita_table_e);
  localparam int unsigned STATUS_W = $bits(ita_tbl_status_e);
  // Reset: the counter rows, both counters of a row per step.
  localparam ita_table_e FAST_TABLE_RESET = TBL_COUNTER;
  localparam logic [FAST_CTRL_STEP_W-1:0] FAST_STEP_RESET = FAST_CTRL_STEP_W'(2);
  localparam logic [1:0] FAST_LAST_RESET = 2'd3;

  ita_table_e                                     table_r;
  logic            [FAST_CTRL_STEP_W-1:0]         step_r;
  logic            [                 1:0]         last_r;
  logic                                           table_ok_r;  // table_r has a bus owner
  logic                                           table_ok_nxt;
  logic            [     TBL_INDEX_W-1:0]         index_r;
  ita_tbl_status_e                                status_r;
  // Row buffer and the row it holds.
  logic            [  TBL_DATA_WORDS-1:0][DW-1:0] row_r;
  logic                                           row_valid_r;
  ita_table_e                                     row_table_r;
  logic            [     TBL_INDEX_W-1:0]         row_index_r;
  // The access in execution.
  logic                                           rd_fast0;  // FAST_RDATA0 read
  logic                                           rd_window;  // snapshot window read
  logic            [     TBL_INDEX_W-1:0]         win_index;  // its row (even counter index)
  logic                                           win_hit;
  logic                                           advance;  // FAST_INDEX steps on
  logic                                           ctrl_write;
  logic            [              DW-1:0]         ctrl_image;
  logic            [              DW-1:0]         ctrl_merged;
  logic            [                 1:0]         row_word_r;  // word answered by the row read
  ita_table_e                                     req_table;
  logic                                           rd_window_r;  // the row read serves the window
  logic                                           row_adv_r;  // a FAST_RDATA0 row read ended

  // ------------------------------------------------------------------------------------------
  // Decode of the access in execution
  // ------------------------------------------------------------------------------------------

  // Window byte offset bits 14:4 select a row of two counters: its even counter index.
  assign win_index  = TBL_INDEX_W'({i_addr[12:2], 1'b0});
  assign win_hit    = row_valid_r && (row_table_r == TBL_SNAPSHOT) && (row_index_r == win_index);
  assign rd_fast0   = i_exec && !i_req_write && (i_sel == SEL_FAST_RDATA) && (i_word == 2'd0);
  assign rd_window  = i_exec && !i_req_write && (i_sel == SEL_SNAP_WIN);
  assign o_need_row = rd_fast0 || (rd_window && !win_hit);
  assign req_table  = (i_sel == SEL_SNAP_WIN) ? TBL_SNAPSHOT : table_r;

  // The request of the row read, held by the file's register of the access until it ends.
  always_comb begin
    o_row_req          = '0;
    o_row_req.table_id = req_table;
    o_row_req.op       = TBL_OP_READ;
    o_row_req.index    = (i_sel == SEL_SNAP_WIN) ? win_index : index_r;
  end
  assign o_row_local = (i_sel != SEL_SNAP_WIN) && !table_ok_r;

  // ------------------------------------------------------------------------------------------
  // FAST_CTRL and FAST_INDEX
  // ------------------------------------------------------------------------------------------

  always_comb begin
    ctrl_image = '0;
    ctrl_image[FAST_CTRL_TABLE_LSB+:TABLE_W] = table_r;
    ctrl_image[FAST_CTRL_STEP_LSB+:FAST_CTRL_STEP_W] = step_r;
    ctrl_image[FAST_CTRL_LAST_LSB+:2] = last_r;
    ctrl_merged = ita_strobe_merge(ctrl_image, i_wdata, i_wstrb);
  end

  assign ctrl_write = i_exec && i_req_write && (i_sel == SEL_FAST_CTRL);

  // Whether the written table has an owner on the bus, decided at the write.
  always_comb begin
    ita_table_e t;
    t            = ita_table_e'(ctrl_merged[FAST_CTRL_TABLE_LSB+:TABLE_W]);
    table_ok_nxt = tbl_defined(t) && TBL_OWNED[t] && (t != TBL_PORT_CFG);
  end

  // The word whose read advances the index: FAST_RDATA1..3 in the execute step, word 0 the
  // cycle after its row read ended (from a register: the end comes from the table response
  // input; the next access's execute step is at least three cycles later).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_adv_r <= 1'b0;
    end else begin
      row_adv_r <= i_row_done && (last_r == 2'd0) && !rd_window_r;
    end
  end

  assign advance = (i_exec && !i_req_write && (i_sel == SEL_FAST_RDATA) && (i_word != 2'd0)
                    && (i_word == last_r)) || row_adv_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_r    <= FAST_TABLE_RESET;
      step_r     <= FAST_STEP_RESET;
      last_r     <= FAST_LAST_RESET;
      table_ok_r <= TBL_OWNED[FAST_TABLE_RESET];
      index_r    <= '0;
    end else begin
      if (ctrl_write) begin
        table_r    <= ita_table_e'(ctrl_merged[FAST_CTRL_TABLE_LSB+:TABLE_W]);
        step_r     <= ctrl_merged[FAST_CTRL_STEP_LSB+:FAST_CTRL_STEP_W];
        last_r     <= ctrl_merged[FAST_CTRL_LAST_LSB+:2];
        table_ok_r <= table_ok_nxt;
      end
      if (i_exec && i_req_write && (i_sel == SEL_FAST_INDEX)) begin
        index_r <= TBL_INDEX_W'(ita_strobe_merge(DW'(index_r), i_wdata, i_wstrb));
      end else if (advance) begin
        index_r <= index_r + TBL_INDEX_W'(step_r);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Row buffer and FAST_STATUS
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (o_need_row) begin
      row_word_r  <= (i_sel == SEL_SNAP_WIN) ? i_addr[1:0] : 2'd0;
      rd_window_r <= (i_sel == SEL_SNAP_WIN);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r <= 1'b0;
      status_r    <= TBL_OK;
      row_r       <= '0;
      row_table_r <= TBL_PORT_CFG;
      row_index_r <= '0;
    end else begin
      if (o_need_row) begin
        row_table_r <= o_row_req.table_id;
        row_index_r <= o_row_req.index;
      end
      if (i_row_done) begin
        status_r    <= i_row_status;
        row_valid_r <= (i_row_status == TBL_OK);
        row_r       <= (i_row_status == TBL_OK) ? i_row_rdata : '0;
      end
      // A snapshot go replaces the rows of the window (its own row read included).
      if (i_snap_go || o_need_row) row_valid_r <= 1'b0;
    end
  end

  // Word 0 answers the row's data whenever the read answers OKAY (TBL_OK, TBL_ERR_MISS,
  // TBL_ERR_FULL); the row buffer, which words 1 to 3 read, keeps a TBL_OK row only.
  assign o_row_error = !(i_row_status inside {TBL_OK, TBL_ERR_MISS, TBL_ERR_FULL});
  assign o_row_word  = o_row_error ? '0 : i_row_rdata[DW*row_word_r+:DW];

  // ------------------------------------------------------------------------------------------
  // Read data
  // ------------------------------------------------------------------------------------------

  always_comb begin
    o_rdata = '0;
    unique case (i_sel)
      SEL_FAST_CTRL:   o_rdata = ctrl_image;
      SEL_FAST_INDEX:  o_rdata = DW'(index_r);
      SEL_FAST_STATUS: o_rdata[TBL_STATUS_CODE_LSB+:STATUS_W] = status_r;
      SEL_FAST_RDATA:  o_rdata = row_r[i_word];
      SEL_SNAP_WIN:    o_rdata = row_r[i_addr[1:0]];
      default:         o_rdata = '0;
    endcase
  end

  // Window address bit 15 is decoded by the file; reserved FAST_CTRL bits are not stored.
  logic unused_bits;
  assign unused_bits = ^{i_addr[REG_WORD_W-1], ctrl_merged[31:26], ctrl_merged[15:5]};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A row read ends only after one was asked for; none is asked for while one runs.
  logic row_busy_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) row_busy_r <= 1'b0;
    else if (o_need_row) row_busy_r <= 1'b1;
    else if (i_row_done) row_busy_r <= 1'b0;
  end

  property p_done_after_need;
    @(posedge i_clk) disable iff (!i_rst_n) i_row_done |-> row_busy_r;
  endproperty
  a_done_after_need :
  assert property (p_done_after_need)
  else $error("%m: row read ended without a request");
`endif

endmodule
