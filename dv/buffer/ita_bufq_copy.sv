// ita_bufq_copy: one replicated copy of a stored packet, as the testbench's replicator sends
// it to the queue manager's copy port: its queue, edit index and mirror flag; first and
// copies as on the port.
class ita_bufq_copy;
  ita_bufq_pkt                           p;
  int unsigned                           qid;
  logic        [ita_pkg::EDIT_IDX_W-1:0] edit_idx;
  bit                                    mirror;
  bit                                    first;
  int unsigned                           copies;

  function ita_pkg::ita_copy_req_t req();
    ita_pkg::ita_copy_req_t r;
    r            = '0;
    r.head_cell  = p.rec.head_cell;
    r.cell_count = p.rec.cell_count;
    r.frame_len  = ita_pkg::ita_len_t'(p.len());
    r.src_port   = p.port;
    r.qid        = ita_pkg::ita_qid_t'(qid);
    r.edit_idx   = edit_idx;
    r.mirror     = mirror;
    r.first      = first;
    r.copies     = (ita_pkg::PORT_W + 1)'(copies);
    return r;
  endfunction
endclass
