// ita_regs: register helpers over the AXI4-Lite master for the layouts of the specification
// (interfaces chapter, "Register and table-access layouts"): plain register reads and writes
// with response checking, the indirect table access (TBL_INDEX, TBL_WDATA*, TBL_CMD with go,
// then TBL_STATUS, TBL_RESULT_INDEX, TBL_RDATA*), MAC table operations, counter reads and the
// counter snapshot. A TBL_CMD write is answered only when the access has completed; its
// response must be OKAY exactly when the status is TBL_OK, TBL_ERR_MISS or TBL_ERR_FULL.
class ita_regs;
  ita_axil_master  m;
  // Table accesses whose TBL_RESULT_INDEX was read back (and checked where it is defined).
  longint unsigned n_index_checked = 0;

  // Counter index bases (TBL_COUNTER / TBL_SNAPSHOT).
  localparam int unsigned CNT_PORT_BASE = 32'h000;
  localparam int unsigned CNT_QUEUE_BASE = 32'h400;
  localparam int unsigned CNT_DROP_BASE = 32'h800;

  function new(ita_axil_master m);
    this.m = m;
  endfunction

  static function logic [15:0] port_ctrl_addr(int unsigned p);
    return A_PORT_CTRL + 16'(16 * p);
  endfunction

  static function logic [15:0] port_vlan_addr(int unsigned p);
    return A_PORT_VLAN + 16'(16 * p);
  endfunction

  task automatic wr(input logic [15:0] addr, input logic [31:0] data,
                    input logic [1:0] exp_resp = OKAY, input logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    m.write(addr, data, strb, resp);
    if (resp !== exp_resp) begin
      ita_log::error(
          $sformatf("write 0x%04x <= 0x%08x: response %0d, expected %0d", addr, data, resp, exp_resp
          ));
    end
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data,
                    input logic [1:0] exp_resp = OKAY);
    logic [1:0] resp;
    m.read(addr, data, resp);
    if (resp !== exp_resp) begin
      ita_log::error($sformatf("read 0x%04x: response %0d, expected %0d", addr, resp, exp_resp));
    end
  endtask

  // One indirect table access. n_wdata / n_rdata: how many 32-bit data words to write before
  // and read after (the data registers keep their values between accesses). Returns the AXI
  // response of the TBL_CMD write and the status register's fields. TBL_RESULT_INDEX is read
  // and checked after every access (want_index only names the callers that use it).
  task automatic tbl(input ita_pkg::ita_table_e table_id, input ita_pkg::ita_tbl_op_e op,
                     input logic [23:0] index, input logic [127:0] wdata,
                     input int unsigned n_wdata, input int unsigned n_rdata, input bit want_index,
                     output logic [1:0] cmd_resp, output ita_pkg::ita_tbl_status_e status,
                     output logic [23:0] result_index, output logic [127:0] rdata);
    tbl_load(index, wdata, n_wdata);
    tbl_issue(table_id, op, index, n_rdata, cmd_resp, status, result_index, rdata);
  endtask

  // The first half of tbl: TBL_INDEX and the data words.
  task automatic tbl_load(input logic [23:0] index, input logic [127:0] wdata,
                          input int unsigned n_wdata);
    wr(A_TBL_INDEX, 32'(index));
    for (int unsigned i = 0; i < n_wdata; i++) wr(A_TBL_WDATA0 + 16'(4 * i), wdata[32*i+:32]);
  endtask

  // The second half of tbl: the TBL_CMD write with go (answered when the access has ended),
  // then the status, TBL_RESULT_INDEX and n_rdata data words.
  task automatic tbl_issue(input ita_pkg::ita_table_e table_id, input ita_pkg::ita_tbl_op_e op,
                           input logic [23:0] index, input int unsigned n_rdata,
                           output logic [1:0] cmd_resp, output ita_pkg::ita_tbl_status_e status,
                           output logic [23:0] result_index, output logic [127:0] rdata);
    logic [31:0] v;
    rdata        = '0;
    result_index = '0;
    m.write(A_TBL_CMD, {1'b1, 20'h0, 3'(op), 3'h0, 5'(table_id)}, 4'hF, cmd_resp);
    rd(A_TBL_STATUS, v);
    status = ita_pkg::ita_tbl_status_e'(v[4:2]);
    if (v[0]) ita_log::error($sformatf("TBL_STATUS busy after the TBL_CMD response (%08x)", v));
    if (!v[1]) ita_log::error($sformatf("TBL_STATUS done not set after an access (%08x)", v));
    if ((cmd_resp == OKAY) !=
        (status inside {ita_pkg::TBL_OK, ita_pkg::TBL_ERR_MISS, ita_pkg::TBL_ERR_FULL})) begin
      ita_log::error(
          $sformatf(
          "table %0d op %0d: TBL_CMD response %0d with status %0d", table_id, op, cmd_resp, status
          ));
    end
    // TBL_RESULT_INDEX is read after every access and checked where the register reference
    // defines it (result_index_expected); it and the data words are read back to back.
    begin
      logic [15:0] addr      [$];
      logic [31:0] data      [$];
      logic [ 1:0] rresp     [$];
      logic [23:0] exp_index;
      addr.push_back(A_TBL_RESULT_INDEX);
      for (int unsigned i = 0; i < n_rdata; i++) addr.push_back(A_TBL_RDATA0 + 16'(4 * i));
      m.read_words(addr, data, rresp);
      foreach (rresp[i]) begin
        if (rresp[i] !== OKAY) begin
          ita_log::error($sformatf(
                         "read 0x%04x: response %0d, expected %0d", addr[i], rresp[i], OKAY));
        end
      end
      result_index = data[0][23:0];
      for (int unsigned i = 0; i < n_rdata; i++) rdata[32*i+:32] = data[i+1];
      if (result_index_expected(op, index, status, exp_index) && result_index !== exp_index) begin
        ita_log::error($sformatf(
                       {
                         "table %0d op %0d index 0x%06x status %0d: ",
                         "TBL_RESULT_INDEX 0x%06x, expected 0x%06x"
                       },
                       table_id,
                       op,
                       index,
                       status,
                       result_index,
                       exp_index
                       ));
      end
      n_index_checked++;
    end
  endtask

  // The TBL_RESULT_INDEX an access must leave (register reference, TBL_RESULT_INDEX): zero
  // after a timeout; the request's index after a READ or WRITE by index that the owner
  // answered TBL_OK. Other accesses (an insert, delete or search by key, whose index the owner
  // finds; an error answer) are not defined there and return 0 (no check).
  static function bit result_index_expected(ita_pkg::ita_tbl_op_e op, logic [23:0] index,
                                            ita_pkg::ita_tbl_status_e status,
                                            output logic [23:0] exp_index);
    exp_index = '0;
    if (status == ita_pkg::TBL_ERR_TIMEOUT) return 1'b1;
    exp_index = index;
    return status == ita_pkg::TBL_OK && op inside {ita_pkg::TBL_OP_READ, ita_pkg::TBL_OP_WRITE};
  endfunction

  static function logic [127:0] mac_entry_bits(logic [11:0] vid, logic [47:0] mac,
                                               int unsigned port, bit is_static);
    ita_pkg::ita_mac_entry_t e;
    e           = '0;
    e.valid     = 1'b1;
    e.is_static = is_static;
    e.key.vid   = vid;
    e.key.mac   = mac;
    e.port      = ita_pkg::ita_port_t'(port);
    return 128'(e);
  endfunction

  task automatic mac_insert(input logic [11:0] vid, input logic [47:0] mac, input int unsigned port,
                            input bit is_static, output ita_pkg::ita_tbl_status_e status,
                            output logic [23:0] index);
    logic [  1:0] resp;
    logic [127:0] rdata;
    tbl(ita_pkg::TBL_MAC, ita_pkg::TBL_OP_INSERT, 24'h0, mac_entry_bits(vid, mac, port, is_static),
        3, 0, 1'b1, resp, status, index, rdata);
  endtask

  task automatic mac_delete(input logic [11:0] vid, input logic [47:0] mac,
                            output ita_pkg::ita_tbl_status_e status);
    logic [  1:0] resp;
    logic [ 23:0] index;
    logic [127:0] rdata;
    tbl(ita_pkg::TBL_MAC, ita_pkg::TBL_OP_DELETE, 24'h0, mac_entry_bits(vid, mac, 0, 1'b0), 3, 0,
        1'b0, resp, status, index, rdata);
  endtask

  task automatic mac_search(input logic [11:0] vid, input logic [47:0] mac,
                            output ita_pkg::ita_tbl_status_e status, output logic [23:0] index,
                            output ita_pkg::ita_mac_entry_t entry);
    logic [  1:0] resp;
    logic [127:0] rdata;
    tbl(ita_pkg::TBL_MAC, ita_pkg::TBL_OP_SEARCH, 24'h0, mac_entry_bits(vid, mac, 0, 1'b0), 3, 3,
        1'b1, resp, status, index, rdata);
    entry = ita_pkg::ita_mac_entry_t'(rdata[65:0]);
  endtask

  // Reads one 64-bit counter (live or snapshot).
  task automatic counter(input bit snapshot, input int unsigned index, output logic [63:0] value);
    logic                     [  1:0] resp;
    ita_pkg::ita_tbl_status_e         status;
    logic                     [ 23:0] ri;
    logic                     [127:0] rdata;
    tbl(snapshot ? ita_pkg::TBL_SNAPSHOT : ita_pkg::TBL_COUNTER, ita_pkg::TBL_OP_READ, 24'(index),
        '0, 0, 2, 1'b0, resp, status, ri, rdata);
    if (resp != OKAY || status != ita_pkg::TBL_OK) begin
      ita_log::error($sformatf("counter 0x%03x read: response %0d status %0d", index, resp, status
                     ));
    end
    value = rdata[63:0];
  endtask

  // Takes a counter snapshot and waits until it is done.
  task automatic snapshot(input bit clear_live);
    logic        [31:0] v;
    int unsigned        n;
    wr(A_SNAP_CTRL, {30'h0, clear_live, 1'b1});
    n = 0;
    do begin
      rd(A_SNAP_CTRL, v);
      n++;
    end while (v[8] && n < 1000);
    if (v[8]) ita_log::error("SNAP_CTRL busy does not clear");
  endtask

  task automatic port_ctrl(int unsigned p, bit enable, bit learn, bit move_trap = 1'b0);
    wr(port_ctrl_addr(p), {29'h0, move_trap, learn, enable});
  endtask

  // PORT_LEARN_LIMIT: the limit (write) and the learned entries of the port (read).
  task automatic learn_limit(int unsigned p, logic [15:0] limit);
    wr(A_PORT_LEARN_LIMIT + 16'(16 * p), {16'h0, limit});
  endtask

  task automatic learned(int unsigned p, output int unsigned n);
    logic [31:0] v;
    rd(A_PORT_LEARN_LIMIT + 16'(16 * p), v);
    n = int'(v[31:16]);
  endtask

  // One learn or age event counter.
  task automatic learn_event(ita_pkg::ita_learn_evt_e e, output int unsigned n);
    logic [31:0] v;
    rd(A_LEARN_EVT + 16'(4 * int'(e)), v);
    n = int'(v);
  endtask

  task automatic set_aging(bit enable, logic [31:0] time_units);
    wr(A_AGE_TIME, time_units);
    wr(A_AGE_CTRL, {31'h0, enable});
  endtask

  task automatic port_vlan(int unsigned p, logic [11:0] vid);
    wr(port_vlan_addr(p), {20'h0, vid});
  endtask

  task automatic miss_policy(ita_pkg::ita_miss_policy_e pol);
    wr(A_MISS_POLICY, {30'h0, 2'(pol)});
  endtask

  // Counters through the fast path (register reference, "Table access, fast path"): snapshot
  // counters from the snapshot window (counter i at A_SNAP_WIN + 8 i, low word first), live
  // counters as rows of FAST_RDATA0..3 (the frame counter of an even index and the byte
  // counter after it), FAST_INDEX written once per run of consecutive rows and advanced by
  // the block between them; all reads pipelined. Every response must be OKAY.
  task automatic counters_fast(input bit snapshot, input int unsigned idx[$],
                               output logic [63:0] value[int unsigned]);
    logic        [15:0] addr[$];
    logic        [31:0] data[$];
    logic        [ 1:0] resp[$];
    int unsigned        rows[$];
    bit                 seen[int unsigned];
    value.delete();
    if (snapshot) begin
      foreach (idx[i]) begin
        addr.push_back(A_SNAP_WIN + 16'(8 * idx[i]));
        addr.push_back(A_SNAP_WIN + 16'(8 * idx[i] + 4));
      end
      m.read_words(addr, data, resp);
      foreach (idx[i]) begin
        if (resp[2*i] != OKAY || resp[2*i+1] != OKAY)
          ita_log::error(
              $sformatf(
              "snapshot window, counter 0x%03x: response %0d %0d", idx[i], resp[2*i], resp[2*i+1]));
        value[idx[i]] = {data[2*i+1], data[2*i]};
      end
      return;
    end
    // Rows (even indices) in order, each once.
    foreach (idx[i]) begin
      int unsigned r;
      r = idx[i] & ~32'h1;
      if (!seen.exists(r)) rows.push_back(r);
      seen[r] = 1'b1;
    end
    rows.sort();
    for (int unsigned i = 0; i < rows.size();) begin
      int unsigned         n;
      logic        [127:0] rd[$];
      bit                  ok[$];
      n = 1;
      while (i + n < rows.size() && rows[i+n] == rows[i] + 2 * n) n++;
      rows_fast(ita_pkg::TBL_COUNTER, rows[i], n, 2, rd, ok);
      for (int unsigned k = 0; k < n; k++) begin
        if (!ok[k])
          ita_log::error($sformatf("fast read of counter row 0x%03x: an error response", rows[i+k]
                         ));
        value[rows[i+k]]   = rd[k][63:0];
        value[rows[i+k]+1] = rd[k][127:64];
      end
      i += n;
    end
  endtask

  // Rows first, first + step, ... (n rows) of table_id through the fast path (register
  // reference, "Table access, fast path"): FAST_CTRL and FAST_INDEX written once, then
  // FAST_RDATA0..3 per row, every read pipelined; ok[k] is set when the four words of row k
  // were answered OKAY (an error status answers SLVERR).
  task automatic rows_fast(input ita_pkg::ita_table_e table_id, input int unsigned first,
                           input int unsigned n, input int unsigned step,
                           output logic [127:0] row[$], output bit ok[$]);
    logic [15:0] addr[$];
    logic [31:0] data[$];
    logic [ 1:0] resp[$];
    row = {};
    ok  = {};
    wr(A_FAST_CTRL, {6'h0, 2'd3, 8'(step), 11'h0, 5'(table_id)});
    wr(A_FAST_INDEX, 32'(first));
    for (int unsigned k = 0; k < n; k++) begin
      for (int unsigned w = 0; w < 4; w++) addr.push_back(A_FAST_RDATA0 + 16'(4 * w));
    end
    m.read_words(addr, data, resp);
    for (int unsigned k = 0; k < n; k++) begin
      row.push_back({data[4*k+3], data[4*k+2], data[4*k+1], data[4*k]});
      ok.push_back(
          resp[4*k] == OKAY && resp[4*k+1] == OKAY && resp[4*k+2] == OKAY && resp[4*k+3] == OKAY);
    end
  endtask
endclass
