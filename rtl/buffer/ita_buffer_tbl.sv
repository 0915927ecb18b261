// ita_buffer_tbl: table access to the buffer manager's memories for the control unit.
// TBL_BUFFER_CELL: READ/WRITE of 16 bytes, index = cell * 4 + chunk (chunk c holds cell bytes
// 16c .. 16c+15, byte 0 in bits 7:0). TBL_CELL_LINK: READ/WRITE, index = cell, data = next
// cell. TBL_FREE_LIST: READ, index bank * ROWS + k = entry k of the bank's free list (rdata
// bit 32 set when the entry exists), NUM_CELLS + 0 / 1 = free rows of bank 0 / 1, NUM_CELLS +
// 2 = write stall count; WRITE of NUM_CELLS + 3 returns the cell wdata (bank in bit 0) to its
// bank's free list: TBL_OK pushed, TBL_ERR_FULL the cell was free (nothing written). Other ops
// (a WRITE of another index) answer TBL_ERR_OP, indices beyond the table TBL_ERR_RANGE.
// Other tables are not answered. Every response carries the request's tag.
// Slots: every grant is for the next cycle (the memories' pins are registers). A bank access
// takes a cycle in which the egress side does not read that bank (the allocator is kept off
// the bank from the request to the end of the access, o_hold). A bank row is a whole cell, so
// a chunk write is a read, a merge and a write (the one-port banks have no write mask), with
// the bank held throughout so that no cell write slips in between. A link read takes copy A in
// a cycle without an egress read, else copy B in a cycle without a walker read; a link write
// goes to both copies in a cycle without an allocator link write.
// TBL_OP_ABORT (control unit, after a timeout): the access in progress is dropped. A step that
// waits for a grant is not started (a chunk write whose read is done gives up its write, so the
// cell is unchanged); a read already granted, and a free-list read already issued, return
// first. The abort is answered once, TBL_OK with its tag, one cycle after it when nothing was
// issued, else when the issued read returns; an abort while idle is answered at once.
// Latency: the response pulse comes four cycles after the grant of the last read, one cycle
// after a write is presented, one cycle after the request for TBL_FREE_LIST and errors, one
// cycle after the free list ends a return. One access at a time; a return, once issued to its
// free list, runs to its end (an abort is answered with its answer).
module ita_buffer_tbl
  import ita_pkg::*;
  import ita_buffer_pkg::*;
