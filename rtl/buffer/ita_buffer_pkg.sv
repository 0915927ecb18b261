// ita_buffer_pkg: internal records and constants of the buffer manager.
// Holds the write-queue entry record (realigner to allocator), the buffered count write of a
// refset, the decrement operation of the reference counts, the free-job record (reference
// counts and allocator to the free walker), the table-access states and the sizes derived
// from the shared package.
// No logic, no latency, no handshake: types and constants only.
package ita_buffer_pkg;

  import ita_pkg::*;

  // Cells of the longest frame: ceil(FRAME_MAX_BYTES / CELL_BYTES).
  localparam int unsigned FRAME_MAX_CELLS = (FRAME_MAX_BYTES + CELL_BYTES - 1) / CELL_BYTES;

  // Width of a reference count: the full range of ita_refset_t.copies.
  localparam int unsigned REFCNT_W = PORT_W + 1;

  // What the realigner emits into the write queue for one bus word.
  typedef enum logic [2:0] {
    ENTRY_NONE     = 3'd0,  // nothing: a word without a complete cell word
    ENTRY_TAIL     = 3'd1,  // next cell word of the packet continuing from earlier words
    ENTRY_TAIL_RES = 3'd2,  // the ending packet's tail cell word and its residue (two words)
    ENTRY_HEAD     = 3'd3,  // first cell word of a packet starting at lane 0
    ENTRY_HEAD_END = 3'd4   // a packet at lane > 0 that starts and ends in this word
  } ita_buf_entry_e;

  // One entry of the write queue: one or two cell words of one packet (separate data fields)
  // and what the allocator needs to keep the packet's state and to issue its record.
  typedef struct packed {
    logic                  first;  // the entry's first cell word is the packet's first
    logic                  last;   // the entry's last cell word closes the packet
    logic                  two;    // two cell words: the tail and the residue
    logic                  err;    // with last: the packet ended with eop_err
    ita_pkt_tag_t          tag;    // bus packet tag of the packet
    ita_port_t             port;   // ingress port of the packet
    ita_len_t              len;    // frame length
    logic [CELL_CNT_W-1:0] need;   // cells of the frame, ceil(len / CELL_BYTES)
  } ita_buf_wq_info_t;

  // A packet whose cells are to be returned along its link chain: head cell and cell count.
  typedef struct packed {
    ita_cell_ptr_t         head;
    logic [CELL_CNT_W-1:0] count;
  } ita_buf_free_job_t;

  // A count waiting for the reference-count write port: head cell and copies of a refset.
  typedef struct packed {
    ita_cell_ptr_t       head;
    logic [REFCNT_W-1:0] copies;
  } ita_buf_count_wr_t;

  // One operation of the reference-count decrement pipeline: a done, a release, or both of one
  // packet (dec = 2).
  typedef struct packed {
    ita_cell_ptr_t         head;
    logic [CELL_CNT_W-1:0] count;
    logic [1:0]            dec;
  } ita_buf_dec_op_t;

  // Table-access engine states.
  typedef enum logic [3:0] {
    TBL_ST_IDLE      = 4'd0,   // waiting for a request
    TBL_ST_CELL_RD   = 4'd1,   // waiting for a read slot on the cell's bank
    TBL_ST_CELL_WAIT = 4'd2,   // the bank reads the row
    TBL_ST_CELL_DATA = 4'd3,   // the row arrives from the bank
    TBL_ST_CELL_WR   = 4'd4,   // waiting for a write slot on the cell's bank
    TBL_ST_LINK_RD   = 4'd5,   // waiting for a read slot on a link memory copy
    TBL_ST_LINK_WAIT = 4'd6,   // the link copy reads the word
    TBL_ST_LINK_DATA = 4'd7,   // the link word arrives
    TBL_ST_LINK_WR   = 4'd8,   // waiting for a cycle without an allocator link write
    TBL_ST_FL_WAIT   = 4'd9,   // waiting for a free-list entry
    TBL_ST_CELL_REG  = 4'd10,  // the row is in the bank's output register
    TBL_ST_FL_RET    = 4'd11   // a cell returned to its free list: waiting for the end
  } ita_buf_tbl_state_e;

endpackage
