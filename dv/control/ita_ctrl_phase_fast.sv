// ita_ctrl_phase_fast: phase "fast table reads" of the control testbench (register reference,
// "Table access, fast path"; control unit chapter, "Fast table reads and the snapshot window").
// One access at a time, against the bench's fast-path model (ita_ctrl_fast_model) and the
// owners' stand-ins (data derived from each request): FAST_CTRL, FAST_INDEX, FAST_STATUS reset
// values, fields and strobes, the ignored writes and the holes of the range; then every table
// code in a random order with a random step, last word and index: FAST_RDATA0 reads the row on
// the bus (table, READ, FAST_INDEX, the next tag) or answers TBL_ERR_OP itself (TBL_PORT_CFG,
// the undefined codes, the absent owners), FAST_RDATA1..3 answer the row's words without an
// access, the index advances on the last word, MISS / FULL / RANGE answers, each read's latency
// within the chapter's bound; a row read while a TBL_CMD access runs starts after it ended and
// leaves its results; the timeout of a row read (SLVERR, TBL_ERR_TIMEOUT, interrupt source 0)
// at a late owner, whose late answer the next row read waits for, and at an abortable owner
// that answers only the abort (one abort pulse naming the request, the cycle after the
// timeout); the TBL_CMD results untouched throughout.
class ita_ctrl_phase_fast extends ita_ctrl_phase;
  ita_ctrl_fast_model f;
  int unsigned        n_reads = 0;

  function new(ita_ctrl_env env);
    super.new(env);
    name = "fast table reads";
  endfunction

  // One read checked against the model, with its latency bound.
  task automatic fast_read(input logic [15:0] a, input string what, input bit check_lat = 1'b1);
    logic                    [31:0] d;
    logic                    [ 1:0] r;
    logic                    [31:0] ed;
    logic                    [ 1:0] er;
    bit                             made_row;
    longint unsigned                bound;
    ita_ctrl_tbl_resp::ent_t        e;
    env.rd(a, d, r);
    n_reads++;
    f.read(a, what, ed, er, made_row);
    if (r !== er || d !== ed)
      ita_ub::fail($sformatf(
                   "%s: read %04h = %08h response %0d, expected %08h response %0d (status %0d)",
                   what,
                   a,
                   d,
                   r,
                   ed,
                   er,
                   f.status
                   ));
    if (!made_row) begin
      f.check_all_matched(what);
      if (check_lat && drv.last_r_cycles > PLAIN_READ_CYCLES)
        ita_ub::fail($sformatf(
                     "%s: read %04h answered after %0d control cycles, bound %0d",
                     what,
                     a,
                     drv.last_r_cycles,
                     PLAIN_READ_CYCLES
                     ));
      return;
    end
    if (f.last_ent < 0 || !check_lat) return;
    e = rsp.ent[f.last_ent];
    if (e.late) begin
      // The table timeout from the request (sent one cycle after the start) plus the response
      // crossing and the register file.
      if (drv.last_r_valid_time < e.t_req + longint'(TBL_TIMEOUT - 2) * 2 * CORE_HALF_PS ||
          drv.last_r_valid_time > e.t_req + longint'(TBL_TIMEOUT + ROW_EXTRA_CORE) * 2 *
          CORE_HALF_PS + longint'(PLAIN_READ_CYCLES) * 2 * CTRL_HALF_PS)
        ita_ub::fail($sformatf(
                     "%s: timed-out row read answered %0d ps after its request",
                     what,
                     drv.last_r_valid_time - e.t_req
                     ));
    end else begin
      bound = longint'(PLAIN_READ_CYCLES) * 2 * CTRL_HALF_PS + (e.t_ans - e.t_req) +
          longint'(ROW_EXTRA_CORE) * 2 * CORE_HALF_PS;
      if (drv.last_r_cycles * 2 * CTRL_HALF_PS > bound)
        ita_ub::fail($sformatf(
                     "%s: row read %04h after %0d control cycles, bound %0d ps (owner %0d)",
                     what,
                     a,
                     drv.last_r_cycles,
                     bound,
                     e.t_ans - e.t_req
                     ));
    end
  endtask

  task automatic fast_write(input logic [15:0] a, input logic [31:0] d, input logic [3:0] s,
                            input string what);
    env.wr(a, d, s, f.write(a, d, s), what);
  endtask

  // A random index of a class: mostly TBL_OK, sometimes the stand-ins' MISS / FULL / RANGE.
  function automatic logic [23:0] rand_index(logic [4:0] t);
    logic [23:0] i;
    i = 24'($urandom);
    if (t == 5'(TBL_MAC)) return 24'($urandom_range(env.mac_places + 1));
    if (t == 5'(TBL_COUNTER) || t == 5'(TBL_SNAPSHOT)) return 24'($urandom_range(24'hC04));
    case ($urandom_range(
        7
    ))
      0:       i[23:20] = 4'hD;
      1:       i[23:20] = 4'hE;
      2:       i[23:20] = 4'hF;
      default: i[23:20] = 4'($urandom_range(4'hC));
    endcase
    return i;
  endfunction

  task automatic run();
    logic                    [ 4:0] order    [$];
    logic                    [ 4:0] t;
    logic                    [ 1:0] wresp;
    logic                    [31:0] d;
    int unsigned                    n_before;
    int unsigned                    n_ab;
    int                             e_late;
    int                             e_cmd;
    int                             e_fast;
    ita_ctrl_tbl_resp::ent_t        e;
    f             = env.fast;
    rsp.silent_on = 1'b0;
    rsp.k_lat_min = 0;
    rsp.k_lat_max = 40;
    // Reset values, fields, strobes, ignored writes, holes.
    foreach (f.row[i]) fast_read(A_FAST_RDATA0 + 16'(4 * i), "fast reset", 1'b0);
    f.check_all_matched("fast reset");
    fast_read(A_FAST_CTRL, "FAST_CTRL reset");
    fast_read(A_FAST_INDEX, "FAST_INDEX reset");
    fast_read(A_FAST_STATUS, "FAST_STATUS reset");
    for (int i = 0; i < 12; i++) begin
      fast_write(A_FAST_CTRL, $urandom, 4'($urandom), "FAST_CTRL write");
      fast_read(A_FAST_CTRL, "FAST_CTRL write");
      fast_write(A_FAST_INDEX, $urandom, 4'($urandom), "FAST_INDEX write");
      fast_read(A_FAST_INDEX, "FAST_INDEX write");
    end
    fast_write(A_FAST_STATUS, $urandom, 4'hF, "FAST_STATUS write");
    for (int i = 0; i < 4; i++)
      fast_write(A_FAST_RDATA0 + 16'(4 * i), $urandom, 4'hF, "FAST_RDATA write");
    fast_read(A_FAST_STATUS, "FAST_STATUS after write");
    fast_write(16'h120C, $urandom, 4'hF, "fast range hole");
    fast_read(16'h120C, "fast range hole");
    fast_read(16'h1220 + 16'(4 * $urandom_range(55)), "fast range hole");
    f.check_all_matched("fast registers");
    // Every table code, in random order.
    for (int i = 0; i < 32; i++) order.push_back(5'(i));
    order.shuffle();
    foreach (order[k]) begin
      t = order[k];
      fast_write(A_FAST_CTRL, {6'd0, 2'($urandom), 8'($urandom_range(3)), 11'($urandom), t}, 4'hF,
                 "FAST_CTRL table");
      fast_write(A_FAST_INDEX, {8'($urandom), rand_index(t)}, 4'hF, "FAST_INDEX table");
      for (int j = 0; j < 8; j++) begin
        if ($urandom_range(2) == 0 && j > 0)
          fast_write(A_FAST_INDEX, {8'($urandom), rand_index(t)}, 4'hF, "FAST_INDEX table");
        case ($urandom_range(
            7
        ))
          0, 1, 2: fast_read(A_FAST_RDATA0, $sformatf("table %0d word 0", t));
          3: fast_read(A_FAST_INDEX, $sformatf("table %0d index", t));
          4: fast_read(A_FAST_STATUS, $sformatf("table %0d status", t));
          default:
          fast_read(A_FAST_RDATA0 + 16'(4 * $urandom_range(1, 3)), $sformatf("table %0d word", t));
        endcase
      end
      fast_read(A_FAST_RDATA0, $sformatf("table %0d word 0", t));
      for (int w = 1; w < 4; w++) fast_read(A_FAST_RDATA0 + 16'(4 * w), "row words");
      fast_read(A_FAST_STATUS, $sformatf("table %0d status", t));
    end
    // A row read while a TBL_CMD access runs: it starts after that access ended, which keeps
    // its results (TBL_STATUS, TBL_RDATA, TBL_RESULT_INDEX).
    fast_write(A_FAST_CTRL, {6'd0, 2'd3, 8'd1, 11'd0, 5'(TBL_VLAN)}, 4'hF, "fast during TBL_CMD");
    fast_write(A_FAST_INDEX, 32'h0001_2345, 4'hF, "fast during TBL_CMD");
    env.wr_model(A_TBL_INDEX, 32'h3, 4'hF, "fast during TBL_CMD");
    rsp.lat_once[ita_ctrl_tbl_resp::spec_owner(TBL_MAC)] = 300;
    f.skip[int'(TBL_MAC)]                                = 1'b1;
    n_before                                             = rsp.ent.size();
    fork
      drv.write(A_TBL_CMD, env.cmd_word(TBL_MAC, TBL_OP_READ, 1'b1), 4'hF, wresp);
      begin
        while (rsp.ent.size() == n_before) @(negedge vif.ctrl_clk);
        repeat (2) @(negedge vif.ctrl_clk);
        fast_read(A_FAST_RDATA0, "fast during TBL_CMD", 1'b0);
      end
    join
    f.skip.delete();
    e_cmd  = -1;
    e_fast = -1;
    for (int i = n_before; i < rsp.ent.size(); i++) begin
      if (rsp.ent[i].req.table_id == TBL_MAC) e_cmd = i;
      else e_fast = i;
    end
    if (e_cmd < 0 || e_fast < 0) ita_ub::fail("fast during TBL_CMD: a request is missing");
    else begin
      if (rsp.ent[e_fast].t_req <= rsp.ent[e_cmd].t_ans)
        ita_ub::fail("fast during TBL_CMD: the row read was sent before the TBL_CMD access ended");
      if (wresp !== OKAY) ita_ub::fail($sformatf("fast during TBL_CMD: go response %0d", wresp));
      m.table_answered(TBL_MAC, TBL_OP_READ, rsp.ent[e_cmd].ans);
    end
    env.rd_check(A_TBL_STATUS, "fast during TBL_CMD");
    env.rd_check(A_TBL_RESULT_INDEX, "fast during TBL_CMD");
    for (int i = 0; i < 4; i++) env.rd_check(A_TBL_RDATA0 + 16'(4 * i), "fast during TBL_CMD");
    for (int w = 1; w < 4; w++) fast_read(A_FAST_RDATA0 + 16'(4 * w), "fast during TBL_CMD");
    // A late owner (not abortable): the row read times out; no abort; the next row read to it
    // waits for the late answer and returns its own data.
    env.wr_model(A_IRQ_ENABLE, 32'h1, 4'hF, "fast timeout");
    env.wr_model(A_IRQ_STATUS, 32'h1, 4'hF, "fast timeout");
    fast_write(A_FAST_CTRL, {6'd0, 2'd0, 8'd3, 11'd0, 5'(TBL_NEXTHOP)}, 4'hF, "fast timeout");
    fast_write(A_FAST_INDEX, 32'h0000_0100, 4'hF, "fast timeout");
    rsp.lat_once[ita_ctrl_tbl_resp::spec_owner(TBL_NEXTHOP)] = TBL_TIMEOUT + 900 +
        $urandom_range(300);
    n_ab = rsp.n_abort;
    e_late = rsp.ent.size();
    fast_read(A_FAST_RDATA0, "fast timeout");
    fast_read(A_FAST_STATUS, "fast timeout");
    fast_read(A_FAST_RDATA0 + 16'h4, "fast timeout");
    env.rd_check(A_IRQ_RAW, "fast timeout");
    env.check_irq("fast timeout");
    env.wr_model(A_IRQ_STATUS, 32'h1, 4'hF, "fast timeout clear");
    if (rsp.n_abort != n_ab) ita_ub::fail("fast timeout: an abort for a table that cannot abort");
    if (rsp.ent.size() <= e_late || !rsp.ent[e_late].late)
      ita_ub::fail("fast timeout: check did not run (no late request)");
    else if (rsp.ent[e_late].t_ans != 0)
      ita_ub::fail("fast timeout: check did not run (the late answer came before the next read)");
    fast_read(A_FAST_RDATA0, "after fast timeout", 1'b0);
    if (rsp.ent.size() < e_late + 2) ita_ub::fail("after fast timeout: no request");
    else if (rsp.ent[e_late+1].t_req <= rsp.ent[e_late].t_ans || rsp.ent[e_late].t_ans == 0)
      ita_ub::fail("after fast timeout: the request was sent before the late answer");
    // An abortable owner that holds the access until its abort.
    foreach (order[k]) begin
      t = order[k];
      if (!BENCH_ABORTABLE[t]) continue;
      fast_write(A_FAST_CTRL, {6'd0, 2'd1, 8'd1, 11'd0, t}, 4'hF, "fast abort");
      fast_write(A_FAST_INDEX, {8'd0, rand_index(t)}, 4'hF, "fast abort");
      rsp.hold_once[ita_ctrl_tbl_resp::spec_owner(ita_table_e'(t))] = 1'b1;
      n_ab                                                          = rsp.n_abort;
      e_late                                                        = rsp.ent.size();
      fast_read(A_FAST_RDATA0, $sformatf("fast abort table %0d", t));
      repeat (20) @(negedge vif.ctrl_clk);
      if (rsp.n_abort != n_ab + 1)
        ita_ub::fail($sformatf(
                     "fast abort table %0d: %0d abort pulses, expected 1", t, rsp.n_abort - n_ab));
      else if (rsp.abort_delay[$] < TBL_TIMEOUT - 2 || rsp.abort_delay[$] > TBL_TIMEOUT + 2)
        ita_ub::fail(
            $sformatf(
            "fast abort table %0d: abort %0d core cycles after the request", t, rsp.abort_delay[$]
            ));
      fast_read(A_FAST_RDATA0 + 16'h4, "fast abort");
      fast_read(A_FAST_STATUS, "fast abort");
      fast_read(A_FAST_RDATA0, "after fast abort", 1'b0);
      fast_read(A_FAST_RDATA0 + 16'h8, "after fast abort");
      env.wr_model(A_IRQ_STATUS, 32'h1, 4'hF, "fast abort clear");
    end
    f.check_all_matched("fast table reads");
    $display("fast table reads: %0d reads, %0d row reads, %0d timed out, %0d aborts", n_reads,
             f.n_rows, f.n_timeouts, rsp.n_abort);
    env.check_all("after fast table reads");
  endtask
endclass