#(
    parameter  ita_pkg::ita_cfg_t CFG        = ita_pkg::ITA_CFG_EDGE_SWITCH,
    localparam int unsigned       CELL_IDX_W = $clog2(ita_num_cells(CFG)),
    localparam int unsigned       ROW_W      = CELL_IDX_W - 1,
    localparam int unsigned       CELL_BITS  = CELL_BYTES * 8,
    localparam int unsigned       FREE_CNT_W = $clog2(ita_num_cells(CFG) / 2 + 1)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // table access
    input  ita_tbl_req_t                  i_tbl_req,
    output ita_tbl_rsp_t                  o_tbl_rsp,
    // bank access
    output logic                          o_bank_req,
    output logic                          o_bank_sel,
    output logic                          o_bank_we,
    output logic         [     ROW_W-1:0] o_bank_addr,
    output logic         [ CELL_BITS-1:0] o_bank_wdata,
    input  logic                          i_bank_grant,
    input  logic         [ CELL_BITS-1:0] i_bank_rdata    [2],
    output logic         [           1:0] o_hold,
    // link memory read (copy A or B)
    output logic                          o_link_req,
    output logic         [CELL_IDX_W-1:0] o_link_addr,
    input  logic         [           1:0] i_link_grant,
    input  logic         [CELL_IDX_W-1:0] i_link_rdata    [2],
    // link memory write (both copies)
    output logic                          o_link_wr_req,
    output logic         [CELL_IDX_W-1:0] o_link_wr_data,
    input  logic                          i_link_wr_grant,
    // free-list entry reads of each bank
    output logic         [           1:0] o_fl_req,
    output logic         [     ROW_W-1:0] o_fl_pos,
    input  logic         [           1:0] i_fl_rsp_valid,
    input  logic         [           1:0] i_fl_rsp_live,
    input  logic         [     ROW_W-1:0] i_fl_rsp_row    [2],
    // a cell returned to its bank's free list
    output logic         [           1:0] o_fl_ret,
    output logic         [     ROW_W-1:0] o_fl_ret_row,
    input  logic         [           1:0] i_fl_ret_done,
    input  logic         [           1:0] i_fl_ret_refused,
    // free cells of each bank, write stall count
    input  logic         [FREE_CNT_W-1:0] i_free_cnt      [2],
    input  logic         [          31:0] i_wr_stalls
);

  localparam int unsigned NUM_CELLS = ita_num_cells(CFG);
  localparam int unsigned CHUNK_BITS = 128;
  localparam int unsigned CHUNKS = CELL_BITS / CHUNK_BITS;  // chunks per cell (bank row)
  localparam int unsigned FL_STATUS_WORDS = 3;  // free rows of bank 0, bank 1, stall count
  localparam int unsigned FL_RET_INDEX = NUM_CELLS + FL_STATUS_WORDS;  // the return (WRITE)

  if (!ita_cfg_legal(CFG)) begin : g_check_cfg
    $error("%m: illegal configuration record");
  end
  if (CHUNKS != 4 || TBL_DATA_W != CHUNK_BITS) begin : g_check_chunks
    $error("%m: a cell must be four 16-byte chunks of the table data width");
  end

  // ------------------------------------------------------------------------------------------
  // Request decode
  // ------------------------------------------------------------------------------------------

  logic                                mine;
  logic                                abort;  // the control unit drops the access
  logic                                busy;
  logic               [          31:0] req_index;
  logic               [CELL_IDX_W-1:0] req_cell;
  logic               [           1:0] req_chunk;
  ita_tbl_status_e                     req_status;
  ita_buf_tbl_state_e                  req_state;

  assign mine      = i_tbl_req.valid
                  && (i_tbl_req.table_id inside {TBL_BUFFER_CELL, TBL_CELL_LINK, TBL_FREE_LIST});
  assign abort = mine && (i_tbl_req.op == TBL_OP_ABORT);
  assign req_index = 32'(i_tbl_req.index);
  assign req_cell = CELL_IDX_W'(req_index >> 2);
  assign req_chunk = req_index[1:0];

  // Status of a request answered at once, and the state of one that needs an access.
  always_comb begin
    req_status = TBL_OK;
    req_state  = TBL_ST_IDLE;
    // An abort while idle: answered at once, nothing to drop.
    if (!abort) begin
      unique case (i_tbl_req.table_id)
        TBL_BUFFER_CELL: begin
          if (!(i_tbl_req.op inside {TBL_OP_READ, TBL_OP_WRITE})) begin
            req_status = TBL_ERR_OP;
          end else if (req_index >= 4 * NUM_CELLS) begin
            req_status = TBL_ERR_RANGE;
          end else begin
            req_state = TBL_ST_CELL_RD;
          end
        end
        TBL_CELL_LINK: begin
          if (!(i_tbl_req.op inside {TBL_OP_READ, TBL_OP_WRITE})) begin
            req_status = TBL_ERR_OP;
          end else if (req_index >= NUM_CELLS) begin
            req_status = TBL_ERR_RANGE;
          end else begin
            req_state = (i_tbl_req.op == TBL_OP_WRITE) ? TBL_ST_LINK_WR : TBL_ST_LINK_RD;
          end
        end
        default: begin
          if (!(i_tbl_req.op inside {TBL_OP_READ, TBL_OP_WRITE})) begin
            req_status = TBL_ERR_OP;
          end else if (req_index > FL_RET_INDEX) begin
            req_status = TBL_ERR_RANGE;
          end else if ((i_tbl_req.op == TBL_OP_WRITE) != (req_index == FL_RET_INDEX)) begin
            // Entries and status words are read only; the return is written only.
            req_status = TBL_ERR_OP;
          end else if (req_index == FL_RET_INDEX) begin
            req_state = TBL_ST_FL_RET;
          end else if (req_index < NUM_CELLS) begin
            req_state = TBL_ST_FL_WAIT;
          end
        end
      endcase
    end
  end

  // ------------------------------------------------------------------------------------------
  // Access state
  // ------------------------------------------------------------------------------------------

  ita_buf_tbl_state_e                   st_r;
  ita_buf_tbl_state_e                   st_nxt;
  logic                                 op_write_r;
  logic               [TBL_INDEX_W-1:0] index_r;
  logic               [  TBL_TAG_W-1:0] tag_r;
  logic               [ TBL_DATA_W-1:0] wdata_r;
  logic                                 bank_r;
  logic               [      ROW_W-1:0] addr_r;
  logic               [            1:0] slice_r;
  logic               [ CELL_IDX_W-1:0] link_addr_r;
  logic                                 link_sel_r;  // 1: copy B answered
  logic               [ TBL_DATA_W-1:0] status_word;
  logic                                 fl_bank_r;  // bank of a free-list entry read
  logic               [  CELL_BITS-1:0] word_r;
  logic               [  CELL_BITS-1:0] bank_word;
  logic               [  CELL_BITS-1:0] merged_word;
  logic               [ TBL_DATA_W-1:0] chunk_rdata;
  logic                                 done;
  logic                                 abort_busy;  // an abort of the access in progress
  logic                                 aborted_r;  // aborted while a read was in flight
  ita_tbl_status_e                      done_status;
  logic               [ TBL_DATA_W-1:0] done_rdata;

  assign busy       = (st_r != TBL_ST_IDLE);
  assign abort_busy = abort && busy;

  // Cell word of the addressed bank, its addressed chunk, and the word with the chunk
  // replaced by the write data.
  assign bank_word  = i_bank_rdata[bank_r];

  always_comb begin
    chunk_rdata = bank_word[0+:CHUNK_BITS];
    merged_word = bank_word;
    for (int unsigned c = 0; c < CHUNKS; c++) begin
      if (32'(slice_r) == c) begin
        chunk_rdata                           = bank_word[c*CHUNK_BITS+:CHUNK_BITS];
        merged_word[c*CHUNK_BITS+:CHUNK_BITS] = wdata_r;
      end
    end
  end

  // Status words of TBL_FREE_LIST.
  always_comb begin
    unique case (req_index - NUM_CELLS)
      0:       status_word = TBL_DATA_W'(i_free_cnt[0]);
      1:       status_word = TBL_DATA_W'(i_free_cnt[1]);
      default: status_word = TBL_DATA_W'(i_wr_stalls);
    endcase
  end

  always_comb begin
    st_nxt      = st_r;
    done        = 1'b0;
    done_status = TBL_OK;
    done_rdata  = '0;
    unique case (st_r)
      TBL_ST_IDLE: begin
        if (mine) begin
          st_nxt = req_state;
          if (req_state == TBL_ST_IDLE) begin
            done        = 1'b1;
            done_status = req_status;
            if ((req_status == TBL_OK) && !abort) begin
              done_rdata = status_word;
            end
          end
        end
      end
      TBL_ST_CELL_RD: begin
        if (i_bank_grant) begin
          st_nxt = TBL_ST_CELL_WAIT;
        end else if (abort_busy) begin
          st_nxt = TBL_ST_IDLE;
          done   = 1'b1;
        end
      end
      TBL_ST_CELL_WAIT: begin
        st_nxt = TBL_ST_CELL_REG;
      end
      TBL_ST_CELL_REG: begin
        st_nxt = TBL_ST_CELL_DATA;
      end
      // An aborted chunk write ends here without its write: the cell is unchanged.
      TBL_ST_CELL_DATA: begin
        if (op_write_r && !(aborted_r || abort_busy)) begin
          st_nxt = TBL_ST_CELL_WR;
        end else begin
          st_nxt     = TBL_ST_IDLE;
          done       = 1'b1;
          done_rdata = (aborted_r || abort_busy) ? '0 : chunk_rdata;
        end
      end
      TBL_ST_CELL_WR: begin
        if (i_bank_grant || abort_busy) begin
          st_nxt = TBL_ST_IDLE;
          done   = 1'b1;
        end
      end
      TBL_ST_LINK_RD: begin
        if (|i_link_grant) begin
          st_nxt = TBL_ST_LINK_WAIT;
        end else if (abort_busy) begin
          st_nxt = TBL_ST_IDLE;
          done   = 1'b1;
        end
      end
      TBL_ST_LINK_WAIT: begin
        st_nxt = TBL_ST_LINK_DATA;
      end
      TBL_ST_LINK_WR: begin
        if (i_link_wr_grant || abort_busy) begin
          st_nxt = TBL_ST_IDLE;
          done   = 1'b1;
        end
      end
      TBL_ST_FL_WAIT: begin
        if (i_fl_rsp_valid[fl_bank_r]) begin
          st_nxt = TBL_ST_IDLE;
          done   = 1'b1;
          if (!(aborted_r || abort_busy)) begin
            done_rdata = TBL_DATA_W'({i_fl_rsp_live[fl_bank_r], 32'(i_fl_rsp_row[fl_bank_r])});
          end
        end
      end
      // A return issued to its free list runs to its end; its answer answers an abort.
      TBL_ST_FL_RET: begin
        if (i_fl_ret_done[bank_r]) begin
          st_nxt      = TBL_ST_IDLE;
          done        = 1'b1;
          done_status = i_fl_ret_refused[bank_r] ? TBL_ERR_FULL : TBL_OK;
          if (aborted_r || abort_busy) done_status = TBL_OK;
        end
      end
      TBL_ST_LINK_DATA: begin
        st_nxt = TBL_ST_IDLE;
        done   = 1'b1;
        if (!(aborted_r || abort_busy)) done_rdata = TBL_DATA_W'(i_link_rdata[link_sel_r]);
      end
      default: begin
        st_nxt = TBL_ST_IDLE;
      end
    endcase
  end

  // An abort that finds a read in flight is answered when the read returns.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_r      <= TBL_ST_IDLE;
      aborted_r <= 1'b0;
    end else begin
      st_r      <= st_nxt;
      aborted_r <= (aborted_r || abort_busy) && (st_nxt != TBL_ST_IDLE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!busy && mine) begin
      op_write_r  <= (i_tbl_req.op == TBL_OP_WRITE);
      index_r     <= i_tbl_req.index;
      tag_r       <= i_tbl_req.tag;
      wdata_r     <= i_tbl_req.wdata;
      bank_r      <= (req_state == TBL_ST_FL_RET) ? i_tbl_req.wdata[0] : req_cell[0];
      link_addr_r <= CELL_IDX_W'(req_index);
      slice_r     <= req_chunk;
      addr_r      <= req_cell[CELL_IDX_W-1:1];
      fl_bank_r   <= req_index[ROW_W];
    end
    if (st_r == TBL_ST_LINK_RD && (|i_link_grant)) begin
      link_sel_r <= !i_link_grant[0];
    end
  end

  // Row to write: the row read with the chunk merged in.
  always_ff @(posedge i_clk) begin
    if (st_r == TBL_ST_CELL_DATA) begin
      word_r <= merged_word;
    end
  end

  assign o_bank_req   = (st_r == TBL_ST_CELL_RD) || (st_r == TBL_ST_CELL_WR);
  assign o_bank_sel   = bank_r;
  assign o_bank_we    = (st_r == TBL_ST_CELL_WR);
  assign o_bank_addr  = addr_r;
  assign o_bank_wdata = word_r;
  // A free-list entry read is one pulse to the bank's free list in the request cycle.
  logic fl_go;

  assign fl_go       = !busy && mine && (req_state == TBL_ST_FL_WAIT);
  assign o_fl_req[0] = fl_go && !req_index[ROW_W];
  assign o_fl_req[1] = fl_go && req_index[ROW_W];
  assign o_fl_pos    = req_index[ROW_W-1:0];
  // A return is one pulse to the cell's bank's free list in the request cycle.
  logic ret_go;

  assign ret_go         = !busy && mine && (req_state == TBL_ST_FL_RET);
  assign o_fl_ret[0]    = ret_go && !i_tbl_req.wdata[0];
  assign o_fl_ret[1]    = ret_go && i_tbl_req.wdata[0];
  assign o_fl_ret_row   = i_tbl_req.wdata[CELL_IDX_W-1:1];

  assign o_link_req     = (st_r == TBL_ST_LINK_RD);
  assign o_link_addr    = link_addr_r;
  assign o_link_wr_req  = (st_r == TBL_ST_LINK_WR);
  assign o_link_wr_data = CELL_IDX_W'(wdata_r);

  always_comb begin
    o_hold = '0;
    if (st_r inside {TBL_ST_CELL_RD, TBL_ST_CELL_WAIT, TBL_ST_CELL_REG, TBL_ST_CELL_DATA,
                     TBL_ST_CELL_WR}) begin
      o_hold[bank_r] = 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Response
  // ------------------------------------------------------------------------------------------

  logic                              rsp_valid_r;
  ita_tbl_status_e                   rsp_status_r;
  logic            [TBL_INDEX_W-1:0] rsp_index_r;
  logic            [ TBL_DATA_W-1:0] rsp_rdata_r;
  logic            [  TBL_TAG_W-1:0] rsp_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (done) begin
      rsp_status_r <= done_status;
      rsp_index_r  <= busy ? index_r : i_tbl_req.index;
      rsp_tag_r    <= busy ? tag_r : i_tbl_req.tag;
      rsp_rdata_r  <= done_rdata;
    end
  end

  // All zero outside the response cycle.
  always_comb begin
    o_tbl_rsp = '0;
    if (rsp_valid_r) begin
      o_tbl_rsp = '{
          valid: 1'b1,
          tag: rsp_tag_r,
          status: rsp_status_r,
          index: rsp_index_r,
          rdata: rsp_rdata_r
      };
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // One access at a time: a request for these tables never arrives while one is in progress
  // (an abort of it does).
  property p_one_access;
    @(posedge i_clk) disable iff (!i_rst_n) mine && !abort |-> !busy;
  endproperty
  a_one_access :
  assert property (p_one_access)
  else $error("%m: table request while an access is in progress");

  property p_link_grant_one;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_link_grant != 2'b11) && (i_link_grant == '0 || o_link_req);
  endproperty
  a_link_grant_one :
  assert property (p_link_grant_one)
  else $error("%m: link grant without a request or on both copies");

  property p_link_wr_grant_req;
    @(posedge i_clk) disable iff (!i_rst_n) i_link_wr_grant |-> o_link_wr_req;
  endproperty
  a_link_wr_grant_req :
  assert property (p_link_wr_grant_req)
  else $error("%m: link write grant without a request");

  // The response echoes the tag of the request it answers.
  property p_rsp_tag;
    @(posedge i_clk) disable iff (!i_rst_n) busy && done |=> o_tbl_rsp.tag == $past(
        tag_r
    );
  endproperty
  a_rsp_tag :
  assert property (p_rsp_tag)
  else $error("%m: table response without the tag of its request");

  // An abort is answered at once or, with a bank or link read in flight, when it returns (a
  // free-list read waits for its list's slot).
  property p_abort_answered;
    @(posedge i_clk) disable iff (!i_rst_n)
      abort && !(st_r inside {TBL_ST_FL_WAIT, TBL_ST_FL_RET}) |-> ##[1:4] o_tbl_rsp.valid;
  endproperty
  a_abort_answered :
  assert property (p_abort_answered)
  else $error("%m: abort not answered");

  property p_bank_grant_req;
    @(posedge i_clk) disable iff (!i_rst_n) i_bank_grant |-> o_bank_req;
  endproperty
  a_bank_grant_req :
  assert property (p_bank_grant_req)
  else $error("%m: bank grant without a request");
`endif

endmodule
