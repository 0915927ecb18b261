// ita_bufq_pkt: one packet of the chained buffer and queue test: its bytes and bus fields, the
// decision the testbench gives it, and what the model and the egress agent learn about it
// (its stored record, its queue, its cells as read back, the copies still to be read).
class ita_bufq_pkt;
  int unsigned id;
  ita_pkg::ita_pkt_tag_t tag;
  byte unsigned data[];
  ita_pkg::ita_port_t port;
  bit err;  // tuser error on the last beat
  ita_pkg::ita_decision_t dec;
  bit sop_sent = 1'b0;  // its first bus word has been taken
  // Model state.
  ita_pkg::ita_pkt_stored_t rec;
  bit kept = 1'b0;
  int unsigned qid;
  int unsigned copies_left = 0;
  ita_pkg::ita_cell_ptr_t cells[$];  // learned while its first copy is read
  bit cells_known = 1'b0;
  int adm_free = -1;  // free cells its admission sees, when the test knows them exactly

  function int unsigned len();
    return data.size();
  endfunction

  function int unsigned need();
    return (data.size() + ita_pkg::CELL_BYTES - 1) / ita_pkg::CELL_BYTES;
  endfunction

  function string sprint();
    return $sformatf(
        "packet %0d (tag %0d, %0d bytes, port %0d%s)",
        id,
        tag,
        data.size(),
        port,
        err ? ", tuser error" : ""
    );
  endfunction
endclass
