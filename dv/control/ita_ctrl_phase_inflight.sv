// ita_ctrl_phase_inflight: phase "accesses in flight" of the control testbench (control unit
// chapter, "AXI4-Lite slave", "Crossing into the core clock", "Timeouts and resets", "Request
// tracking per owner"). Reads and writes posted back to back by the pipelined master (more
// than the slave holds), every answer in order against the register model and the fast-path
// model: fast row reads, row words, window reads and plain registers while TBL_CMD accesses
// (held write responses, writes behind them) and row reads are outstanding at owners that
// answer after random delays, with decoy responses (another owner's input with the tag of the
// access, the owner's own with the previous tag) that must be ignored. Rounds: one row read
// answered after the timeout by a late owner (SLVERR, TBL_ERR_TIMEOUT; the next row read to it
// waits for the late answer while other owners answer first, out of order); one held by an
// abortable owner until its abort (one abort pulse, the cycle after the timeout, naming the
// request); one with the TBL_CMD access timing out. Then control resets in the middle, with a
// TBL_CMD access or a row read still at its owner: every response after the reset answers an
// access after it (its own data, its own code), none is left over.
class ita_ctrl_phase_inflight extends ita_ctrl_phase;
  ita_ctrl_fast_model f;
  ita_ctrl_axil_pipe pipe;
  logic [15:0] plain_regs[$];
  logic [4:0] generic_tbls[$];  // on the bus, data from the request, not abortable
  int unsigned n_reads = 0;
  int unsigned n_writes = 0;
  int unsigned n_ooo = 0;  // answers given before that of an earlier request
  int unsigned win_rows[4];

  function new(ita_ctrl_env env);
    super.new(env);
    name = "accesses in flight";
  endfunction

  task automatic seq_write(input logic [15:0] a, input logic [31:0] d, input string what);
    if (ita_ctrl_fast_model::in_range(a)) env.wr(a, d, 4'hF, f.write(a, d, 4'hF), what);
    else env.wr_model(a, d, 4'hF, what);
  endtask

  // An address that no register answers (outside the fast path and the window).
  function automatic logic [15:0] unmapped();
    logic [15:0] a;
    do a = 16'h0300 + 16'(4 * $urandom_range(16'h3FF)); while (m.is_mapped(a));
    return a;
  endfunction

  // A random read of the mix (none of a register that a write in flight changes).
  function automatic logic [15:0] mix_read();
    case ($urandom_range(
        9
    ))
      0, 1, 2: return A_FAST_RDATA0;
      3, 4: return A_FAST_RDATA0 + 16'(4 * $urandom_range(1, 3));
      5, 6: return 16'h8000 + 16'((win_rows[$urandom_range(3)] >> 1) * 16 + 4 * $urandom_range(3));
      7: return ($urandom_range(1) == 0) ? A_FAST_STATUS : A_FAST_INDEX;
      8: return plain_regs[$urandom_range(plain_regs.size()-1)];
      default: return ($urandom_range(1) == 0) ? 16'h120C : unmapped();
    endcase
  endfunction

  // The expected answer of a read of the mix, in read order.
  function automatic void exp_read(input logic [15:0] a, input string what, output logic [31:0] ed,
                                   output logic [1:0] er, output logic [31:0] mask);
    bit made_row;
    bit known;
    mask = '1;
    if (ita_ctrl_fast_model::in_range(a)) begin
      f.read(a, what, ed, er, made_row);
      return;
    end
    if (!m.is_mapped(a)) begin
      ed = '0;
      er = SLVERR;
      return;
    end
    ed   = m.exp_value(a, known);
    er   = OKAY;
    mask = known ? m.cmp_mask(a) : '0;
  endfunction

  task automatic check_reads(input string what);
    logic [31:0] ed;
    logic [ 1:0] er;
    logic [31:0] mask;
    foreach (pipe.rd[i]) begin
      exp_read(pipe.rd[i].addr, $sformatf("%s read %0d", what, i), ed, er, mask);
      n_reads++;
      if (!pipe.rd[i].done) ita_ub::fail($sformatf("%s: read %0d not answered", what, i));
      else if (pipe.rd[i].resp !== er || ((pipe.rd[i].data ^ ed) & mask) != 0)
        ita_ub::fail($sformatf(
                     "%s: read %0d (%04h) = %08h response %0d, expected %08h response %0d",
                     what,
                     i,
                     pipe.rd[i].addr,
                     pipe.rd[i].data,
                     pipe.rd[i].resp,
                     ed,
                     er
                     ));
    end
  endtask

  // Answers given before the answer of an earlier request, from entry base on.
  function automatic int unsigned count_ooo(int unsigned base);
    int unsigned n = 0;
    for (int unsigned i = base; i < rsp.ent.size(); i++)
    for (int unsigned j = i + 1; j < rsp.ent.size(); j++)
    if (rsp.ent[i].t_ans != 0 && rsp.ent[j].t_ans != 0 && rsp.ent[j].t_ans < rsp.ent[i].t_ans) n++;
    return n;
  endfunction

  // One round of back-to-back reads and writes; mode 0: a row read of t1 answered late, 1: one
  // held until its abort (t1 abortable), 2: the first TBL_CMD access times out.
  task automatic mix_round(input logic [4:0] t1, input int mode, input string what);
    int unsigned        base;
    int unsigned        n_ab;
    int unsigned        n_dec;
    int unsigned        n_cmd;
    int unsigned        own1;
    int                 mac_e     [$];
    logic        [31:0] v;
    logic        [15:0] a;
    logic        [ 1:0] er;
    logic        [23:0] cmd_index;
    int unsigned        late_e;
    int unsigned        n_fast0;
    own1 = ita_ctrl_tbl_resp::spec_owner(t1);
    seq_write(A_FAST_CTRL, {6'd0, 2'($urandom), 8'($urandom_range(1, 3)), 11'd0, t1}, what);
    seq_write(A_FAST_INDEX, {12'd0, 20'($urandom)}, what);
    cmd_index = 24'($urandom_range(env.mac_places - 1));
    seq_write(A_TBL_INDEX, {8'd0, cmd_index}, what);
    foreach (win_rows[i]) win_rows[i] = 2 * $urandom_range(env.np * 3);
    rsp.k_lat_min = 0;
    rsp.k_lat_max = 60;
    rsp.decoys    = 1'b1;
    if (mode == 2) rsp.lat_once[ita_ctrl_tbl_resp::spec_owner(TBL_MAC)] = TBL_TIMEOUT + 300;
    base                  = rsp.ent.size();
    n_ab                  = rsp.n_abort;
    n_dec                 = rsp.n_decoy;
    f.skip[int'(TBL_MAC)] = 1'b1;
    f.ptr                 = base;
    pipe.clear();
    pipe.k_valid_pct  = 50 + $urandom_range(50);
    pipe.k_bready_pct = 30 + $urandom_range(70);
    pipe.k_rready_pct = 30 + $urandom_range(70);
    n_fast0           = 0;
    for (int i = 0; i < 40; i++) begin
      a = mix_read();
      pipe.add_read(a);
      if (a == A_FAST_RDATA0) n_fast0++;
      // Behind the late row read (t1's second), another owner's reads, answered before it.
      if (a == A_FAST_RDATA0 && n_fast0 == 2)
        for (int k = 0; k < 2; k++) pipe.add_read(16'h8000 + 16'((win_rows[k] >> 1) * 16));
    end
    for (int i = 0; i < 4; i++) pipe.add_read(16'h8000 + 16'((win_rows[i] >> 1) * 16));
    pipe.add_read(A_FAST_RDATA0);
    pipe.add_write(A_TBL_WDATA0, $urandom, 4'hF);
    pipe.add_write(A_TBL_CMD, env.cmd_word(TBL_MAC, TBL_OP_READ, 1'b1), 4'hF);
    for (int i = 0; i < 12; i++) begin
      case ($urandom_range(
          4
      ))
        0, 1:    pipe.add_write(A_SCRATCH, $urandom, 4'($urandom));
        2:       pipe.add_write(unmapped(), $urandom, 4'hF);
        3:       pipe.add_write(A_ID, $urandom, 4'hF);
        default: pipe.add_write(A_FAST_STATUS, $urandom, 4'hF);
      endcase
      if (i == 7) pipe.add_write(A_TBL_CMD, env.cmd_word(TBL_MAC, TBL_OP_READ, 1'b1), 4'hF);
    end
    fork
      pipe.run();
      begin
        // The plan of t1's owner for its second row read of the round.
        while (rsp.count_req(base, t1) < 1 && pipe.n_r < pipe.rd.size()) @(negedge vif.core_clk);
        if (mode == 0) rsp.lat_once[own1] = TBL_TIMEOUT + 150 + $urandom_range(400);
        if (mode == 1) rsp.hold_once[own1] = 1'b1;
      end
    join
    rsp.decoys = 1'b0;
    // Write responses in order, against the register model and the MAC answers.
    foreach (rsp.ent[i]) if (i >= base && rsp.ent[i].req.table_id == TBL_MAC) mac_e.push_back(i);
    n_cmd = 0;
    foreach (pipe.wr[i]) begin
      a = pipe.wr[i].addr;
      n_writes++;
      if (a == A_TBL_CMD) begin
        if (n_cmd >= mac_e.size()) begin
          ita_ub::fail($sformatf("%s: TBL_CMD write %0d sent no request", what, n_cmd));
          er = SLVERR;
        end else begin
          if (rsp.ent[mac_e[n_cmd]].req.index !== m.m_index ||
              rsp.ent[mac_e[n_cmd]].req.wdata[31:0] !== m.m_wdata[0])
            ita_ub::fail($sformatf(
                         "%s: TBL_CMD request index %h, expected %h",
                         what,
                         rsp.ent[mac_e[n_cmd]].req.index,
                         m.m_index
                         ));
          if (rsp.ent[mac_e[n_cmd]].late) begin
            m.table_timed_out(TBL_MAC, TBL_OP_READ);
            er = SLVERR;
          end else begin
            m.table_answered(TBL_MAC, TBL_OP_READ, rsp.ent[mac_e[n_cmd]].ans);
            er = env.status_resp(m.m_status);
          end
        end
        n_cmd++;
      end else if (ita_ctrl_fast_model::in_range(a))
        er = f.write(a, pipe.wr[i].data, pipe.wr[i].strb);
      else begin
        er = m.is_mapped(a) ? OKAY : SLVERR;
        if (m.is_mapped(a)) m.write(a, pipe.wr[i].data, pipe.wr[i].strb);
      end
      if (pipe.wr[i].resp !== er)
        ita_ub::fail(
            $sformatf(
            "%s: write %0d (%04h) response %0d, expected %0d", what, i, a, pipe.wr[i].resp, er));
    end
    if (n_cmd != mac_e.size())
      ita_ub::fail($sformatf(
                   "%s: %0d MAC requests for %0d TBL_CMD writes", what, mac_e.size(), n_cmd));
    check_reads(what);
    f.check_all_matched(what);
    f.skip.delete();
    // The round's own conditions.
    late_e = 0;
    for (int unsigned i = base; i < rsp.ent.size(); i++)
      if (rsp.ent[i].req.table_id != TBL_MAC && rsp.ent[i].late) late_e++;
    if (mode < 2 && late_e != 1)
      ita_ub::fail($sformatf("%s: %0d late row reads (table %0d), expected 1", what, late_e, t1));
    if (mode == 1) begin
      if (rsp.n_abort != n_ab + 1)
        ita_ub::fail($sformatf("%s: %0d abort pulses, expected 1", what, rsp.n_abort - n_ab));
      else if (rsp.abort_delay[$] < TBL_TIMEOUT - 2 || rsp.abort_delay[$] > TBL_TIMEOUT + 2)
        ita_ub::fail($sformatf(
                     "%s: abort %0d core cycles after the request", what, rsp.abort_delay[$]));
    end else if (rsp.n_abort != n_ab) ita_ub::fail($sformatf("%s: an abort pulse", what));
    if (rsp.n_decoy == n_dec) ita_ub::fail($sformatf("%s: no decoy response given", what));
    // Late answers still to come, then the order of the answers.
    while (rsp.rsp_pending) @(negedge vif.core_clk);
    repeat (4) @(negedge vif.core_clk);
    if (mode == 0 && count_ooo(base) == 0)
      ita_ub::fail($sformatf("%s: no answer out of request order", what));
    n_ooo += count_ooo(base);
    if (pipe.max_out_r < 4)
      ita_ub::fail($sformatf("%s: at most %0d reads outstanding", what, pipe.max_out_r));
    // The slave holds AXIL_OUTSTANDING (8) accesses per direction and its address FIFO two.
    if (pipe.max_out_r > 10 || pipe.max_out_w > 10)
      ita_ub::fail($sformatf(
                   "%s: %0d reads / %0d writes accepted without a response",
                   what,
                   pipe.max_out_r,
                   pipe.max_out_w
                   ));
    env.rd_check(A_IRQ_RAW, what);
    env.wr_model(A_IRQ_STATUS, 32'h1, 4'hF, what);
    $display(
        "%s: %0d reads and %0d writes, at most %0d / %0d outstanding, %0d answers out of order",
        what, pipe.rd.size(), pipe.wr.size(), pipe.max_out_r, pipe.max_out_w, count_ooo(base));
  endtask

  // Back-to-back accesses cut by a control reset while a TBL_CMD access (with_cmd) or a row
  // read is at its owner; then accesses after the reset, spread in time across the owner's late
  // answer: each answered with its own data and code.
  task automatic reset_round(input bit with_cmd, input string what);
    logic            [ 4:0] t2;
    int unsigned            base;
    int                     mac_i;
    longint unsigned        t_rel;
    logic            [31:0] ed;
    logic            [ 1:0] er;
    logic            [15:0] a;
    bit                     cut_in_flight;
    int unsigned            cut_r;
    int unsigned            cut_w;
    t2 = generic_tbls[$urandom_range(generic_tbls.size()-1)];
    seq_write(A_FAST_CTRL, {6'd0, 2'd3, 8'd0, 11'd0, t2}, what);
    seq_write(A_FAST_INDEX, {12'd0, 20'($urandom)}, what);
    seq_write(A_TBL_INDEX, {8'd0, 24'($urandom_range(env.mac_places - 1))}, what);
    foreach (win_rows[i]) win_rows[i] = 2 * $urandom_range(env.np * 3);
    rsp.k_lat_min = 150;
    rsp.k_lat_max = 500;
    if (with_cmd) rsp.lat_once[ita_ctrl_tbl_resp::spec_owner(TBL_MAC)] = 700 + $urandom_range(500);
    // A control reset with nothing in flight: the accesses below take the sequence tags from
    // zero, the ones the accesses after the cut take again.
    ctrl_reset(2 + $urandom_range(5));
    base = rsp.ent.size();
    pipe.clear();
    pipe.k_valid_pct  = 100;
    pipe.k_bready_pct = 50;
    pipe.k_rready_pct = 10 + $urandom_range(40);
    for (int i = 0; i < 10; i++)
      pipe.add_read(($urandom_range(1) == 0) ? A_FAST_RDATA0 : mix_read());
    if (with_cmd) pipe.add_write(A_TBL_CMD, env.cmd_word(TBL_MAC, TBL_OP_READ, 1'b1), 4'hF);
    for (int i = 0; i < 4; i++)
      pipe.add_write(($urandom_range(1) == 0) ? A_SCRATCH : unmapped(), $urandom, 4'hF);
    cut_in_flight = 1'b0;
    fork
      pipe.run();
      begin
        // With the TBL_CMD access at its owner, or a row read.
        while (with_cmd ? (rsp.count_req(
            base, TBL_MAC
        ) == 0) : (rsp.ent.size() == base))
        @(negedge vif.ctrl_clk);
        repeat ($urandom_range(5, 60)) @(negedge vif.ctrl_clk);
        // At the first cycle from there with an owner's answer to come and accesses outstanding.
        while (!(rsp.rsp_pending && (pipe.n_ar > pipe.n_r || pipe.n_aw > pipe.n_b)) &&
               (pipe.n_r < pipe.rd.size() || pipe.n_b < pipe.wr.size()))
        @(negedge vif.ctrl_clk);
        cut_in_flight  = rsp.rsp_pending && (pipe.n_ar > pipe.n_r || pipe.n_aw > pipe.n_b);
        cut_r          = pipe.n_ar - pipe.n_r;
        cut_w          = pipe.n_aw - pipe.n_b;
        vif.ctrl_rst_n = 1'b0;
        pipe.stop      = 1'b1;
      end
    join
    if (!cut_in_flight) ita_ub::fail($sformatf("%s: check did not run (nothing in flight)", what));
    repeat ($urandom_range(3, 12)) @(negedge vif.ctrl_clk);
    vif.ctrl_rst_n = 1'b1;
    t_rel          = $time;
    // The pre-reset accesses' state: the TBL_CMD access, if it was issued, runs to its end;
    // FAST_INDEX does not move (step 0); FAST_RDATA0 first reloads the row buffer. After the
    // reset: reads at once (tags from zero again, while answers of the accesses before it may
    // still come), the first a row read that waits for the engine, then the writes behind it,
    // the first (unmapped: SLVERR) while the TBL_CMD access before the reset ends.
    rsp.k_lat_min  = 0;
    rsp.k_lat_max  = 60;
    pipe.clear();
    pipe.k_valid_pct  = 4;
    pipe.k_bready_pct = 100;
    pipe.k_rready_pct = 100;
    pipe.burst        = 6;
    pipe.w_delay      = 30;
    // The first read reloads the row buffer, whose content before the reset is not known.
    pipe.add_read(A_FAST_RDATA0);
    for (int i = 0; i < 14; i++) pipe.add_read(mix_read());
    pipe.add_write(unmapped(), $urandom, 4'hF);
    pipe.add_write(A_SCRATCH, $urandom, 4'hF);
    for (int i = 0; i < 8; i++) begin
      case ($urandom_range(
          3
      ))
        0:       pipe.add_write(A_SCRATCH, $urandom, 4'hF);
        1:       pipe.add_write(A_ID, $urandom, 4'hF);
        default: pipe.add_write(unmapped(), $urandom, 4'hF);
      endcase
    end
    pipe.run();
    // Post-reset row reads are the requests sent after the release (the MAC access aside).
    f.skip[int'(TBL_MAC)] = 1'b1;
    f.ptr                 = base;
    while (f.ptr < rsp.ent.size() && rsp.ent[f.ptr].t_req < t_rel) f.ptr++;
    f.row_valid = 1'b0;
    foreach (pipe.wr[i]) begin
      a = pipe.wr[i].addr;
      n_writes++;
      er = m.is_mapped(a) ? OKAY : SLVERR;
      if (m.is_mapped(a)) m.write(a, pipe.wr[i].data, pipe.wr[i].strb);
      if (pipe.wr[i].resp !== er)
        ita_ub::fail($sformatf(
                     "%s: write %0d after the reset (%04h) response %0d, expected %0d",
                     what,
                     i,
                     a,
                     pipe.wr[i].resp,
                     er
                     ));
    end
    check_reads({what, ", after the reset"});
    f.check_all_matched(what);
    f.skip.delete();
    // Nothing left over on B or R; the TBL_CMD access's result in TBL_STATUS.
    while (rsp.rsp_pending) @(negedge vif.core_clk);
    repeat (200) begin
      @(negedge vif.ctrl_clk);
      if (env.axil.bvalid || env.axil.rvalid)
        ita_ub::fail($sformatf("%s: a response after the accesses after the reset", what));
    end
    mac_i = -1;
    for (int unsigned i = base; i < rsp.ent.size(); i++)
      if (rsp.ent[i].req.table_id == TBL_MAC) mac_i = i;
    if (with_cmd && mac_i >= 0) m.table_answered(TBL_MAC, TBL_OP_READ, rsp.ent[mac_i].ans);
    env.rd_check(A_TBL_STATUS, what);
    env.rd_check(A_TBL_RDATA0, what);
    env.rd_check(A_SCRATCH, what);
    $display("%s: cut with %0d reads and %0d writes outstanding, TBL_CMD access %s", what, cut_r,
             cut_w, (mac_i >= 0) ? "sent" : "not sent");
    if (with_cmd && mac_i < 0) ita_ub::fail($sformatf("%s: check did not run (no TBL_CMD)", what));
  endtask

  task automatic ctrl_reset(input int unsigned cycles);
    @(negedge vif.ctrl_clk);
    vif.ctrl_rst_n = 1'b0;
    repeat (cycles) @(negedge vif.ctrl_clk);
    vif.ctrl_rst_n = 1'b1;
    repeat (10) @(negedge vif.ctrl_clk);
  endtask

  // Control resets at the end of a row read, d core cycles before its owner's answer (which
  // the bench times), then a read of ID at once: it takes ID, not the row read's word (both
  // have tag zero after the quiet reset before).
  task automatic reset_at_answer(input int unsigned d, input string what);
    logic        [ 4:0] t3;
    int unsigned        base;
    int unsigned        lat;
    logic        [31:0] d0;
    logic        [ 1:0] r0;
    logic        [31:0] ed;
    logic        [ 1:0] er;
    bit                 made_row;
    t3 = generic_tbls[$urandom_range(generic_tbls.size()-1)];
    seq_write(A_FAST_CTRL, {6'd0, 2'd3, 8'd0, 11'd0, t3}, what);
    seq_write(A_FAST_INDEX, {12'd0, 20'($urandom)}, what);
    ctrl_reset(2);
    lat                                                           = 40 + $urandom_range(20);
    rsp.lat_once[ita_ctrl_tbl_resp::spec_owner(ita_table_e'(t3))] = lat;
    base                                                          = rsp.ent.size();
    pipe.clear();
    pipe.add_read(A_FAST_RDATA0);
    fork
      pipe.run();
      begin
        while (rsp.ent.size() == base) @(negedge vif.core_clk);
        repeat (lat - d) @(negedge vif.core_clk);
        @(negedge vif.ctrl_clk);
        vif.ctrl_rst_n = 1'b0;
        pipe.stop      = 1'b1;
      end
    join
    repeat (3) @(negedge vif.ctrl_clk);
    vif.ctrl_rst_n = 1'b1;
    pipe.clear();
    pipe.burst = 2;
    pipe.add_read(A_ID);
    pipe.add_read(A_VERSION);
    pipe.run();
    if (pipe.rd[0].data !== ID_VALUE || pipe.rd[0].resp !== OKAY ||
        pipe.rd[1].data !== VERSION_VALUE || pipe.rd[1].resp !== OKAY)
      ita_ub::fail($sformatf(
                   "%s: ID, VERSION read %08h %08h (responses %0d %0d) after the reset",
                   what,
                   pipe.rd[0].data,
                   pipe.rd[1].data,
                   pipe.rd[0].resp,
                   pipe.rd[1].resp
                   ));
    // The row read before the reset may have loaded the row buffer and FAST_STATUS: a row
    // read now sets both again.
    while (rsp.rsp_pending) @(negedge vif.core_clk);
    repeat (20) @(negedge vif.ctrl_clk);
    if (env.axil.bvalid || env.axil.rvalid)
      ita_ub::fail($sformatf("%s: a response left over", what));
    f.ptr = rsp.ent.size();
    env.rd(A_FAST_RDATA0, d0, r0);
    f.read(A_FAST_RDATA0, what, ed, er, made_row);
    if (d0 !== ed || r0 !== er)
      ita_ub::fail(
          $sformatf(
          "%s: FAST_RDATA0 = %08h response %0d, expected %08h response %0d", what, d0, r0, ed, er));
    f.check_all_matched(what);
  endtask

  task automatic run();
    logic [4:0] abortable[$];
    // Not the window's owner, whose reads are to pass the late one, nor the TBL_CMD table's.
    logic [4:0] late_tbls[$];
    f = env.fast;
    pipe = new(env.axil);
    rsp.silent_on = 1'b0;
    plain_regs = '{
        A_ID,
        A_VERSION,
        A_CFG_PORTS,
        A_CFG_BUFFER,
        A_CFG_MAC,
        A_IRQ_ENABLE,
        A_MISS_POLICY,
        A_FAST_CTRL
    };
    for (int t = 1; t <= 26; t++) begin
      if (!ita_ctrl_tbl_resp::on_bus(
              5'(t)
          ) || t == TBL_MAC || t == TBL_COUNTER || t == TBL_SNAPSHOT)
        continue;
      if (BENCH_ABORTABLE[t]) abortable.push_back(5'(t));
      else generic_tbls.push_back(5'(t));
    end
    env.wr_model(A_IRQ_ENABLE, 32'h1, 4'hF, "in flight");
    foreach (generic_tbls[i])
      if (!(ita_ctrl_tbl_resp::spec_owner(
              generic_tbls[i]
          ) inside {int'(ita_ctrl_pkg::OWN_OBSERVE), int'(ita_ctrl_pkg::OWN_EXACT_MATCH)}))
        late_tbls.push_back(generic_tbls[i]);
    for (int k = 0; k < 2; k++) begin
      mix_round(late_tbls[$urandom_range(late_tbls.size()-1)], 0, "in flight, late owner");
      mix_round(abortable[$urandom_range(abortable.size()-1)], 1, "in flight, abort");
      mix_round(generic_tbls[$urandom_range(generic_tbls.size()-1)], 2,
                "in flight, TBL_CMD timeout");
    end
    for (int k = 0; k < 4; k++) reset_round(k % 2 == 0, $sformatf("control reset %0d", k));
    for (int d = 0; d < 24; d++)
      reset_at_answer(d % 12, $sformatf("control reset at an answer %0d", d));
    $display("accesses in flight: %0d reads, %0d writes, %0d row reads, %0d answers out of order",
             n_reads, n_writes, f.n_rows, n_ooo);
    env.check_all("after accesses in flight");
  endtask
endclass
