// ita_buffer_pkg: internal records and constants of the buffer manager.
// Holds the write-queue entry record (realigner to allocator), the buffered count write of a
// refset, the free-job records (reference counts and allocator to the free walker), the
// table-access states and the sizes derived from the shared package.
// No logic, no latency, no handshake: types and constants only.
package ita_buffer_pkg;

  import ita_pkg::*;

  // Cells of the longest frame: ceil(FRAME_MAX_BYTES / CELL_BYTES).
  localparam int unsigned FRAME_MAX_CELLS = (FRAME_MAX_BYTES + CELL_BYTES - 1) / CELL_BYTES;

  // Width of a reference count: the full range of ita_refset_t.copies.
  localparam int unsigned REFCNT_W = PORT_W + 1;

  // Width of a per-port cell charge: up to every cell of the buffer plus one frame, so that
  // a charge never wraps whatever the configured limit.
  localparam int unsigned CHARGE_W = CELL_PTR_W + 2;

  // What the realigner emits into the write queue in one cycle.
  typedef enum logic [2:0] {
    ENTRY_NONE     = 3'd0,  // nothing: a word without a cell word to write, or a held word
    ENTRY_TAIL     = 3'd1,  // next cell word of the packet continuing from earlier words
    ENTRY_RESIDUE  = 3'd2,  // the ending packet's bytes past its offset: a second write
    ENTRY_HEAD     = 3'd3,  // first cell word of a packet starting at lane 0
    ENTRY_HEAD_END = 3'd4,  // a packet at lane > 0 that starts and ends in this word
    ENTRY_REC_TAIL = 3'd5,  // record of a dropped packet ending in this word
    ENTRY_REC_HEAD = 3'd6   // record of a dropped packet starting and ending in this word
  } ita_buf_entry_e;

  // One entry of the write queue: the cell word to write (a separate data field) and what the
  // allocator needs to keep the packet's state and to issue its record.
  typedef struct packed {
    logic                  rec_only;  // no data: record of a packet dropped at its start
    logic                  first;     // first cell word of an admitted packet
    logic                  last;      // last entry of the packet: closes it
    logic                  err;       // with last: the packet ended with eop_err
    ita_pkt_tag_t          tag;       // bus packet tag of the packet
    ita_port_t             port;      // ingress port of the packet
    ita_len_t              len;       // frame length
    logic [CELL_CNT_W-1:0] need;      // cells of the frame, ceil(len / CELL_BYTES)
  } ita_buf_wq_info_t;

  // A packet whose cells are to be returned, from the reference counts (head and count only;
  // the ingress port is looked up by head cell).
  typedef struct packed {
    ita_cell_ptr_t         head;
    logic [CELL_CNT_W-1:0] count;
  } ita_buf_free_job_t;

  // A count waiting for the reference-count write port: head cell and copies of a refset.
  typedef struct packed {
    ita_cell_ptr_t       head;
    logic [REFCNT_W-1:0] copies;
  } ita_buf_count_wr_t;

  // A job of the free walker: return count cells from head along the link chain and release
  // charge cells of the port's charge. Jobs of aborted packets carry their port; jobs from the
  // reference counts have port_known = 0 and charge = count.
  typedef struct packed {
    ita_cell_ptr_t         head;
    logic [CELL_CNT_W-1:0] count;
    logic                  port_known;
    ita_port_t             port;
    logic [CELL_CNT_W-1:0] charge;
  } ita_buf_job_t;

  // Table-access engine states.
  typedef enum logic [2:0] {
    TBL_ST_IDLE      = 3'd0,  // waiting for a request
    TBL_ST_CELL_RD   = 3'd1,  // waiting for a read slot on the cell's bank
    TBL_ST_CELL_DATA = 3'd2,  // cell word arrives from the bank
    TBL_ST_CELL_WR   = 3'd3,  // waiting for a write slot on the cell's bank
    TBL_ST_LINK_RD   = 3'd4,  // waiting for a read slot on a link memory copy
    TBL_ST_LINK_DATA = 3'd5   // link word arrives
  } ita_buf_tbl_state_e;

  // Life of a stored packet as the buffer manager's simulation checks follow it.
  typedef enum logic [1:0] {
    PKT_NONE   = 2'd0,  // no packet at this head cell
    PKT_STORED = 2'd1,  // record issued, refset not yet taken
    PKT_REFD   = 2'd2   // refset taken, copies left
  } ita_buf_chk_pkt_e;

endpackage
