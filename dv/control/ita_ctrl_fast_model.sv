// ita_ctrl_fast_model: the bench's model of the fast table reads and the snapshot window, from
// the register reference ("Table access, fast path", "Snapshot window") and the control unit
// chapter ("Fast table reads and the snapshot window"): FAST_CTRL, FAST_INDEX, FAST_STATUS, the
// row buffer and the table and index of the row it holds. Accesses are applied in the order the
// slave answers them (each direction in its order). read() gives the expected answer of a read:
// a read that needs a row (FAST_RDATA0 of a table with an owner on the bus, a window read of a
// row the buffer does not hold) takes the next request of the responder's log (past the tables
// of skip, the TBL_CMD accesses of the phase), which must be the row read's (table, READ,
// index), and answers with the owner's answer (its data derived from that request), or the
// timeout when the owner answered after it or not at all (interrupt source 0 in the register
// model). FAST_RDATA0 of a table without an owner on the bus and every window read past the
// window or write to it need no request. snap_go() empties the buffer.
class ita_ctrl_fast_model;
  ita_ctrl_tbl_resp rsp;
  ita_ctrl_reg_model m;
  logic [4:0] tbl;
  logic [7:0] step;
  logic [1:0] last;
  logic [23:0] index;
  logic [2:0] status;
  logic [31:0] row[4];
  bit row_valid;
  logic [4:0] row_tbl;
  logic [23:0] row_idx;
  int unsigned ptr;  // next entry of rsp.ent to match
  bit skip[int unsigned];  // tables of TBL_CMD accesses (not matched)
  int last_ent;  // entry of the last read's row read, -1: none
  int unsigned n_rows = 0;
  int unsigned n_timeouts = 0;

  function new(ita_ctrl_tbl_resp rsp, ita_ctrl_reg_model m);
    this.rsp = rsp;
    this.m   = m;
    reset();
  endfunction

  // Values after the core reset (register reference).
  function automatic void reset();
    tbl       = 5'(TBL_COUNTER);
    step      = 8'd2;
    last      = 2'd3;
    index     = '0;
    status    = 3'(TBL_OK);
    row       = '{default: '0};
    row_valid = 1'b0;
    row_tbl   = '0;
    row_idx   = '0;
    ptr       = rsp.ent.size();
  endfunction

  static function automatic bit is_window(logic [15:0] a);
    return a >= 16'h8000 && a <= 16'hDFFF;
  endfunction

  static function automatic bit is_fast_reg(logic [15:0] a);
    return {a[15:2], 2'b00} inside {A_FAST_CTRL, A_FAST_INDEX, A_FAST_STATUS} ||
        (a >= A_FAST_RDATA0 && a <= A_FAST_RDATA0 + 16'hF);
  endfunction

  // The registers of this model or unmapped addresses of its ranges (0x1200 - 0x12FF,
  // 0x8000 - 0xFFFF).
  static function automatic bit in_range(logic [15:0] a);
    return (a >= 16'h1200 && a <= 16'h12FF) || a >= 16'h8000;
  endfunction

  function automatic logic [31:0] ctrl_value();
    return {6'd0, last, step, 11'd0, tbl};
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] d, logic [3:0] s);
    logic [31:0] k;
    for (int i = 0; i < 4; i++) k[8*i+:8] = {8{s[i]}};
    return (old & ~k) | (d & k);
  endfunction

  // A write: its expected response.
  function automatic logic [1:0] write(logic [15:0] a, logic [31:0] d, logic [3:0] s);
    logic [31:0] v;
    if (is_window(a)) return SLVERR;
    if (!is_fast_reg(a)) return SLVERR;
    case ({
      a[15:2], 2'b00
    })
      A_FAST_CTRL: begin
        v    = merge(ctrl_value(), d, s);
        tbl  = v[4:0];
        step = v[23:16];
        last = v[25:24];
      end
      A_FAST_INDEX: index = 24'(merge({8'd0, index}, d, s));
      default:      ;  // FAST_STATUS, FAST_RDATA: ignored
    endcase
    return OKAY;
  endfunction

  function automatic void snap_go();
    row_valid = 1'b0;
  endfunction

  // The row read of a read: the next request must be (t, READ, i); its answer, or the timeout.
  function automatic void row_read(logic [4:0] t, logic [23:0] i, string what,
                                   output logic [2:0] st, output logic [127:0] d);
    ita_ctrl_tbl_resp::ent_t e;
    while (ptr < rsp.ent.size() && skip.exists(int'(rsp.ent[ptr].req.table_id))) ptr++;
    n_rows++;
    last_ent = -1;
    if (ptr >= rsp.ent.size()) begin
      ita_ub::fail($sformatf(
                   "%s: no table request for the row read of table %0d index %h", what, t, i));
      st = 3'(TBL_ERR_TIMEOUT);
      d  = '0;
      return;
    end
    e        = rsp.ent[ptr];
    last_ent = ptr;
    ptr++;
    if (e.req.table_id !== t || e.req.op !== TBL_OP_READ || e.req.index !== i)
      ita_ub::fail($sformatf(
                   "%s: row read request table %0d op %0d index %h, expected table %0d READ %h",
                   what,
                   e.req.table_id,
                   e.req.op,
                   e.req.index,
                   t,
                   i
                   ));
    if (e.late || e.lost || e.t_ans == 0) begin
      st = 3'(TBL_ERR_TIMEOUT);
      d  = '0;
      n_timeouts++;
      m.m_irq_raw[IRQ_TIMEOUT] = 1'b1;
    end else begin
      st = e.ans.status;
      d  = e.ans.rdata;
    end
  endfunction

  function automatic void load_row(logic [4:0] t, logic [23:0] i, logic [2:0] st, logic [127:0] d);
    status    = st;
    row_valid = (st == 3'(TBL_OK));
    row_tbl   = t;
    row_idx   = i;
    for (int w = 0; w < 4; w++) row[w] = row_valid ? d[32*w+:32] : '0;
  endfunction

  static function automatic logic [1:0] st_resp(logic [2:0] st);
    return (st inside {TBL_OK, TBL_ERR_MISS, TBL_ERR_FULL}) ? OKAY : SLVERR;
  endfunction

  // A read: the expected data and response; row: a row read was made for it.
  function automatic void read(logic [15:0] a, string what, output logic [31:0] ed,
                               output logic [1:0] er, output bit made_row);
    logic [  2:0] st;
    logic [127:0] d;
    logic [ 23:0] ri;
    logic [  1:0] w;
    made_row = 1'b0;
    last_ent = -1;
    ed       = '0;
    er       = OKAY;
    if (is_window(a)) begin
      ri = 24'({a[14:4], 1'b0});
      w  = a[3:2];
      if (row_valid && row_tbl == 5'(TBL_SNAPSHOT) && row_idx == ri) begin
        ed = row[w];
        return;
      end
      made_row = 1'b1;
      row_read(5'(TBL_SNAPSHOT), ri, what, st, d);
      load_row(5'(TBL_SNAPSHOT), ri, st, d);
      er = st_resp(st);
      ed = (er == OKAY) ? d[32*w+:32] : '0;
      return;
    end
    if (!is_fast_reg(a)) begin
      er = SLVERR;
      return;
    end
    case ({
      a[15:2], 2'b00
    })
      A_FAST_CTRL:   ed = ctrl_value();
      A_FAST_INDEX:  ed = {8'd0, index};
      A_FAST_STATUS: ed = {27'd0, status, 2'd0};
      A_FAST_RDATA0: begin
        if (ita_ctrl_tbl_resp::on_bus(tbl)) begin
          made_row = 1'b1;
          row_read(tbl, index, what, st, d);
          load_row(tbl, index, st, d);
        end else begin
          st = 3'(TBL_ERR_OP);
          d  = '0;
          load_row(tbl, index, st, d);
        end
        er = st_resp(st);
        // Register reference: bits 31:0 of the row's data, OKAY for TBL_OK, TBL_ERR_MISS and
        // TBL_ERR_FULL; else SLVERR with zero data.
        ed = (er == OKAY) ? d[31:0] : '0;
        if (last == 2'd0) index = index + 24'(step);
      end
      default: begin
        w  = a[3:2];
        ed = row[w];
        if (last == w) index = index + 24'(step);
      end
    endcase
  endfunction

  // Every request of the log matched (none left over: an extra request, e.g. of a read that
  // needs none).
  function automatic void check_all_matched(string what);
    while (ptr < rsp.ent.size() && skip.exists(int'(rsp.ent[ptr].req.table_id))) ptr++;
    if (ptr != rsp.ent.size())
      ita_ub::fail($sformatf(
                   "%s: %0d table requests that no read asked for (first: table %0d index %h)",
                   what,
                   rsp.ent.size() - ptr,
                   rsp.ent[ptr].req.table_id,
                   rsp.ent[ptr].req.index
                   ));
    ptr = rsp.ent.size();
  endfunction
endclass
